// Cell reader, one per egress pipe: per-port frame jobs, chain walk by returned
// link words, ROB released in issue order, egress stream, frees and releases, and the
// PFC watchdog's drain context.

module stf_rd
  import stf_pkg::*;
#(
    parameter int PIPE = 0
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  cfg_t                                       i_cfg,
    // Frame jobs from stf_qm; drain flag from stf_sch in the same cycle
    input  logic                                       i_job_valid,
    input  qentry_t                                    i_job,
    input  logic                                       i_job_drain,
    input  logic                                       i_job_wd,          // to the drain context
    // Port state to stf_sch, grants from it
    output logic      [PORTS_PER_PIPE-1:0]             o_need_job,
    output logic      [PORTS_PER_PIPE-1:0]             o_can_issue,
    output logic      [PORTS_PER_PIPE-1:0][BANK_W-1:0] o_bank,
    output logic      [PORTS_PER_PIPE-1:0]             o_drain,
    output logic      [PORTS_PER_PIPE-1:0]             o_stop,
    output logic      [           ROB_W:0]             o_rob_free,
    input  logic                                       i_grant_valid,
    input  pport_t                                     i_grant_port,
    // Watchdog drain context: one drained frame at a time, reads in free cycles
    output logic                                       o_wd_need_job,
    output logic                                       o_wd_can_issue,
    output logic      [        BANK_W-1:0]             o_wd_bank,
    input  logic                                       i_wd_grant,
    // Cell reads to stf_buf and their returns
    output logic                                       o_rd_valid,
    output cell_rd_t                                   o_rd,
    input  logic                                       i_rsp_valid,
    input  cell_rsp_t                                  i_rsp,
    // Egress AXI4-Stream
    output logic                                       o_tvalid,
    input  logic                                       i_tready,
    output logic      [        DATA_W-1:0]             o_tdata,
    output logic      [        KEEP_W-1:0]             o_tkeep,
    output logic                                       o_tlast,
    output pport_t                                     o_tdest,
    output eg_tuser_t                                  o_tuser,
    // Frees to stf_fcm, releases to stf_adm, copy completions to stf_mcr
    output logic                                       o_free_valid,
    output cell_ptr_t                                  o_free_cell,
    input  logic                                       i_free_ready,
    output logic                                       o_rel_valid,
    output release_t                                   o_rel,
    output logic                                       o_cpy_done_valid,
    output cpy_done_t                                  o_cpy_done,
    output cnt_t                                       o_held_cells,
    // Unread cells of a unicast frame cut by a bad link word (to LEAKED)
    output logic                                       o_leak_valid,
    output cnt_t                                       o_leak_cells,
    output rd_evt_t                                    o_evt
);

  localparam int FREE_DEPTH = 2 * PORTS_PER_PIPE + 2;  // every read in flight, plus the room lag
  localparam int FREE_CNT_W = $clog2(FREE_DEPTH + 1);
  localparam int DREL_DEPTH = 5;  // drained-frame releases waiting for o_rel
  localparam int DREL_CNT_W = $clog2(DREL_DEPTH + 1);
  localparam int OUT_W = $clog2(2 * PORTS_PER_PIPE + 1);
  localparam int ROOM_W = FREE_CNT_W + 1;

  // A drain read has no ROB slot: its tag carries {last, port}
  function automatic rob_tag_t drain_tag(input logic last, input pport_t port);
    rob_tag_t tag;
    tag = '0;
    tag[PPORT_W-1:0] = port;
    tag[ROB_W-1] = last;
    return tag;
  endfunction

  function automatic release_t frame_release(input logic mc, input queue_t queue, input port_t src,
                                             input tc_t tc, input logic lossless,
                                             input ccnt_t ncells, input ccnt_t cnt_a);
    release_t rel;
    rel = '0;
    rel.queue = queue;
    rel.ncells = cnt_t'(ncells);
    if (mc) begin
      rel.kind = REL_COPY;
    end else begin
      rel.kind = REL_UC;
      rel.src = src;
      rel.tc = tc;
      rel.lossless = lossless;
      rel.cnt_a = cnt_t'(cnt_a);
    end
    return rel;
  endfunction

  function automatic port_t global_port(input pport_t p);
    return port_t'(PIPE * PORTS_PER_PIPE) + port_t'(p);
  endfunction

  // Frame length from the last beat's ROB entry: whole cells and the tail
  function automatic len_t frame_len(input ccnt_t ncells, input logic [TAIL_W-1:0] tail);
    len_t last;
    last = (tail == '0) ? len_t'(CELL_BYTES) : len_t'(tail);
    return ((len_t'(ncells) - len_t'(1)) << TAIL_W) + last;
  endfunction

  // ---------------------------------------------------------------------------
  // Per-port frame state
  // ---------------------------------------------------------------------------
  logic      [PORTS_PER_PIPE-1:0] cur_valid_r;  // a frame still has reads to issue
  logic      [PORTS_PER_PIPE-1:0] cur_valid_nxt;
  rd_frame_t [PORTS_PER_PIPE-1:0] cur_r;
  rd_frame_t [PORTS_PER_PIPE-1:0] cur_nxt;
  cell_ptr_t [PORTS_PER_PIPE-1:0] ptr_r;  // next cell to read
  cell_ptr_t [PORTS_PER_PIPE-1:0] ptr_nxt;
  logic      [PORTS_PER_PIPE-1:0] ptr_valid_r;  // low while its link is in flight
  logic      [PORTS_PER_PIPE-1:0] ptr_valid_nxt;
  ccnt_t     [PORTS_PER_PIPE-1:0] left_r;  // cells still to issue
  ccnt_t     [PORTS_PER_PIPE-1:0] left_nxt;
  logic      [PORTS_PER_PIPE-1:0] left_one_r;  // left_r == 1: the next read is the last
  logic      [PORTS_PER_PIPE-1:0] left_one_nxt;
  logic      [PORTS_PER_PIPE-1:0] prev_busy_r;  // a frame's last read in flight
  logic      [PORTS_PER_PIPE-1:0] prev_busy_nxt;
  rd_frame_t [PORTS_PER_PIPE-1:0] prev_r;
  rd_frame_t [PORTS_PER_PIPE-1:0] prev_nxt;

  // Port disabled mid-frame: the next read is the frame's last sent beat
  logic      [PORTS_PER_PIPE-1:0] stop_pend_r;
  logic      [PORTS_PER_PIPE-1:0] stop_pend_nxt;

  // Job
  pport_t                         job_port;
  rd_frame_t                      job_frame;
  assign job_port = pport_t'(queue_port(i_job.queue));
  always_comb begin
    job_frame.queue  = i_job.queue;
    job_frame.node   = i_job.node;
    job_frame.info   = i_job.info;
    job_frame.ncells = frame_cells(i_job.info.len);
    job_frame.drain  = i_job_drain;
  end

  // Grant
  rd_frame_t grant_frame;
  logic      grant_last;
  logic      grant_drain;
  logic      grant_stop;
  logic      rob_alloc;
  assign grant_frame = cur_r[i_grant_port];
  assign grant_last  = left_one_r[i_grant_port];
  assign grant_drain = grant_frame.drain;
  assign grant_stop  = i_grant_valid && stop_pend_r[i_grant_port];
  assign rob_alloc   = i_grant_valid && !grant_drain;

  // ROB
  logic      [ROB_SLOTS-1:0] rob_busy_r;
  logic      [ROB_SLOTS-1:0] rob_filled_r;
  logic      [ROB_SLOTS-1:0] rob_cut_r;  // uncorrectable link: the frame ends here
  logic      [ROB_SLOTS-1:0] rob_stop_r;  // port disabled: the frame's last sent beat
  rob_meta_t [ROB_SLOTS-1:0] rob_meta_r;
  logic                      rob_data_we;  // a bank return into its slot
  rob_tag_t                  rob_head_r;
  rob_tag_t                  rob_tail_r;
  logic      [      ROB_W:0] rob_count_r;
  logic                      rob_pop;
  rob_meta_t                 alloc_meta;
  rob_meta_t                 head_meta;
  logic                      eg_load;  // ROB head into the egress register
  logic                      eg_rel;  // last beat of a sent frame accepted: release it

  always_comb begin
    alloc_meta.port = i_grant_port;
    alloc_meta.last = grant_last;
    alloc_meta.tail = grant_frame.info.len[TAIL_W-1:0];
    alloc_meta.ecn = grant_frame.info.ecn;
    alloc_meta.src = grant_frame.info.src;
    alloc_meta.tc = grant_frame.info.tc;
    alloc_meta.mc = grant_frame.info.mc;
    alloc_meta.queue = grant_frame.queue;
    alloc_meta.lossless = grant_frame.info.lossless;
    alloc_meta.ncells = grant_frame.ncells;
    alloc_meta.cnt_a = grant_frame.info.cnt_a;
    alloc_meta.pkt = grant_frame.info.pkt;
    alloc_meta.node = grant_frame.node;
  end

  // Read return, registered off the input: the control fields only. The data goes
  // straight into its ROB slot (a macro pin); the slot is filled a cycle later.
  logic      rsp_valid_r;
  rob_tag_t  rsp_tag_r;
  logic      rsp_drain_r;
  logic      rsp_wd_r;
  cell_ptr_t rsp_ptr_r;
  cell_ptr_t rsp_link_r;
  logic      rsp_link_err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= i_rsp_valid;
    end
  end

  // Payload without an enable: used only under rsp_valid_r
  always_ff @(posedge i_clk) begin
    rsp_tag_r      <= i_rsp.tag;
    rsp_drain_r    <= i_rsp.drain;
    rsp_wd_r       <= i_rsp.wd;
    rsp_ptr_r      <= i_rsp.ptr;
    rsp_link_r     <= i_rsp.link;
    rsp_link_err_r <= i_rsp.link_err;
  end

  // Response: of a port context (rsp_pc) or of the drain context (rsp_wd)
  logic      rsp_pc;
  logic      rsp_wd;
  pport_t    rsp_port;
  logic      rsp_last;
  logic      rsp_cut;
  logic      rsp_ends;
  logic      rsp_dframe;  // the frame releases through the drain path
  logic      mark_in_flight;  // the switched frame's newest read has not returned
  rd_frame_t rsp_frame;
  assign rsp_pc = rsp_valid_r && !rsp_wd_r;
  assign rsp_wd = rsp_valid_r && rsp_wd_r;
  assign rsp_port = rsp_drain_r ? rsp_tag_r[PPORT_W-1:0] : rob_meta_r[rsp_tag_r].port;
  assign rsp_last = rsp_drain_r ? rsp_tag_r[ROB_W-1] : rob_meta_r[rsp_tag_r].last;
  // A bad link on a last cell is never followed, so it cuts nothing
  assign rsp_cut = rsp_link_err_r && !rsp_last;
  assign rsp_ends = rsp_last || rsp_cut;
  assign rsp_frame = rsp_last ? prev_r[rsp_port] : cur_r[rsp_port];
  // A drained frame's reads and a cut frame's last sent beat (its newest read at the switch)
  assign rsp_dframe = rsp_frame.drain && (rsp_drain_r || rob_stop_r[rsp_tag_r]);

  // Port disabled mid-frame: the frame ends on a sent beat and the rest is drained
  logic [PORTS_PER_PIPE-1:0] port_dis_r;  // PORT_EN decode, registered off the input
  logic [PORTS_PER_PIPE-1:0] sw_req;  // send frame of a disabled port, switchable now
  logic [PORTS_PER_PIPE-1:0] sw_cand;  // the lowest one: one switch a cycle
  logic sw_block;  // this cycle's grant takes drain room
  logic [PORTS_PER_PIPE-1:0] sw_go;  // the candidate switches: no grant in its way
  logic [PORTS_PER_PIPE-1:0] sw_drain;  // switches to drain this cycle
  logic [PORTS_PER_PIPE-1:0] sw_mark;  // its newest ROB slot becomes the last sent beat
  logic [PORTS_PER_PIPE-1:0] sw_pend;  // that slot has left the ROB: one more sent read
  logic [PORTS_PER_PIPE-1:0] port_loading;  // the port's oldest slot loads into egress
  rob_tag_t [PORTS_PER_PIPE-1:0] newest_tag_r;  // the port's last allocated ROB slot
  logic [PORTS_PER_PIPE-1:0][ROB_W:0] port_rob_r;  // the port's slots not yet in egress
  logic drel_room;  // drained-frame release FIFO has room

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_dis_r <= '0;
    end else begin
      for (int p = 0; p < PORTS_PER_PIPE; p++) begin
        port_dis_r[p] <= !i_cfg.port_en[global_port(pport_t'(p))];
      end
    end
  end

  // A send frame on a disabled port switches to drain in a cycle with no grant or
  // return for the port. Its newest slot, while still in the ROB, becomes its last
  // sent beat; once that slot has left, one more cell is read on the send path for it.
  // With nothing issued the frame drains whole; with only its last cell left it ends.
  // A switch takes drain FIFO room like a drain grant, so it waits for one. The lowest
  // request is chosen from flops; this cycle's grants only gate it, so it waits while a
  // grant takes its port or drain room.
  always_comb begin
    for (int p = 0; p < PORTS_PER_PIPE; p++) begin
      port_loading[p] = eg_load && (head_meta.port == pport_t'(p));
      sw_req[p] = cur_valid_r[p] && !cur_r[p].drain && !stop_pend_r[p] && port_dis_r[p] &&
          drel_room && !(rsp_pc && (rsp_port == pport_t'(p)));
    end
    sw_cand  = sw_req & (~sw_req + 1'b1);
    sw_block = (i_grant_valid && (grant_drain || grant_stop)) || i_wd_grant;
    for (int p = 0; p < PORTS_PER_PIPE; p++) begin
      sw_go[p] = sw_cand[p] && !sw_block && !(i_grant_valid && (i_grant_port == pport_t'(p)));
    end
    mark_in_flight = 1'b0;
    for (int p = 0; p < PORTS_PER_PIPE; p++) begin
      if (left_r[p] == cur_r[p].ncells) begin
        sw_mark[p]  = 1'b0;
        sw_pend[p]  = 1'b0;
        sw_drain[p] = sw_go[p];
      end else begin
        sw_mark[p]  = sw_go[p] && (port_rob_r[p] > (ROB_W + 1)'(port_loading[p]));
        sw_pend[p]  = sw_go[p] && !sw_mark[p] && !left_one_r[p];
        sw_drain[p] = sw_mark[p];
      end
      mark_in_flight = mark_in_flight || (sw_mark[p] && !ptr_valid_r[p]);
    end
  end

  always_comb begin
    cur_valid_nxt = cur_valid_r;
    cur_nxt = cur_r;
    stop_pend_nxt = stop_pend_r;
    ptr_nxt = ptr_r;
    ptr_valid_nxt = ptr_valid_r;
    left_nxt = left_r;
    left_one_nxt = left_one_r;
    prev_busy_nxt = prev_busy_r;
    prev_nxt = prev_r;
    for (int p = 0; p < PORTS_PER_PIPE; p++) begin
      if (sw_drain[p]) cur_nxt[p].drain = 1'b1;
      if (sw_pend[p]) stop_pend_nxt[p] = 1'b1;
    end
    if (i_job_valid && !i_job_wd) begin
      cur_valid_nxt[job_port] = 1'b1;
      cur_nxt[job_port] = job_frame;
      ptr_nxt[job_port] = i_job.info.head;
      ptr_valid_nxt[job_port] = 1'b1;
      left_nxt[job_port] = job_frame.ncells;
      left_one_nxt[job_port] = (job_frame.ncells == ccnt_t'(1));
      stop_pend_nxt[job_port] = 1'b0;
    end
    if (grant_stop) begin
      // The last sent beat is issued: the rest of the frame drains
      cur_nxt[i_grant_port].drain = 1'b1;
      stop_pend_nxt[i_grant_port] = 1'b0;
    end
    if (i_grant_valid) begin
      left_nxt[i_grant_port] = left_r[i_grant_port] - 1'b1;
      left_one_nxt[i_grant_port] = (left_r[i_grant_port] == ccnt_t'(2));
      ptr_valid_nxt[i_grant_port] = 1'b0;
      if (grant_last) begin
        // Next frame's head may issue while this read is in flight
        cur_valid_nxt[i_grant_port] = 1'b0;
        prev_busy_nxt[i_grant_port] = 1'b1;
        prev_nxt[i_grant_port] = grant_frame;
      end
    end
    if (rsp_pc) begin
      if (rsp_last) begin
        prev_busy_nxt[rsp_port] = 1'b0;
      end else if (rsp_cut) begin
        cur_valid_nxt[rsp_port] = 1'b0;
        stop_pend_nxt[rsp_port] = 1'b0;
      end else begin
        ptr_nxt[rsp_port] = rsp_link_r;
        ptr_valid_nxt[rsp_port] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Watchdog drain context: frames of stormed queues (stf_rd_wd)
  // ---------------------------------------------------------------------------
  rd_wd_frame_t wd_frame;
  cell_ptr_t    wd_rd_ptr;
  logic         wd_rd_last;
  logic         wd_rsp_ends;
  logic         wd_rsp_cut;
  ccnt_t        wd_left;
  logic         wd_job;
  logic         wd_room;

  assign wd_job = i_job_valid && i_job_wd;

  stf_rd_wd u_wd (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_job_valid   (wd_job),
      .i_job         (i_job),
      .o_need_job    (o_wd_need_job),
      .o_can_issue   (o_wd_can_issue),
      .o_bank        (o_wd_bank),
      .i_room        (wd_room),
      .i_grant       (i_wd_grant),
      .o_rd_ptr      (wd_rd_ptr),
      .o_rd_last     (wd_rd_last),
      .i_rsp_valid   (rsp_wd),
      .i_rsp_link    (rsp_link_r),
      .i_rsp_link_err(rsp_link_err_r),
      .o_rsp_ends    (wd_rsp_ends),
      .o_rsp_cut     (wd_rsp_cut),
      .o_left        (wd_left),
      .o_frame       (wd_frame)
  );

  // ---------------------------------------------------------------------------
  // Frees, drained-frame releases, reads in flight
  // ---------------------------------------------------------------------------
  logic                      free_push;
  rd_free_t                  free_in;
  logic                      free_in_ready;
  logic                      free_out_valid;
  rd_free_t                  free_out;
  logic     [FREE_CNT_W-1:0] free_count;
  logic                      free_hs;
  logic                      drel_push;
  rd_drel_t                  drel_in;
  logic                      drel_in_ready;
  logic                      drel_out_valid;
  rd_drel_t                  drel_out;
  logic     [DREL_CNT_W-1:0] drel_count;
  logic                      drel_pop;
  logic     [DREL_CNT_W-1:0] unlock_r;  // flagged frees sent, releases not yet out
  logic     [     OUT_W-1:0] out_r;  // reads in flight
  logic     [     OUT_W-1:0] drain_out_r;  // drain reads in flight
  logic     [     OUT_W-1:0] drain_out_base;
  logic                      free_room;

  assign free_push = rsp_wd || (rsp_pc && !rsp_frame.info.mc);
  assign free_in.rel = rsp_wd ? wd_rsp_ends : (rsp_dframe && rsp_ends);
  assign free_in.ptr = rsp_ptr_r;
  assign free_hs = free_out_valid && i_free_ready;

  stf_fifo #(
      .WIDTH($bits(rd_free_t)),
      .DEPTH(FREE_DEPTH)
  ) u_free_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(free_push),
      .o_ready(free_in_ready),
      .i_data (free_in),
      .o_valid(free_out_valid),
      .i_ready(i_free_ready),
      .o_data (free_out),
      .o_count(free_count)
  );

  assign o_free_valid = free_out_valid;
  assign o_free_cell = free_out.ptr;

  assign drel_push = (rsp_pc && rsp_dframe && rsp_ends) || wd_rsp_ends;
  always_comb begin
    if (rsp_wd) begin
      drel_in.wait_free = 1'b1;
      drel_in.wd = 1'b1;
      drel_in.len = wd_frame.info.len;
      drel_in.cpy = '0;
      drel_in.rel = frame_release(
        1'b0,
        wd_frame.queue,
        wd_frame.info.src,
        wd_frame.info.tc,
        wd_frame.info.lossless,
        wd_frame.ncells,
        wd_frame.info.cnt_a
      );
    end else begin
      drel_in.wait_free = !rsp_frame.info.mc;
      drel_in.wd = 1'b0;
      drel_in.len = rsp_frame.info.len;
      drel_in.cpy.pkt = rsp_frame.info.pkt;
      drel_in.cpy.node = rsp_frame.node;
      drel_in.rel = frame_release(
        rsp_frame.info.mc,
        rsp_frame.queue,
        rsp_frame.info.src,
        rsp_frame.info.tc,
        rsp_frame.info.lossless,
        rsp_frame.ncells,
        rsp_frame.info.cnt_a
      );
    end
  end
  // Egress releases keep their fixed lag; a drained frame's release takes a free cycle
  assign drel_pop = drel_out_valid && !eg_rel && (!drel_out.wait_free || (unlock_r != '0));

  stf_fifo #(
      .WIDTH($bits(rd_drel_t)),
      .DEPTH(DREL_DEPTH)
  ) u_drel_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(drel_push),
      .o_ready(drel_in_ready),
      .i_data (drel_in),
      .o_valid(drel_out_valid),
      .i_ready(drel_pop),
      .o_data (drel_out),
      .o_count(drel_count)
  );

  assign drain_out_base = drain_out_r + OUT_W'(i_grant_valid && (grant_drain || grant_stop)) +
      OUT_W'(i_wd_grant) - OUT_W'(rsp_pc && rsp_dframe) - OUT_W'(rsp_wd);

  // Issue only while every read in flight has room for its free or release
  // Registered a cycle late, so one slot is kept for the grant of that cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_room <= 1'b0;
      drel_room <= 1'b0;
    end else begin
      free_room <= (ROOM_W'(out_r) + ROOM_W'(free_count)) < ROOM_W'(FREE_DEPTH - 1);
      drel_room <= (ROOM_W'(drain_out_r) + ROOM_W'(drel_count)) < ROOM_W'(DREL_DEPTH - 1);
    end
  end

  always_comb begin
    for (int p = 0; p < PORTS_PER_PIPE; p++) begin
      o_need_job[p] = !cur_valid_r[p];
      o_can_issue[p] = cur_valid_r[p] && ptr_valid_r[p] &&
          !(left_one_r[p] && prev_busy_r[p]) && free_room &&
          (!(cur_r[p].drain || stop_pend_r[p]) || drel_room);
      o_bank[p] = ptr_r[p].bank;
      o_drain[p] = cur_valid_r[p] && cur_r[p].drain;  // known from reset
    end
    wd_room = free_room && drel_room;
  end

  // ---------------------------------------------------------------------------
  // Held cells: dequeued unicast cells not yet handed back to stf_fcm
  // ---------------------------------------------------------------------------
  cnt_t held_r;  // lags a job by a cycle: o_held_cells adds the job back
  cnt_t held_add_r;
  cnt_t held_add;
  cnt_t held_sub;
  cnt_t leak_r;
  cnt_t held_base;
  cnt_t held_base_m1;

  // A job's cells are registered off the job input, then added
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_add_r <= '0;
    end else begin
      held_add_r <= (i_job_valid && !i_job.info.mc) ? cnt_t'(job_frame.ncells) : '0;
    end
  end

  assign held_add = held_add_r;
  // A cut frame's unread cells leak: dropped from the count a cycle later, off the
  // response path (no other holder takes them, so the lag only delays the audit)
  assign held_sub = leak_r;
  // Both sums are formed before the free handshake, which only selects
  assign held_base = held_r + held_add - held_sub;
  assign held_base_m1 = held_base - 1'b1;
  assign o_held_cells = held_r + held_add_r;
  assign o_leak_valid = (leak_r != '0);
  assign o_leak_cells = leak_r;
  // Reads that end a send frame on a disabled port may take the kept credit: the cut
  // frame's last sent beat, or the last cell of a frame that finishes whole
  always_comb begin
    for (int p = 0; p < PORTS_PER_PIPE; p++) begin
      o_stop[p] = stop_pend_r[p] ||
          (port_dis_r[p] && cur_valid_r[p] && !cur_r[p].drain && left_one_r[p]);
    end
  end

  // ---------------------------------------------------------------------------
  // ROB and egress register
  // ---------------------------------------------------------------------------
  logic                   eg_valid_r;
  logic      [DATA_W-1:0] eg_data;  // ROB data RAM's read register: the egress data
  logic      [KEEP_W-1:0] eg_keep_r;
  logic                   eg_last_r;
  logic                   eg_err_r;
  logic                   eg_stop_r;  // last sent beat of a frame cut by a port disable
  rob_meta_t              eg_meta_r;
  logic                   eg_hs;
  logic                   head_cut;
  logic                   head_stop;
  logic      [KEEP_W-1:0] head_keep;

  assign head_meta = rob_meta_r[rob_head_r];
  assign head_cut = rob_cut_r[rob_head_r];
  assign head_stop = rob_stop_r[rob_head_r];
  assign rob_pop = rob_busy_r[rob_head_r] && rob_filled_r[rob_head_r];
  assign eg_hs = eg_valid_r && i_tready;
  assign eg_load = rob_pop && (!eg_valid_r || i_tready);
  assign eg_rel = eg_hs && eg_last_r && !eg_stop_r;

  always_comb begin
    for (int i = 0; i < KEEP_W; i++) begin
      head_keep[i] = !head_meta.last || head_cut || head_stop || (head_meta.tail == '0) ||
          (TAIL_W'(i) < head_meta.tail);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rob_busy_r <= '0;
      rob_filled_r <= '0;
      rob_cut_r <= '0;
      rob_stop_r <= '0;
      rob_head_r <= '0;
      rob_tail_r <= '0;
      rob_count_r <= '0;
    end else begin
      if (rob_alloc) begin
        rob_busy_r[rob_tail_r] <= 1'b1;
        rob_stop_r[rob_tail_r] <= grant_stop;
        rob_tail_r <= rob_tail_r + 1'b1;
      end
      for (int p = 0; p < PORTS_PER_PIPE; p++) begin
        if (sw_mark[p]) rob_stop_r[newest_tag_r[p]] <= 1'b1;
      end
      if (rsp_valid_r && !rsp_drain_r) begin
        rob_filled_r[rsp_tag_r] <= 1'b1;
        rob_cut_r[rsp_tag_r] <= rsp_cut;
      end
      if (eg_load) begin
        rob_busy_r[rob_head_r] <= 1'b0;
        rob_filled_r[rob_head_r] <= 1'b0;
        rob_head_r <= rob_head_r + 1'b1;
      end
      rob_count_r <= rob_count_r + (ROB_W + 1)'(rob_alloc) - (ROB_W + 1)'(eg_load);
    end
  end

  // Slot contents are qualified by busy/filled: not reset
  always_ff @(posedge i_clk) begin
    if (rob_alloc) rob_meta_r[rob_tail_r] <= alloc_meta;
  end

  // ROB data: the head is read in the cycle it loads into the egress register, and the
  // RAM's read register is that register's data (held while not read, so under tready
  // back-pressure). A slot is read only once filled, two cycles after its write: no
  // read-during-write of one slot.
  assign rob_data_we = i_rsp_valid && !i_rsp.drain;

  stf_ram_tp #(
      .DEPTH(ROB_SLOTS),
      .WIDTH(DATA_W)
  ) u_rob_data (
      .i_clk  (i_clk),
      .i_re   (eg_load),
      .i_raddr(rob_head_r),
      .o_rdata(eg_data),
      .i_we   (rob_data_we),
      .i_waddr(i_rsp.tag),
      .i_wdata(i_rsp.data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eg_valid_r <= 1'b0;
      eg_keep_r  <= '0;
      eg_last_r  <= 1'b0;
      eg_err_r   <= 1'b0;
      eg_stop_r  <= 1'b0;
      eg_meta_r  <= '0;
    end else if (eg_load) begin
      eg_valid_r <= 1'b1;
      eg_keep_r  <= head_keep;
      eg_last_r  <= head_meta.last || head_cut || head_stop;
      eg_err_r   <= head_cut || head_stop;
      eg_stop_r  <= head_stop;
      eg_meta_r  <= head_meta;
    end else if (eg_hs) begin
      eg_valid_r <= 1'b0;
    end
  end

  assign o_tvalid = eg_valid_r;
  assign o_tdata = eg_data;
  assign o_tkeep = eg_keep_r;
  assign o_tlast = eg_last_r;
  assign o_tdest = eg_meta_r.port;
  assign o_tuser.err = eg_err_r;
  assign o_tuser.ecn_ce = eg_meta_r.ecn;
  assign o_tuser.tc = eg_meta_r.tc;
  assign o_tuser.src = eg_meta_r.src;
  assign o_rob_free = (ROB_W + 1)'(ROB_SLOTS) - rob_count_r;

  // ---------------------------------------------------------------------------
  // Read issue, releases, copy completions, state registers
  // ---------------------------------------------------------------------------
  logic      rd_valid_r;
  cell_rd_t  rd_r;
  logic      rel_valid_r;
  release_t  rel_r;
  logic      cpy_valid_r;
  cpy_done_t cpy_r;
  rd_evt_t   evt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= '0;
      ptr_valid_r <= '0;
      left_r <= '0;
      left_one_r <= '0;
      leak_r <= '0;
      prev_busy_r <= '0;
      stop_pend_r <= '0;
      newest_tag_r <= '0;
      port_rob_r <= '0;
      rd_valid_r <= 1'b0;
      rd_r <= '0;
      rel_valid_r <= 1'b0;
      rel_r <= '0;
      cpy_valid_r <= 1'b0;
      cpy_r <= '0;
      evt_r <= '0;
      held_r <= '0;
      unlock_r <= '0;
      out_r <= '0;
      drain_out_r <= '0;
    end else begin
      cur_valid_r <= cur_valid_nxt;
      ptr_valid_r <= ptr_valid_nxt;
      left_r <= left_nxt;
      left_one_r <= left_one_nxt;
      if (rsp_wd) begin
        leak_r <= wd_rsp_cut ? cnt_t'(wd_left) : '0;
      end else begin
        leak_r <= (rsp_pc && rsp_cut && !rsp_frame.info.mc) ? cnt_t'(left_r[rsp_port]) : '0;
      end
      prev_busy_r <= prev_busy_nxt;
      stop_pend_r <= stop_pend_nxt;
      for (int p = 0; p < PORTS_PER_PIPE; p++) begin
        if (rob_alloc && (i_grant_port == pport_t'(p))) newest_tag_r[p] <= rob_tail_r;
        port_rob_r[p] <= port_rob_r[p] +
            (ROB_W + 1)'(rob_alloc && (i_grant_port == pport_t'(p))) -
            (ROB_W + 1)'(port_loading[p]);
      end

      rd_valid_r <= i_grant_valid || i_wd_grant;
      if (i_grant_valid) begin
        rd_r.ptr   <= ptr_r[i_grant_port];
        rd_r.tag   <= grant_drain ? drain_tag(grant_last, i_grant_port) : rob_tail_r;
        rd_r.drain <= grant_drain;
        rd_r.wd    <= 1'b0;
      end else if (i_wd_grant) begin
        rd_r.ptr   <= wd_rd_ptr;
        rd_r.tag   <= drain_tag(wd_rd_last, '0);
        rd_r.drain <= 1'b1;
        rd_r.wd    <= 1'b1;
      end

      rel_valid_r <= eg_rel || drel_pop;
      if (eg_rel) begin
        rel_r <= frame_release(
            eg_meta_r.mc,
            eg_meta_r.queue,
            eg_meta_r.src,
            eg_meta_r.tc,
            eg_meta_r.lossless,
            eg_meta_r.ncells,
            eg_meta_r.cnt_a
        );
      end else if (drel_pop) begin
        rel_r <= drel_out.rel;
      end

      // A copy completes with its REL_COPY: sent (or cut by a bad link word) at its last
      // beat's egress, drained when its release leaves; every read is back by then
      cpy_valid_r <= (eg_rel && eg_meta_r.mc) || (drel_pop && !drel_out.wait_free);
      if (eg_rel) begin
        cpy_r.pkt  <= eg_meta_r.pkt;
        cpy_r.node <= eg_meta_r.node;
      end else if (drel_pop) begin
        cpy_r <= drel_out.cpy;
      end

      // Statistics: a sent frame at its release; a drained one when its release leaves
      // (last cell freed); a drained copy counts in its queue's counters only
      evt_r.tx.valid <= eg_rel;
      evt_r.tx.queue <= eg_meta_r.queue;
      evt_r.tx.port <= global_port(eg_meta_r.port);
      evt_r.tx.len <= frame_len(eg_meta_r.ncells, eg_meta_r.tail);
      evt_r.drain.valid <= drel_pop;
      evt_r.drain.mc <= !drel_out.wait_free;
      evt_r.drain.reason <= drel_out.wd ? DR_DRAIN_WATCHDOG : DR_DRAIN_DISABLED;
      evt_r.drain.queue <= drel_out.rel.queue;
      evt_r.drain.src <= drel_out.rel.src;
      evt_r.drain.len <= drel_out.len;

      held_r <= free_hs ? held_base_m1 : held_base;
      unlock_r <= unlock_r + DREL_CNT_W'(free_hs && free_out.rel) -
          DREL_CNT_W'(drel_pop && drel_out.wait_free);
      out_r <= out_r + OUT_W'(i_grant_valid || i_wd_grant) - OUT_W'(rsp_valid_r);
      // Reads in flight whose frame releases through the drain FIFO (a cut stop read too);
      // the switch's mark, late in the cycle, only selects
      drain_out_r <= mark_in_flight ? drain_out_base + 1'b1 : drain_out_base;
    end
  end

  // Frame contexts and pointers are qualified by the valid bits: not reset
  always_ff @(posedge i_clk) begin
    cur_r  <= cur_nxt;
    ptr_r  <= ptr_nxt;
    prev_r <= prev_nxt;
  end

  assign o_rd_valid = rd_valid_r;
  assign o_rd = rd_r;
  assign o_rel_valid = rel_valid_r;
  assign o_rel = rel_r;
  assign o_cpy_done_valid = cpy_valid_r;
  assign o_cpy_done = cpy_r;
  assign o_evt = evt_r;

  // Only PORT_EN is used (frames cut by a disable); the egress register keeps last and
  // tkeep decoded
  logic unused_in;
  assign unused_in = ^{i_cfg, eg_meta_r.last};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (PPORT_W < ROB_W)
    else $fatal(1, "drain tag needs {last, port} in ROB_W bits");
    assert (ROB_SLOTS == (1 << ROB_W))
    else $fatal(1, "ROB ring pointers wrap at ROB_SLOTS");
  end

  logic [PORTS_PER_PIPE-1:0][1:0] port_out_r;  // reads in flight per port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_out_r <= '0;
    end else begin
      for (int p = 0; p < PORTS_PER_PIPE; p++) begin
        port_out_r[p] <= port_out_r[p] + 2'(i_grant_valid && (i_grant_port == pport_t'(p))) -
            2'(rsp_pc && (rsp_port == pport_t'(p)));
      end
    end
  end

  a_job_port_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_job_valid && !i_job_wd |-> !cur_valid_r[job_port] &&
      ((queue_port(
      i_job.queue
  ) >> PPORT_W) == port_t'(PIPE)) && (job_frame.ncells != '0));
  a_grant_can_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_grant_valid |-> o_can_issue[i_grant_port]);
  a_grant_rob :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rob_alloc |-> (o_rob_free != '0) && !rob_busy_r[rob_tail_r]);
  // Responses: a non-drain tag names a busy slot not yet filled, of a read in flight,
  // at the data write and at the registered return
  a_rsp_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rsp_valid && !i_rsp.drain |-> rob_busy_r[i_rsp.tag] && !rob_filled_r[i_rsp.tag]);
  a_rsp_r_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rsp_valid_r && !rsp_drain_r |-> rob_busy_r[rsp_tag_r] && !rob_filled_r[rsp_tag_r]);
  a_rob_data_no_rdw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    eg_load && rob_data_we |-> (i_rsp.tag != rob_head_r));
  a_rsp_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rsp_pc |-> (rsp_last ? prev_busy_r[rsp_port] :
                                (cur_valid_r[rsp_port] && !ptr_valid_r[rsp_port])));
  a_grant_last_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_grant_valid && grant_last |-> !prev_busy_r[i_grant_port]);
  // ROB released in issue order: the head is the oldest busy slot
  a_rob_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      rob_busy_r
  ) == int'(rob_count_r));
  a_rob_head_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rob_count_r != '0) |-> rob_busy_r[rob_head_r] &&
      ((rob_count_r == (ROB_W + 1)'(ROB_SLOTS)) || !rob_busy_r[rob_tail_r]));
  a_free_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_push |-> free_in_ready);
  a_drel_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drel_push |-> drel_in_ready);
  a_held_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (held_r + held_add) >= (held_sub + cnt_t'(free_hs)));
  a_axis_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tvalid && !i_tready |=> o_tvalid && $stable(
      o_tdata
  ) && $stable(
      o_tkeep
  ) && $stable(
      o_tlast
  ) && $stable(
      o_tdest
  ) && $stable(
      o_tuser
  ));
  a_free_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_free_valid && !i_free_ready |=> o_free_valid && $stable(
      o_free_cell
  ));
  // Port disabled mid-frame: one last sent beat per cut frame, never its real last cell
  int port_rob_sum;
  always_comb begin
    port_rob_sum = 0;
    for (int p = 0; p < PORTS_PER_PIPE; p++) port_rob_sum += int'(port_rob_r[p]);
  end
  a_port_rob_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) port_rob_sum == int'(rob_count_r));
  a_stop_not_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rob_pop && head_stop |-> !head_meta.last);
  // Watchdog drain context: jobs of this pipe's unicast queues; reads only with no
  // normal grant and no ROB slot; returns drain returns
  a_wd_job_pipe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wd_job |-> ((queue_port(
      i_job.queue
  ) >> PPORT_W) == port_t'(PIPE)));
  a_wd_grant_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wd_grant |-> o_wd_can_issue && !i_grant_valid && !rob_alloc);
  a_wd_rsp_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_wd |-> rsp_drain_r);
  a_one_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(eg_rel && drel_pop));
  // stf_mcr times a packet's release from the completion: it comes with the REL_COPY
  a_cpy_done_with_rel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cpy_done_valid == (o_rel_valid && (o_rel.kind == REL_COPY)));
  for (genvar p = 0; p < PORTS_PER_PIPE; p++) begin : g_stop_chk
    a_stop_mark_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sw_mark[p] |-> rob_busy_r[newest_tag_r[p]] && !rob_meta_r[newest_tag_r[p]].last &&
        (rob_meta_r[newest_tag_r[p]].port == pport_t'(p)));
    a_stop_pend_frame :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stop_pend_r[p] |-> cur_valid_r[p] && !cur_r[p].drain && !left_one_r[p]);
  end
  for (genvar p = 0; p < PORTS_PER_PIPE; p++) begin : g_port_chk
    a_port_in_flight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) port_out_r[p] <= 2'd2);
    a_port_in_flight_cur :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (port_out_r[p] == 2'd2) |-> prev_busy_r[p]);
  end
`endif

endmodule
