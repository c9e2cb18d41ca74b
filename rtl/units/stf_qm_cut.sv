// Queue cut sequence: picks one broken queue (a registered pick), resets it (through
// o_cut_now), and releases its cells: the lossy part from the queue's sums, then one
// release per ingress port of its lossless cells.

module stf_qm_cut
  import stf_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic     [NUM_QUEUES-1:0] i_broken,
    // The cut takes effect this cycle on the queue state; the queue's counts with
    // this cycle's events (lossy, MIN and all cells)
    output logic                      o_cut_now,
    output queue_t                    o_cut_queue,
    input  cnt_t                      i_cut_lossy,
    input  cnt_t                      i_cut_min,
    input  cnt_t                      i_cut_cells,
    // Per-port lossless sums of the queue, the cycle after
    output logic                      o_sums_valid,
    output queue_t                    o_sums_queue,
    input  tc_t                       i_sums_tc,
    input  cnt_t     [ NUM_PORTS-1:0] i_sums_cells,
    output logic                      o_leak_valid,
    output cnt_t                      o_leak_cells,
    output logic     [NUM_QUEUES-1:0] o_q_cut,
    output logic                      o_rel_valid,
    output release_t                  o_rel
);

  localparam int QIDX_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;

  // Cycle 0 resets the queue and captures its sums; cycle 1 captures the per-port
  // sums and releases the lossy part; then one lossless release per port with cells.
  qm_cut_e                   cut_state_r;
  queue_t                    cap_queue_r;
  logic     [NUM_QUEUES-1:0] cut_pick_gnt;
  logic     [    QIDX_W-1:0] cut_pick_idx;
  logic                      cut_pick_valid;
  qm_cut_e                   cut_state_nxt;
  cnt_t                      cap_lossy_r;
  cnt_t                      cap_cells_r;
  cnt_t                      cap_min_r;
  cnt_t     [ NUM_PORTS-1:0] cap_port_r;
  cnt_t     [ NUM_PORTS-1:0] cap_port_nxt;
  tc_t                       cap_tc_r;
  logic     [NUM_QUEUES-1:0] q_cut_r;
  logic                      rel_valid_nxt;
  release_t                  rel_nxt;
  logic                      rel_valid_r;
  release_t                  rel_r;

  // The pick is registered, so the cut reaches the queue state from a flop. A broken
  // queue has no read in flight and takes none: it stays broken until its cut.
  logic                      pick_load;
  logic                      pick_valid_r;
  queue_t                    pick_queue_r;
  logic     [NUM_QUEUES-1:0] pick_gnt_r;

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

  assign o_cut_now   = (cut_state_r == CUT_IDLE) && pick_valid_r;
  assign o_cut_queue = pick_queue_r;

  always_comb begin
    logic port_found;
    cut_state_nxt = cut_state_r;
    cap_port_nxt = cap_port_r;
    rel_valid_nxt = 1'b0;
    rel_nxt = '0;
    rel_nxt.kind = REL_CUT;
    rel_nxt.queue = cap_queue_r;
    port_found = 1'b0;
    case (cut_state_r)
      CUT_IDLE: begin
        if (o_cut_now) cut_state_nxt = CUT_SUMS;
      end
      CUT_SUMS: begin
        // U and Umin of the lossy frames and copies; SHARED follows in stf_adm
        rel_valid_nxt  = (cap_lossy_r != '0);
        rel_nxt.ncells = cap_lossy_r;
        rel_nxt.cnt_a  = cap_min_r;
        cap_port_nxt   = i_sums_cells;
        cut_state_nxt  = CUT_PORTS;
      end
      CUT_PORTS: begin
        // Lossless: U, P and HR (HEADROOM first in stf_adm) per ingress port
        for (int i = 0; i < NUM_PORTS; i++) begin
          if (!port_found && (cap_port_r[i] != '0)) begin
            port_found = 1'b1;
            rel_valid_nxt = 1'b1;
            rel_nxt.src = port_t'(i);
            rel_nxt.tc = cap_tc_r;
            rel_nxt.lossless = 1'b1;
            rel_nxt.ncells = cap_port_r[i];
            cap_port_nxt[i] = '0;
          end
        end
        if (!port_found) cut_state_nxt = CUT_IDLE;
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
      cap_port_r <= '0;
      cap_tc_r <= '0;
      q_cut_r <= '0;
      rel_valid_r <= 1'b0;
      rel_r <= '0;
    end else begin
      cut_state_r <= cut_state_nxt;
      cap_port_r <= cap_port_nxt;
      q_cut_r <= o_cut_now ? pick_gnt_r : '0;
      rel_valid_r <= rel_valid_nxt;
      rel_r <= rel_nxt;
      if (o_cut_now) begin
        cap_queue_r <= o_cut_queue;
        cap_lossy_r <= i_cut_lossy;
        cap_cells_r <= i_cut_cells;
        cap_min_r <= i_cut_min;
      end
      if (cut_state_r == CUT_SUMS) cap_tc_r <= i_sums_tc;
    end
  end

  assign o_q_cut = q_cut_r;
  assign o_rel_valid = rel_valid_r;
  assign o_rel = rel_r;
  assign o_sums_valid = (cut_state_r == CUT_SUMS);
  assign o_sums_queue = cap_queue_r;
  // Cells of a cut unicast queue leave the held count: they leak
  assign o_leak_valid = o_sums_valid && (int'(cap_queue_r) < NUM_UC_QUEUES);
  assign o_leak_cells = cap_cells_r;

`ifndef SYNTHESIS
  a_cut_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_q_cut));
  a_cut_broken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cut_now |-> i_broken[o_cut_queue]);
  a_min_within :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cut_now |-> (i_cut_min <= i_cut_lossy));
  a_rel_cut_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rel_valid |-> (o_rel.kind == REL_CUT) && (o_rel.ncells != '0));
`endif

endmodule
