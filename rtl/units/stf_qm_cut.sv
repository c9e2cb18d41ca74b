// Queue cut sequence: picks one broken queue (a registered pick), resets it (through
// o_cut_now), releases the lossy part from the queue's sums, then walks the queue back
// from its tail by PREV to release each frame's P (and U, HR if lossless) or complete
// each copy, and ends with the head from its tag.

module stf_qm_cut
  import stf_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic      [NUM_QUEUES-1:0] i_broken,
    // The cut takes effect this cycle on the queue state; the queue's counts with
    // this cycle's events (lossy, MIN and all cells) and its head, head tag and tail
    output logic                       o_cut_now,
    output queue_t                     o_cut_queue,
    input  cnt_t                       i_cut_lossy,
    input  cnt_t                       i_cut_min,
    input  cnt_t                       i_cut_cells,
    input  node_t                      i_cut_head_node,
    input  qm_tag_t                    i_cut_head_tag,
    input  node_t                      i_cut_tail,
    // INFO reads of the walk: held until granted, returned NODE_RD_LAT later
    output logic                       o_rd_valid,
    output node_t                      o_rd_node,
    input  logic                       i_rd_grant,
    input  logic                       i_ret_valid,
    input  qm_info_t                   i_ret_data,
    input  logic                       i_ret_err,
    // Copies of a cut multicast queue end here, as at their last beat's egress
    output logic                       o_cpl_valid,
    output cpy_done_t                  o_cpl,
    output queue_t                     o_cpl_queue,
    input  logic                       i_cpl_ready,
    output logic                       o_leak_valid,
    output cnt_t                       o_leak_cells,
    output logic      [NUM_QUEUES-1:0] o_q_cut,
    output logic                       o_rel_valid,
    output release_t                   o_rel
);

  localparam int QIDX_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;

  qm_cut_e                     cut_state_r;
  qm_cut_e                     cut_state_nxt;
  queue_t                      cap_queue_r;
  cnt_t                        cap_lossy_r;
  cnt_t                        cap_cells_r;
  cnt_t                        cap_min_r;
  node_t                       cap_head_r;
  qm_tag_t                     cap_tag_r;
  node_t                       cap_tail_r;
  node_t                       walk_node_r;  // node whose INFO the walk reads next
  node_t                       walk_node_nxt;
  qm_info_t                    walk_info_r;  // INFO of the node walked
  cnt_t                        walked_r;  // cells of the nodes walked
  cnt_t                        walked_nxt;
  logic       [NUM_QUEUES-1:0] cut_pick_gnt;
  logic       [    QIDX_W-1:0] cut_pick_idx;
  logic                        cut_pick_valid;
  logic       [NUM_QUEUES-1:0] q_cut_r;
  logic                        rel_valid_nxt;
  release_t                    rel_nxt;
  logic                        rel_valid_r;
  release_t                    rel_r;
  logic                        cap_mc;
  ccnt_t                       walk_cells;
  cnt_t                        head_cells;
  qm_uc_tag_t                  head_uc;
  logic                        walk_over;

  // The pick is registered, so the cut reaches the queue state from a flop. A broken
  // queue has no read in flight and takes none: it stays broken until its cut, and
  // waits in the pick while another queue is walked.
  logic                        pick_load;
  logic                        pick_valid_r;
  queue_t                      pick_queue_r;
  logic       [NUM_QUEUES-1:0] pick_gnt_r;

  stf_rr_arb #(
      .N(NUM_QUEUES)
  ) u_cut_pick (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_broken),
      .i_advance  (pick_load),
      .o_gnt      (cut_pick_gnt),
      .o_gnt_idx  (cut_pick_idx),
      .o_gnt_valid(cut_pick_valid)
  );

  assign pick_load = !pick_valid_r && cut_pick_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
      pick_queue_r <= '0;
      pick_gnt_r   <= '0;
    end else if (pick_load) begin
      pick_valid_r <= 1'b1;
      pick_queue_r <= queue_t'(cut_pick_idx);
      pick_gnt_r   <= cut_pick_gnt;
    end else if (o_cut_now) begin
      pick_valid_r <= 1'b0;
      pick_gnt_r   <= '0;
    end
  end

  assign o_cut_now = (cut_state_r == CUT_IDLE) && pick_valid_r;
  assign o_cut_queue = pick_queue_r;

  // Every node behind the head was enqueued behind another, so its PREV and its own
  // INFO were written; the head's INFO may be the bad word, so it goes by its tag
  assign cap_mc = int'(cap_queue_r) >= NUM_UC_QUEUES;
  assign walk_cells = frame_cells(walk_info_r.info.len);
  assign head_cells = cnt_t'(cap_cells_r - walked_r);
  assign head_uc = qm_uc_tag_t'(cap_tag_r[QM_UC_TAG_W-1:0]);
  assign walk_over = (walked_r + cnt_t'(walk_cells)) >= cap_cells_r;

  always_comb begin
    cut_state_nxt = cut_state_r;
    walk_node_nxt = walk_node_r;
    walked_nxt = walked_r;
    rel_valid_nxt = 1'b0;
    rel_nxt = '0;
    rel_nxt.kind = REL_CUT;
    rel_nxt.queue = cap_queue_r;
    o_rd_valid = 1'b0;
    o_cpl_valid = 1'b0;
    o_cpl = '0;
    case (cut_state_r)
      CUT_IDLE: begin
        if (o_cut_now) cut_state_nxt = CUT_SUMS;
      end
      CUT_SUMS: begin
        // U and Umin of the lossy frames and copies; SHARED follows in stf_adm
        rel_valid_nxt  = (cap_lossy_r != '0);
        rel_nxt.ncells = cap_lossy_r;
        rel_nxt.cnt_a  = cap_min_r;
        walked_nxt     = '0;
        walk_node_nxt  = cap_tail_r;
        cut_state_nxt  = (cap_tail_r == cap_head_r) ? CUT_HEAD : CUT_READ;
      end
      CUT_READ: begin
        o_rd_valid = 1'b1;
        if (i_rd_grant) cut_state_nxt = CUT_WAIT;
      end
      CUT_WAIT: begin
        // A second bad word ends the walk: what lies before it stays unreleased
        if (i_ret_valid) cut_state_nxt = i_ret_err ? CUT_IDLE : CUT_SEND;
      end
      CUT_SEND: begin
        // A node that would reach the captured cells before the head is not of this
        // queue (more than one bad word): the walk ends without it
        if (walk_over) begin
          cut_state_nxt = CUT_IDLE;
        end else if (cap_mc) begin
          o_cpl_valid = 1'b1;
          o_cpl.pkt   = walk_info_r.info.pkt;
          o_cpl.node  = walk_node_r;
        end else begin
          // Lossless: U, P and HR; lossy: P only (U, Umin and SHARED went with the sums)
          rel_valid_nxt    = 1'b1;
          rel_nxt.src      = walk_info_r.info.src;
          rel_nxt.tc       = walk_info_r.info.tc;
          rel_nxt.ncells   = cnt_t'(walk_cells);
          rel_nxt.lossless = walk_info_r.info.lossless;
          rel_nxt.p_only   = !walk_info_r.info.lossless;
          rel_nxt.cnt_a    = walk_info_r.info.lossless ? cnt_t'(walk_info_r.info.cnt_a) : '0;
        end
        if (!walk_over && (!cap_mc || i_cpl_ready)) begin
          walked_nxt = walked_r + cnt_t'(walk_cells);
          walk_node_nxt = walk_info_r.prev;
          cut_state_nxt = (walk_info_r.prev == cap_head_r) ? CUT_HEAD : CUT_READ;
        end
      end
      CUT_HEAD: begin
        if (cap_mc) begin
          o_cpl_valid = 1'b1;
          o_cpl.pkt   = pkt_t'(cap_tag_r);
          o_cpl.node  = cap_head_r;
        end else begin
          rel_valid_nxt    = 1'b1;
          rel_nxt.src      = head_uc.src;
          rel_nxt.tc       = head_uc.tc;
          rel_nxt.ncells   = head_cells;
          rel_nxt.lossless = head_uc.lossless;
          rel_nxt.p_only   = !head_uc.lossless;
          rel_nxt.cnt_a    = head_uc.headroom ? head_cells : '0;
        end
        if (!cap_mc || i_cpl_ready) begin
          walked_nxt = cap_cells_r;
          cut_state_nxt = CUT_IDLE;
        end
      end
      default: cut_state_nxt = CUT_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_state_r <= CUT_IDLE;
      cap_queue_r <= '0;
      cap_lossy_r <= '0;
      cap_cells_r <= '0;
      cap_min_r <= '0;
      cap_head_r <= '0;
      cap_tag_r <= '0;
      cap_tail_r <= '0;
      walk_node_r <= '0;
      walk_info_r <= '0;
      walked_r <= '0;
      q_cut_r <= '0;
      rel_valid_r <= 1'b0;
      rel_r <= '0;
    end else begin
      cut_state_r <= cut_state_nxt;
      walk_node_r <= walk_node_nxt;
      walked_r <= walked_nxt;
      q_cut_r <= o_cut_now ? pick_gnt_r : '0;
      rel_valid_r <= rel_valid_nxt;
      rel_r <= rel_nxt;
      if (o_cut_now) begin
        cap_queue_r <= o_cut_queue;
        cap_lossy_r <= i_cut_lossy;
        cap_cells_r <= i_cut_cells;
        cap_min_r   <= i_cut_min;
        cap_head_r  <= i_cut_head_node;
        cap_tag_r   <= i_cut_head_tag;
        cap_tail_r  <= i_cut_tail;
      end
      if ((cut_state_r == CUT_WAIT) && i_ret_valid) walk_info_r <= i_ret_data;
    end
  end

  assign o_rd_node = walk_node_r;
  assign o_cpl_queue = cap_queue_r;
  assign o_q_cut = q_cut_r;
  assign o_rel_valid = rel_valid_r;
  assign o_rel = rel_r;
  // Cells of a cut unicast queue leave the held count: they leak. A copy's cells are
  // its packet's, freed when its last copy ends.
  assign o_leak_valid = (cut_state_r == CUT_SUMS) && !cap_mc;
  assign o_leak_cells = cap_cells_r;

`ifndef SYNTHESIS
  a_cut_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_q_cut));
  a_cut_broken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cut_now |-> i_broken[o_cut_queue]);
  a_min_within :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cut_now |-> (i_cut_min <= i_cut_lossy));
  a_lossy_within :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cut_now |-> (i_cut_lossy <= i_cut_cells));
  a_rel_cut_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rel_valid |-> (o_rel.kind == REL_CUT) && (o_rel.ncells != '0) && (o_rel.cnt_a <= o_rel.ncells));
  // The walk never reaches the captured cells before the head, which keeps at least
  // one cell and at most a frame's; the head's release makes them equal
  a_walk_within :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cut_state_r inside {CUT_READ, CUT_WAIT, CUT_SEND, CUT_HEAD}) |-> (walked_r < cap_cells_r));
  a_walk_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cut_state_r == CUT_SEND) |-> (walked_r + cnt_t'(walk_cells) < cap_cells_r));
  a_head_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cut_state_r == CUT_HEAD) |-> (head_cells != '0) && (int'(head_cells) <= MAX_FRAME_CELLS));
  a_walk_ends_equal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cut_state_r == CUT_HEAD) && (cut_state_nxt == CUT_IDLE) |=> (walked_r == cap_cells_r));
  a_cpl_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cpl_valid && !i_cpl_ready |=> o_cpl_valid && $stable(
      o_cpl
  ));
  a_rd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_valid && !i_rd_grant |=> o_rd_valid && $stable(
      o_rd_node
  ));
  a_ret_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ret_valid |-> (cut_state_r == CUT_WAIT));
  a_cpl_mc_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cpl_valid |-> cap_mc && (o_cpl.node >= node_t'(NUM_CELLS)) && (o_cpl.node < node_t'(NUM_NODES)));
`endif

endmodule
