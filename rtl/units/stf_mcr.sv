// Multicast replication: job FIFO in EOP order, packet table with refcounts, two
// copies a cycle into multicast queues, suppression, packet release, reclaim walker.

module stf_mcr
  import stf_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  cfg_t                         i_cfg,
    // Jobs from stf_ing at EOP
    input  logic      [   NUM_PIPES-1:0] i_job_valid,
    input  mc_job_t   [   NUM_PIPES-1:0] i_job,
    output logic                         o_job_room,
    // Copy enqueues to stf_qm
    output logic      [             1:0] o_cpy_valid,
    output qentry_t   [             1:0] o_cpy,
    input  logic      [             1:0] i_cpy_ready,
    // Per-copy checks in stf_adm, answered MC_CHK_WAIT - 1 cycles later
    output logic      [             1:0] o_chk_valid,
    output copy_req_t [             1:0] o_chk,
    input  copy_rsp_t [             1:0] i_chk,
    // Copy completions from stf_rd
    input  logic      [   NUM_PIPES-1:0] i_done_valid,
    input  cpy_done_t [   NUM_PIPES-1:0] i_done,
    // stf_rd's release of that cycle: the copy's REL_COPY, whose queue C[q] gives back
    input  release_t  [   NUM_PIPES-1:0] i_done_rel,
    // Copies of a cut queue (stf_qm), ended as at their egress: held one at a time,
    // each taking a completion lane stf_rd leaves idle
    input  logic                         i_cut_valid,
    input  cpy_done_t                    i_cut,
    input  queue_t                       i_cut_queue,
    output logic                         o_cut_ready,
    // Reclaim walker: link-only reads (stf_buf), frees (stf_fcm)
    output logic      [             1:0] o_lr_valid,
    output link_rd_t  [             1:0] o_lr,
    input  logic      [             1:0] i_lr_ready,
    input  logic      [             1:0] i_lr_rsp_valid,
    input  link_rsp_t [             1:0] i_lr_rsp,
    output logic      [             1:0] o_free_valid,
    output cell_ptr_t [             1:0] o_free_cell,
    input  logic      [             1:0] i_free_ready,
    // Packet releases to stf_adm: lane 0 replication end, lane 1 + p completions of stf_rd p
    output logic      [MC_REL_LANES-1:0] o_rel_valid,
    output release_t  [MC_REL_LANES-1:0] o_rel,
    output cnt_t                         o_held_cells,
    // Cells of released packets not yet freed (SHFREE takes the part past RECLAIM_ALLOW)
    output cnt_t                         o_reclaim_cells,
    // Cells of a packet left unreclaimed by a bad link word (to LEAKED)
    output logic                         o_leak_valid,
    output cnt_t                         o_leak_cells,
    output mcr_evt_t                     o_evt
);

  localparam int JPTR_W = $clog2(MC_JOB_DEPTH);
  localparam int JCNT_W = JPTR_W + 1;
  localparam int OCNT_W = $clog2(MC_OUT_DEPTH + 1);
  localparam int TBL_ROWS = MC_PKTS / MC_TBL_BANKS;
  localparam int TBL_ROW_W = $clog2(TBL_ROWS);
  localparam int NSRC = MC_REL_LANES;  // refcount updaters: replication, completions


  // ---------------------------------------------------------------------------
  // Job FIFO: both pipes at EOP, pipe 0 first
  // ---------------------------------------------------------------------------
  mc_job_t job_mem_r[MC_JOB_DEPTH];
  logic [JPTR_W-1:0] job_rd_r;
  logic [JPTR_W-1:0] job_wr_r;
  logic [JCNT_W-1:0] job_cnt_r;
  logic [JCNT_W-1:0] job_push_n;
  logic [JCNT_W-1:0] job_cnt_nxt;
  logic [NUM_PIPES-1:0][JCNT_W-1:0] job_off;
  mc_job_t job_head;
  logic job_load;
  logic room_r;
  logic [MC_FREEP_W-1:0] pkt_credit_r;  // free packet entries not promised to a job
  logic [MC_FREEP_W-1:0] pkt_credit_nxt;
  cnt_t held_r;
  cnt_t held_in;
  cnt_t held_dec;  // freed or leaked by the walker
  cnt_t held_nxt;
  cnt_t reclaim_nxt;
  cnt_t reclaim_r;  // cells of released packets not yet freed or leaked
  cnt_t rel_next_cells;
  logic unused_cfg;

  function automatic logic [JPTR_W-1:0] job_ptr_add(input logic [JPTR_W-1:0] ptr,
                                                    input logic [JPTR_W-1:0] n);
    return ptr + n;
  endfunction

  always_comb begin
    job_push_n = '0;
    held_in = '0;
    for (int p = 0; p < NUM_PIPES; p++) begin
      job_off[p] = job_push_n;
      job_push_n = job_push_n + JCNT_W'(i_job_valid[p]);
      if (i_job_valid[p]) held_in = held_in + cnt_t'(frame_cells(i_job[p].info.len));
    end
  end

  assign job_head = job_mem_r[job_rd_r];
  assign job_cnt_nxt = job_cnt_r + job_push_n - JCNT_W'(job_load);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_rd_r  <= '0;
      job_wr_r  <= '0;
      job_cnt_r <= '0;
    end else begin
      job_wr_r <= job_ptr_add(job_wr_r, JPTR_W'(job_push_n));
      if (job_load) job_rd_r <= job_rd_r + 1'b1;
      job_cnt_r <= job_cnt_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (i_job_valid[p]) job_mem_r[job_ptr_add(job_wr_r, JPTR_W'(job_off[p]))] <= i_job[p];
    end
  end

  // ---------------------------------------------------------------------------
  // Replication. S0 selects up to two bitmap bits of the current job; S1 applies the
  // copy-node and packet-entry thresholds and takes copy nodes; S2 asks stf_adm; S3,
  // MC_CHK_WAIT cycles later, takes its answer, registered at the input, and queues the
  // passing copies for stf_qm.
  // ---------------------------------------------------------------------------
  logic cur_valid_r;
  info_t cur_info_r;
  info_t job_info;
  port_map_t cur_rem_r;  // bitmap bits not yet selected
  logic cur_first_r;
  port_map_t low0;
  port_map_t low1;
  port_map_t rem1;
  port_map_t rem_nxt;
  mc_pair_t sel_pair;
  logic sel_last;
  logic advance;
  logic stall;
  logic [OCNT_W-1:0] credits_r;  // pairs in S1 .. S3 and the hand-off FIFO

  // Packet entries: one free pool per table bank, so a job start can write the bank
  // the walker is not reading
  logic [MC_TBL_BANKS-1:0] pkt_avail;
  logic [MC_TBL_BANKS-1:0][TBL_ROW_W-1:0] pkt_row;
  logic [MC_TBL_BANKS-1:0] pkt_pop;
  logic [MC_TBL_BANKS-1:0] pkt_ret_valid;
  pkt_t new_pkt;
  logic job_ready;
  logic want_walk;
  logic wr_bank;
  logic rd_bank;

  logic s1_valid_r;
  mc_pair_t s1_r;
  logic s2_valid_r;
  mc_pair_t s2_r;
  logic [MC_CHK_WAIT-2:0] wait_valid_r;  // pairs between S2 and S3
  mc_pair_t [MC_CHK_WAIT-2:0] wait_r;
  logic s3_valid_r;
  mc_pair_t s3_r;
  copy_rsp_t [1:0] chk_r;
  mc_pair_t s1_out;

  logic [3:0] node_avail;  // lanes 2/3: room for a pair selected now
  logic [1:0][MCN_W-1:0] node_id;
  logic [1:0] node_pop;
  logic [NUM_PIPES+1:0] node_ret_valid;
  logic [NUM_PIPES+1:0][MCN_W-1:0] node_ret_id;

  logic [MC_QCNT_W-1:0] qcnt_r[NUM_MC_QUEUES];  // copies held per queue
  logic [MC_FREEN_W-1:0] free_nodes_r;
  logic signed [3:0] nodes_delta;  // -2 .. +4 a cycle
  logic signed [3:0] qcnt_delta[NUM_MC_QUEUES];
  alpha_t [NUM_MC_QUEUES-1:0] mc_alpha;
  logic [MC_FREEP_W-1:0] free_pkts_r;
  logic [1:0] dt_ok;
  logic [1:0] s1_pass;
  logic [1:0] s3_ok;
  logic [1:0] s3_fail;

  function automatic port_t onehot_port(input port_map_t onehot);
    port_t idx;
    idx = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (onehot[i]) idx = idx | port_t'(i);
    end
    return idx;
  endfunction

  // alpha x free, alpha = 2^k, k a clamped code (mc_alpha)
  function automatic logic [MC_LIM_W-1:0] dt_limit(input logic [MC_LIM_W-1:0] free,
                                                   input alpha_t k);
    logic [ALPHA_W-1:0] mag;
    mag = k[ALPHA_W-1] ? ALPHA_W'(-k) : ALPHA_W'(k);
    return k[ALPHA_W-1] ? (free >> mag) : (free << mag);
  endfunction

  function automatic queue_t mc_queue_idx(input mcq_t mcq);
    return queue_t'(NUM_UC_QUEUES) + queue_t'(mcq);
  endfunction

  // S0: the two lowest bits left; each is suppressed, or a copy to check
  assign low0 = cur_rem_r & (~cur_rem_r + 1'b1);
  assign rem1 = cur_rem_r & ~low0;
  assign low1 = rem1 & (~rem1 + 1'b1);
  assign rem_nxt = rem1 & ~low1;
  assign sel_last = (rem_nxt == '0);

  always_comb begin
    port_map_t low[2];
    port_t port;
    low[0] = low0;
    low[1] = low1;
    sel_pair = '0;
    sel_pair.info = cur_info_r;
    sel_pair.info.mc = 1'b1;
    sel_pair.first = cur_first_r;
    sel_pair.last = sel_last;
    for (int l = 0; l < 2; l++) begin
      port = onehot_port(low[l]);
      sel_pair.lane[l].mcq = mcq_t'({port, i_cfg.tc_mcqmap[cur_info_r.tc]});
      if (low[l] != '0) begin
        sel_pair.lane[l].sup_src = (port == cur_info_r.src);
        sel_pair.lane[l].sup_dis = (port != cur_info_r.src) && !i_cfg.port_en[port];
        sel_pair.lane[l].chk = (port != cur_info_r.src) && i_cfg.port_en[port];
      end
    end
  end

  // Room in the hand-off FIFO for every pair in flight; copy nodes for this pair and the
  // one in S1, so a passing copy always gets one
  assign stall = (int'(credits_r) >= MC_OUT_DEPTH) || !node_avail[3];
  assign advance = cur_valid_r && !stall;
  assign job_ready = (job_cnt_r != '0) && (!cur_valid_r || (advance && sel_last));
  // The release table takes the packet's entry at job start
  assign job_load = job_ready && pkt_avail[wr_bank];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
      cur_first_r <= 1'b0;
      cur_rem_r   <= '0;
    end else begin
      if (job_load) begin
        cur_valid_r <= 1'b1;
        cur_first_r <= 1'b1;
        cur_rem_r   <= job_head.bitmap;
      end else if (advance) begin
        cur_valid_r <= !sel_last;
        cur_first_r <= 1'b0;
        cur_rem_r   <= rem_nxt;
      end
    end
  end

  always_comb begin
    job_info = job_head.info;
    job_info.pkt = new_pkt;
  end

  always_ff @(posedge i_clk) begin
    if (job_load) cur_info_r <= job_info;
  end

  // S1: thresholds per multicast queue, then copy nodes in lane order. Alpha codes are
  // clamped per queue, before the queue select, and registered with the pair in S0.
  always_comb begin
    for (int q = 0; q < NUM_MC_QUEUES; q++) begin
      mc_alpha[q] = alpha_clamp(alpha_t'(i_cfg.alpha[NUM_UC_QUEUES+q]));
    end
  end

  alpha_t [1:0] s1_alpha_r;

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < 2; l++) s1_alpha_r[l] <= mc_alpha[sel_pair.lane[l].mcq];
  end

  always_comb begin
    logic [MC_LIM_W-1:0] lim_nodes;
    logic [MC_LIM_W-1:0] lim_pkts;
    logic [MC_QCNT_W-1:0] held;
    alpha_t k;
    int n;
    s1_out = s1_r;
    node_pop = '0;
    n = 0;
    for (int l = 0; l < 2; l++) begin
      held = qcnt_r[s1_r.lane[l].mcq];
      k = s1_alpha_r[l];
      lim_nodes = dt_limit(MC_LIM_W'(free_nodes_r), k);
      lim_pkts = dt_limit(MC_LIM_W'(free_pkts_r), k);
      dt_ok[l] = s1_valid_r && s1_r.lane[l].chk && (MC_LIM_W'(held) < lim_nodes) &&
                 (MC_LIM_W'(held) < lim_pkts);
      s1_pass[l] = 1'b0;
      s1_out.lane[l].node = node_id[n];
      if (dt_ok[l] && node_avail[n]) begin
        s1_pass[l] = 1'b1;
        node_pop[n] = 1'b1;
        n = 1;
      end else if (dt_ok[l]) begin
        n = 1;  // no node left: the second lane cannot have one either
      end
      s1_out.lane[l].chk = s1_pass[l];
      s1_out.lane[l].dt_drop = s1_r.lane[l].chk && !s1_pass[l];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      wait_valid_r <= '0;
      s3_valid_r <= 1'b0;
      chk_r <= '0;
    end else begin
      s1_valid_r <= advance;
      s2_valid_r <= s1_valid_r;
      wait_valid_r <= {wait_valid_r[MC_CHK_WAIT-3:0], s2_valid_r};
      s3_valid_r <= wait_valid_r[MC_CHK_WAIT-2];
      chk_r <= i_chk;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_r   <= sel_pair;
    s2_r   <= s1_out;
    wait_r <= {wait_r[MC_CHK_WAIT-3:0], s2_r};
    s3_r   <= wait_r[MC_CHK_WAIT-2];
  end

  // S2: checks to stf_adm
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      o_chk_valid[l]  = s2_valid_r && s2_r.lane[l].chk;
      o_chk[l].queue  = mc_queue_idx(s2_r.lane[l].mcq);
      o_chk[l].ncells = frame_cells(s2_r.info.len);
    end
  end

  // S3: answers; every selected bit gets one outcome here
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      s3_ok[l] = s3_valid_r && s3_r.lane[l].chk && chk_r[l].ok;
      s3_fail[l] = s3_valid_r && s3_r.lane[l].chk && !chk_r[l].ok;
      o_evt.sup_src[l] = s3_valid_r && s3_r.lane[l].sup_src;
      o_evt.sup_dis[l] = s3_valid_r && s3_r.lane[l].sup_dis;
      o_evt.cpy_drop[l] = (s3_valid_r && s3_r.lane[l].dt_drop) || s3_fail[l];
      o_evt.wred[l] = s3_fail[l] && chk_r[l].wred;
      // Statistics: every copy not suppressed, enqueued or refused
      o_evt.copy[l].valid = s3_ok[l] || o_evt.cpy_drop[l];
      o_evt.copy[l].ok = s3_ok[l];
      o_evt.copy[l].ecn = s3_ok[l] && chk_r[l].ecn;
      o_evt.copy[l].queue = mc_queue_idx(s3_r.lane[l].mcq);
      o_evt.copy[l].len = s3_r.info.len;
    end
  end

  // ---------------------------------------------------------------------------
  // Hand-off FIFO of copy pairs: outcomes wait here for stf_qm, so its ready stalls
  // selection only when pairs in the tests and the FIFO reach MC_OUT_DEPTH. A pair
  // retires when both its copies are taken, so each multicast queue sees jobs in order.
  // ---------------------------------------------------------------------------
  mc_out_t              out_in;
  mc_out_t              out_head;
  logic                 out_valid;
  logic                 out_room;
  logic    [OCNT_W-1:0] out_cnt;
  logic    [       1:0] out_done_r;  // head copies already accepted
  logic                 out_push;
  logic                 out_retire;
  logic    [       1:0] cpy_fire;
  logic                 s3_release;

  assign out_push   = |s3_ok;
  assign s3_release = s3_valid_r && !out_push;

  always_comb begin
    out_in = '0;
    for (int l = 0; l < 2; l++) begin
      out_in.valid[l] = s3_ok[l];
      out_in.ecn[l]   = chk_r[l].ecn;
      out_in.mcq[l]   = s3_r.lane[l].mcq;
      out_in.node[l]  = s3_r.lane[l].node;
    end
    out_in.info = s3_r.info;
  end

  stf_fifo #(
      .WIDTH($bits(mc_out_t)),
      .DEPTH(MC_OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(out_push),
      .o_ready(out_room),
      .i_data (out_in),
      .o_valid(out_valid),
      .i_ready(out_retire),
      .o_data (out_head),
      .o_count(out_cnt)
  );

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      o_cpy_valid[l] = out_valid && out_head.valid[l] && !out_done_r[l];
      o_cpy[l].queue = mc_queue_idx(out_head.mcq[l]);
      o_cpy[l].node = node_t'(NUM_CELLS) + node_t'(out_head.node[l]);
      o_cpy[l].info = out_head.info;
      o_cpy[l].info.ecn = out_head.ecn[l];
    end
  end

  assign cpy_fire   = o_cpy_valid & i_cpy_ready;
  assign out_retire = out_valid && ((out_head.valid & ~(out_done_r | cpy_fire)) == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_done_r <= '0;
      credits_r  <= '0;
    end else begin
      out_done_r <= out_retire ? 2'b00 : (out_done_r | cpy_fire);
      credits_r  <= credits_r + OCNT_W'(advance) - OCNT_W'(s3_release) - OCNT_W'(out_retire);
    end
  end

  // ---------------------------------------------------------------------------
  // Completions: registered twice; the copy's queue comes with its REL_COPY
  // ---------------------------------------------------------------------------
  logic      [NUM_PIPES-1:0] done_valid_r;
  cpy_done_t [NUM_PIPES-1:0] done_r;
  mcq_t      [NUM_PIPES-1:0] done_mcq_r;
  logic      [NUM_PIPES-1:0] done2_valid_r;
  mc_node_t  [NUM_PIPES-1:0] done2_node_r;
  mcq_t      [NUM_PIPES-1:0] done2_mcq;
  mc_node_t  [NUM_PIPES-1:0] done_node;
  mcq_t      [NUM_PIPES-1:0] done_mcq;
  logic      [NUM_PIPES-1:0] done_in_valid;
  cpy_done_t [NUM_PIPES-1:0] done_in;
  logic                      cut_held_r;
  cpy_done_t                 cut_done_r;
  mcq_t                      cut_mcq_r;
  logic      [NUM_PIPES-1:0] cut_lane;  // the idle lane that takes the held completion

  always_comb begin
    cut_lane = '0;
    for (int p = NUM_PIPES - 1; p >= 0; p--) begin
      if (cut_held_r && !i_done_valid[p]) cut_lane = NUM_PIPES'(1) << p;
    end
    for (int p = 0; p < NUM_PIPES; p++) begin
      done_in_valid[p] = i_done_valid[p] || cut_lane[p];
      done_in[p] = cut_lane[p] ? cut_done_r : i_done[p];
      done_node[p] = done_r[p].node[MCN_W-1:0];
      done_mcq[p] = cut_lane[p] ? cut_mcq_r : mcq_t'(i_done_rel[p].queue - queue_t'(NUM_UC_QUEUES));
    end
  end

  assign o_cut_ready = !cut_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_held_r <= 1'b0;
      cut_done_r <= '0;
      cut_mcq_r  <= '0;
    end else if (!cut_held_r) begin
      cut_held_r <= i_cut_valid;
      if (i_cut_valid) begin
        cut_done_r <= i_cut;
        cut_mcq_r  <= mcq_t'(i_cut_queue - queue_t'(NUM_UC_QUEUES));
      end
    end else if (cut_lane != '0) begin
      cut_held_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r  <= '0;
      done2_valid_r <= '0;
    end else begin
      done_valid_r  <= done_in_valid;
      done2_valid_r <= done_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    done_r       <= done_in;
    done_mcq_r   <= done_mcq;
    done2_node_r <= done_node;
    done2_mcq    <= done_mcq_r;
  end

  // Copy nodes come back from refused copies and from completions
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      node_ret_valid[l] = s3_fail[l];
      node_ret_id[l] = s3_r.lane[l].node;
    end
    for (int p = 0; p < NUM_PIPES; p++) begin
      node_ret_valid[2+p] = done2_valid_r[p];
      node_ret_id[2+p] = done2_node_r[p];
    end
  end

  stf_mcr_pool #(
      .ENTRIES(MC_NODES),
      .FRESH  (1'b1),
      .PUSH_N (2 + NUM_PIPES),
      .POP_N  (2),
      .AVAIL_N(4)
  ) u_node_pool (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(node_ret_valid),
      .i_push_id   (node_ret_id),
      .o_avail     (node_avail),
      .o_id        (node_id),
      .i_pop       (node_pop)
  );

  // Per-queue copies held and free copy nodes, counted from S2 (registered) so the
  // S1 check path ends at its flops; a copy passing in S1 is seen a cycle late
  always_comb begin
    nodes_delta = '0;
    for (int l = 0; l < 2; l++) begin
      if (s2_valid_r && s2_r.lane[l].chk) nodes_delta = nodes_delta - 1'b1;
    end
    for (int r = 0; r < 2 + NUM_PIPES; r++) begin
      if (node_ret_valid[r]) nodes_delta = nodes_delta + 1'b1;
    end
    for (int q = 0; q < NUM_MC_QUEUES; q++) begin
      qcnt_delta[q] = '0;
      for (int l = 0; l < 2; l++) begin
        if (s2_valid_r && s2_r.lane[l].chk && (s2_r.lane[l].mcq == mcq_t'(q))) begin
          qcnt_delta[q] = qcnt_delta[q] + 1'b1;
        end
        if (s3_fail[l] && (s3_r.lane[l].mcq == mcq_t'(q))) qcnt_delta[q] = qcnt_delta[q] - 1'b1;
      end
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (done2_valid_r[p] && (done2_mcq[p] == mcq_t'(q))) qcnt_delta[q] = qcnt_delta[q] - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < NUM_MC_QUEUES; q++) qcnt_r[q] <= '0;
      free_nodes_r <= MC_FREEN_W'(MC_NODES);
    end else begin
      for (int q = 0; q < NUM_MC_QUEUES; q++) begin
        qcnt_r[q] <= MC_QCNT_W'(mc_cnt_delta_t'(qcnt_r[q]) + mc_cnt_delta_t'(qcnt_delta[q]));
      end
      free_nodes_r <= MC_FREEN_W'(mc_cnt_delta_t'(free_nodes_r) + mc_cnt_delta_t'(nodes_delta));
    end
  end

  // ---------------------------------------------------------------------------
  // Refcounts: +1 per passing copy, +1 at the first pair and -1 at the last pair of
  // a job, -1 per completion; zero releases the packet on its source's lane and then
  // sends it to the reclaim walker
  // ---------------------------------------------------------------------------
  logic         [NSRC-1:0]            rc_act;
  pkt_t         [NSRC-1:0]            rc_pkt;
  mc_rc_delta_t [NSRC-1:0]            rc_d;
  logic         [NSRC-1:0]            rc_cand;  // may reach zero here
  mc_rel_t                            rep_rel;
  mc_rel_t                            job_rel;
  logic         [NSRC-1:0][PKT_W-1:0] zero_id;
  logic         [     0:0]            zero_avail;
  logic         [     0:0][PKT_W-1:0] zero_head;
  logic         [     0:0]            zero_pop;
  logic                               rc_init_done;

  always_comb begin
    rc_act[0] = s3_valid_r;
    rc_pkt[0] = s3_r.info.pkt;
    rc_d[0] = mc_rc_delta_t'(s3_ok[0]) + mc_rc_delta_t'(s3_ok[1]) +
              mc_rc_delta_t'(s3_r.first) - mc_rc_delta_t'(s3_r.last);
    rc_cand[0] = s3_r.last;
    for (int p = 0; p < NUM_PIPES; p++) begin
      rc_act[1+p] = done_valid_r[p];
      rc_pkt[1+p] = done_r[p].pkt;
      rc_d[1+p] = -mc_rc_delta_t'(1);
      rc_cand[1+p] = 1'b1;
    end
    rep_rel.cells = frame_cells(s3_r.info.len);
    rep_rel.src = s3_r.info.src;
    rep_rel.tc = s3_r.info.tc;
    job_rel.cells = frame_cells(job_head.info.len);
    job_rel.src = job_head.info.src;
    job_rel.tc = job_head.info.tc;
  end

  stf_mcr_rc u_rc (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_valid         (rc_act),
      .i_pkt           (rc_pkt),
      .i_delta         (rc_d),
      .i_cand          (rc_cand),
      .i_first         (s3_r.first),
      .i_rep_rel       (rep_rel),
      .i_tbl_valid     (job_load),
      .i_tbl_pkt       (new_pkt),
      .i_tbl_rel       (job_rel),
      .o_rel_valid     (o_rel_valid),
      .o_rel           (o_rel),
      .o_rel_pkt       (zero_id),
      .o_rel_next_cells(rel_next_cells),
      .i_walk_valid    (zero_pop[0]),
      .i_walk_pkt      (pkt_t'(zero_head[0])),
      .o_init_done     (rc_init_done)
  );

  // Released packets wait here for a walker context
  stf_mcr_pool #(
      .ENTRIES(MC_PKTS),
      .FRESH  (1'b0),
      .PUSH_N (NSRC),
      .POP_N  (1)
  ) u_zero_pool (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(o_rel_valid),
      .i_push_id   (zero_id),
      .o_avail     (zero_avail),
      .o_id        (zero_head),
      .i_pop       (zero_pop)
  );

  // ---------------------------------------------------------------------------
  // Packet table: written when a job starts, read when its walk starts. Two banks by
  // index low bit: the job takes an entry of the bank the walk leaves free, and only
  // when that pool is empty does the walk wait.
  // ---------------------------------------------------------------------------
  logic    [MC_TBL_BANKS-1:0]                tbl_en;
  logic    [MC_TBL_BANKS-1:0]                tbl_we;
  logic    [MC_TBL_BANKS-1:0][TBL_ROW_W-1:0] tbl_addr;
  mc_pkt_t                                   tbl_wdata;
  mc_pkt_t [MC_TBL_BANKS-1:0]                tbl_rdata;
  logic                                      start_pend_r;
  logic                                      start_bank_r;
  pkt_t                                      start_pkt_r;
  logic                                      walk_ready;

  assign want_walk = zero_avail[0] && walk_ready;
  assign rd_bank = zero_head[0][0];
  assign new_pkt = {pkt_row[wr_bank], wr_bank};
  assign zero_pop[0] = want_walk && !(job_load && (wr_bank == rd_bank));

  always_comb begin
    if (want_walk) wr_bank = pkt_avail[!rd_bank] ? !rd_bank : rd_bank;
    else wr_bank = !pkt_avail[0];
    for (int b = 0; b < MC_TBL_BANKS; b++) pkt_pop[b] = job_load && (wr_bank == 1'(b));
  end

  always_comb begin
    tbl_wdata.head  = job_head.info.head;
    tbl_wdata.cells = frame_cells(job_head.info.len);
    for (int b = 0; b < MC_TBL_BANKS; b++) begin
      tbl_we[b]   = job_load && (wr_bank == 1'(b));
      tbl_en[b]   = tbl_we[b] || (zero_pop[0] && (rd_bank == 1'(b)));
      tbl_addr[b] = tbl_we[b] ? new_pkt[PKT_W-1:1] : zero_head[0][PKT_W-1:1];
    end
  end

  for (genvar b = 0; b < MC_TBL_BANKS; b++) begin : g_tbl
    stf_ram_sp #(
        .DEPTH(TBL_ROWS),
        .WIDTH($bits(mc_pkt_t))
    ) u_tbl (
        .i_clk  (i_clk),
        .i_en   (tbl_en[b]),
        .i_we   (tbl_we[b]),
        .i_addr (tbl_addr[b]),
        .i_wdata(tbl_wdata),
        .o_rdata(tbl_rdata[b])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_pend_r <= 1'b0;
    end else begin
      start_pend_r <= zero_pop[0];
    end
  end

  always_ff @(posedge i_clk) begin
    start_bank_r <= rd_bank;
    start_pkt_r  <= pkt_t'(zero_head[0]);
  end

  // The entry is free once the walker has its contents
  for (genvar b = 0; b < MC_TBL_BANKS; b++) begin : g_pkt_pool
    assign pkt_ret_valid[b] = start_pend_r && (start_pkt_r[0] == 1'(b));

    stf_mcr_pool #(
        .ENTRIES(TBL_ROWS),
        .FRESH  (1'b1),
        .PUSH_N (1),
        .POP_N  (1)
    ) u_pkt_pool (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(pkt_ret_valid[b]),
        .i_push_id   (start_pkt_r[PKT_W-1:1]),
        .o_avail     (pkt_avail[b]),
        .o_id        (pkt_row[b]),
        .i_pop       (pkt_pop[b])
    );
  end

  stf_mcr_walk u_walk (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_ready       (walk_ready),
      .i_start_valid (start_pend_r),
      .i_start       (tbl_rdata[start_bank_r]),
      .o_lr_valid    (o_lr_valid),
      .o_lr          (o_lr),
      .i_lr_ready    (i_lr_ready),
      .i_lr_rsp_valid(i_lr_rsp_valid),
      .i_lr_rsp      (i_lr_rsp),
      .o_free_valid  (o_free_valid),
      .o_free_cell   (o_free_cell),
      .i_free_ready  (i_free_ready),
      .o_leak_valid  (o_leak_valid),
      .o_leak_cells  (o_leak_cells),
      .o_held_dec    (held_dec)
  );

  // ---------------------------------------------------------------------------
  // Free packet entries, job room, held cells, RECLAIM. The copy tests count a released
  // packet's entry free 4 cycles after its release, whatever the walker's wait (its
  // earliest walk start); the table and MC_FULL get it back at the walk start. RECLAIM
  // takes a packet's cells in the cycle its release reaches stf_adm, so SHFREE sees both
  // at once.
  // ---------------------------------------------------------------------------
  localparam int REL_N_W = $clog2(NSRC + 1);
  localparam int ENTRY_RET_LAG = 3;  // register stages from the release to the count
  logic [REL_N_W-1:0] rel_n;
  logic [ENTRY_RET_LAG-1:0][REL_N_W-1:0] rel_n_r;  // rel_n_r[i]: released i + 1 cycles ago

  always_comb begin
    rel_n = '0;
    for (int l = 0; l < NSRC; l++) rel_n = rel_n + REL_N_W'(o_rel_valid[l]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_n_r <= '0;
    end else begin
      rel_n_r <= {rel_n_r[ENTRY_RET_LAG-2:0], rel_n};
    end
  end

  assign pkt_credit_nxt = pkt_credit_r - MC_FREEP_W'(job_push_n) + MC_FREEP_W'(start_pend_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_pkts_r <= MC_FREEP_W'(MC_PKTS);
      pkt_credit_r <= MC_FREEP_W'(MC_PKTS);
      room_r <= 1'b0;
      held_r <= '0;
      reclaim_r <= '0;
    end else begin
      free_pkts_r <= free_pkts_r - MC_FREEP_W'(job_load) + MC_FREEP_W'(rel_n_r[ENTRY_RET_LAG-1]);
      pkt_credit_r <= pkt_credit_nxt;
      room_r <= rc_init_done && (int'(job_cnt_nxt) <= MC_JOB_DEPTH - NUM_PIPES) &&
                (pkt_credit_nxt >= MC_FREEP_W'(NUM_PIPES));
      held_r <= held_nxt;
      reclaim_r <= reclaim_nxt;
    end
  end

  // Held and RECLAIM: each one multi-operand add, the late terms (the jobs' cells and the
  // frees accepted) as operands, not through the walker's sum (held_dec)
  always_comb begin
    // whole cells of a job's frame; a partial last cell adds one
    logic [LEN_W-$clog2(CELL_BYTES)-1:0] job_whole;
    held_nxt = held_r - o_leak_cells;
    for (int p = 0; p < NUM_PIPES; p++) begin
      job_whole = i_job[p].info.len[LEN_W-1:$clog2(CELL_BYTES)];
      held_nxt = held_nxt + (cnt_t'(job_whole) & {CNT_W{i_job_valid[p]}}) +
          cnt_t'(i_job_valid[p] && (i_job[p].info.len[$clog2(CELL_BYTES)-1:0] != '0));
    end
    reclaim_nxt = reclaim_r + rel_next_cells - o_leak_cells;
    for (int l = 0; l < 2; l++) begin
      held_nxt = held_nxt - cnt_t'(o_free_valid[l] && i_free_ready[l]);
      reclaim_nxt = reclaim_nxt - cnt_t'(o_free_valid[l] && i_free_ready[l]);
    end
  end

  assign o_job_room = room_r;
  assign unused_cfg = ^i_cfg;  // cfg_t is broadcast; this unit reads a few fields
  assign o_held_cells = held_r;
  assign o_reclaim_cells = reclaim_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_job_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_job_valid != '0) |-> room_r);
  a_job_fifo_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(job_cnt_r) + int'(job_push_n) <= MC_JOB_DEPTH);
  a_pkt_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (pkt_credit_r <= free_pkts_r) && (free_pkts_r <= MC_FREEP_W'(MC_PKTS)));
  // The tests' count leads the table by the released packets not yet walked
  logic [MC_FREEP_W-1:0] chk_table_free_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) chk_table_free_r <= MC_FREEP_W'(MC_PKTS);
    else chk_table_free_r <= chk_table_free_r - MC_FREEP_W'(job_load) + MC_FREEP_W'(start_pend_r);
  end
  a_pkts_free_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chk_table_free_r <= free_pkts_r);
  a_job_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (job_cnt_r != '0) |-> (free_pkts_r != '0));
  a_free_nodes_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_nodes_r <= MC_FREEN_W'(MC_NODES));
  a_node_pop_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (node_pop & ~node_avail[1:0]) == '0);
  a_node_for_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((dt_ok & ~s1_pass) == '0));
  a_credits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(credits_r) <= MC_OUT_DEPTH) && (out_cnt <= credits_r));
  a_out_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_push |-> out_room);
  // A hand-off stall needs stf_qm to have refused copies in MC_OUT_DEPTH - MC_CHK_WAIT - 3
  // cycles since the FIFO was last empty (at most MC_CHK_WAIT + 2 pairs in S1 .. S3, one
  // pushed into the empty FIFO)
  logic [OCNT_W-1:0] chk_refused_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_refused_r <= '0;
    end else if (!out_valid) begin
      chk_refused_r <= '0;
    end else if (((o_cpy_valid & ~i_cpy_ready) != '0) && (chk_refused_r != '1)) begin
      chk_refused_r <= chk_refused_r + 1'b1;  // saturates
    end
  end
  a_handoff_stall_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(credits_r) >= MC_OUT_DEPTH) |-> (int'(chk_refused_r) >= MC_OUT_DEPTH - MC_CHK_WAIT - 3));
  c_handoff_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) int'(credits_r) >= MC_OUT_DEPTH);
  a_held_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_dec <= held_r + held_in);
  // the one-sum updates against the jobs' frame cells and the walker's decrement
  a_held_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    held_nxt == held_r + held_in - held_dec && reclaim_nxt == reclaim_r + rel_next_cells - held_dec);
  // RECLAIM: never negative, and only cells this unit holds
  a_reclaim_not_negative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (SCNT_W'(reclaim_r) + SCNT_W'(rel_next_cells)) >= SCNT_W'(held_dec));
  a_reclaim_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reclaim_r <= held_r);

  // Each packet entry: taken at job start, released once, then walked
  logic [MC_PKTS-1:0] chk_used_r;
  logic [MC_PKTS-1:0] chk_released_r;
  ccnt_t chk_cells_r[MC_PKTS];
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_used_r <= '0;
      chk_released_r <= '0;
    end else begin
      if (job_load) chk_used_r[new_pkt] <= 1'b1;
      for (int l = 0; l < NSRC; l++) begin
        if (o_rel_valid[l]) chk_released_r[zero_id[l]] <= 1'b1;
      end
      if (start_pend_r) begin
        chk_used_r[start_pkt_r] <= 1'b0;
        chk_released_r[start_pkt_r] <= 1'b0;
      end
    end
  end
  always_ff @(posedge i_clk) begin
    if (job_load) chk_cells_r[new_pkt] <= frame_cells(job_head.info.len);
  end
  a_pkt_take_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_load |-> !chk_used_r[new_pkt]);
  a_walk_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start_pend_r |-> chk_released_r[start_pkt_r]);
  for (genvar l = 0; l < NSRC; l++) begin : g_rel_chk
    a_release_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rel_valid[l] |-> chk_used_r[zero_id[l]] && !chk_released_r[zero_id[l]] &&
        (o_rel[l].ncells == cnt_t'(chk_cells_r[zero_id[l]])));
    for (genvar m = 0; m < l; m++) begin : g_pair
      a_release_one_lane :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(o_rel_valid[l] && o_rel_valid[m] && (zero_id[l] == zero_id[m])));
    end
  end
  // A completion's release reaches stf_adm MC_REL_LAG cycles after its REL_COPY, which
  // stf_rd sends with i_done; replication's lane follows the last pair's S3 by two. Each is
  // led by its lag, so an attempt that spans a reset is disabled and $past stays after it.
  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_lag_chk
    a_cpl_rel_lag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ##MC_REL_LAG o_rel_valid[1+p] |-> $past(
        done_in_valid[p], MC_REL_LAG
    ) && (zero_id[1+p] == $past(
        done_in[p].pkt, MC_REL_LAG
    )));
  end
  a_rep_rel_lag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ##2 o_rel_valid[0] |-> $past(
      s3_valid_r && s3_r.last, 2
  ) && (zero_id[0] == $past(
      s3_r.info.pkt, 2
  )));
  for (genvar l = 0; l < 2; l++) begin : g_lane_chk
    a_cpy_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cpy_valid[l] && !i_cpy_ready[l] |=> o_cpy_valid[l] && $stable(
        o_cpy[l]
    ));
  end
  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_done_chk
    a_done_node :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid[p] |-> (i_done[p].node >= node_t'(NUM_CELLS)) &&
                          (i_done[p].node < node_t'(NUM_NODES)));
    a_done_rel :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid[p] |-> (i_done_rel[p].kind == REL_COPY) &&
                          (int'(i_done_rel[p].queue) >= NUM_UC_QUEUES) &&
                          (int'(i_done_rel[p].queue) < NUM_QUEUES));
  end
  // The completion names the queue its copy was enqueued to (the node's, kept here)
  mcq_t chk_node_mcq_r[MC_NODES];
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < 2; l++) begin
      if (s3_ok[l]) chk_node_mcq_r[s3_r.lane[l].node] <= s3_r.lane[l].mcq;
    end
  end
  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_done_q_chk
    a_done_queue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid[p] |-> (done_mcq[p] == chk_node_mcq_r[i_done[p].node[MCN_W-1:0]]));
  end
  a_cut_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cut_valid && o_cut_ready |-> (i_cut.node >= node_t'(NUM_CELLS)) &&
      (i_cut.node < node_t'(NUM_NODES)) && (int'(i_cut_queue) >= NUM_UC_QUEUES) &&
      (mcq_t'(i_cut_queue - queue_t'(NUM_UC_QUEUES)) == chk_node_mcq_r[i_cut.node[MCN_W-1:0]]));
  a_cut_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cut_held_r && (cut_lane == '0) |=> cut_held_r && $stable(
      cut_done_r
  ));
  a_cut_lane_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (cut_lane & i_done_valid) == '0);
  for (genvar q = 0; q < NUM_MC_QUEUES; q++) begin : g_qcnt_chk
    a_qcnt_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) qcnt_r[q] <= MC_QCNT_W'(MC_NODES));
  end
`endif

endmodule
