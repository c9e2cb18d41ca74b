// Property harness of stf_qm for SymbiYosys and Verilator: legal enqueues and dequeues
// from free inputs, node banks as stf_lnk, and a scoreboard of one symbolic queue with
// one tracked entry (order, nothing lost or duplicated, descriptor intact).

module stf_qm_fv
  import stf_pkg::*;
#(
    localparam int LEN_SPAN_W = 6,  // frames of 64 .. 127 bytes: one cell each
    // Nodes in use: unicast 0 .. 31 (node rows 0 .. 3), copies NUM_CELLS .. + 7 (one row)
    localparam int UC_NODE_W  = 5,
    localparam int MC_NODE_W  = 3
) (
    input logic i_clk,
    input logic i_rst_n,
    input queue_t i_sym_queue,  // taken during reset
    input node_t i_sym_node,  // taken during reset
    input logic i_track,  // track this enqueue of it
    input logic [NUM_PIPES-1:0] i_enq_req,
    input logic [NUM_PIPES-1:0][UCQ_W-1:0] i_enq_queue,
    input logic [NUM_PIPES-1:0][UC_NODE_W-1:0] i_enq_node,
    input info_t [NUM_PIPES-1:0] i_enq_info,
    input logic [1:0] i_cpy_req,
    input logic [1:0][MCQ_W-1:0] i_cpy_queue,
    input logic [1:0][MC_NODE_W-1:0] i_cpy_node,
    input info_t [1:0] i_cpy_info,
    input logic [NUM_PIPES-1:0] i_deq_req,
    input queue_t [NUM_PIPES-1:0] i_deq_queue,
    // For the simulation driver
    output logic [NUM_QUEUES-1:0] o_q_ready,
    output logic [2**UC_NODE_W+2**MC_NODE_W-1:0] o_busy
);

  localparam int LEN_MIN = MIN_FRAME_BYTES;
  localparam int UC_LAG = 7;  // a unicast enqueue in e needs o_near_full low in e - 7
  localparam int CNT_Q_W = $clog2(NUM_NODES + 1);
  localparam int SRC_W = $clog2(QM_ENQ_SRC + 1);

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  cfg_t cfg;
  logic [NUM_PIPES-1:0] enq_valid;
  qentry_t [NUM_PIPES-1:0] enq;
  logic near_full;
  logic [1:0] cpy_valid;
  qentry_t [1:0] cpy;
  logic [1:0] cpy_ready;
  logic [NUM_PIPES-1:0] deq_valid;
  logic [NUM_PIPES-1:0] job_valid;
  qentry_t [NUM_PIPES-1:0] job;
  logic [NUM_QUEUES-1:0] q_ready;
  logic [NUM_QUEUES-1:0] q_nonempty;
  info_t [NUM_QUEUES-1:0] q_head;
  logic [NODE_BANKS-1:0] nx_en;
  logic [NODE_BANKS-1:0] nx_we;
  logic [NODE_BANKS-1:0][NODE_ROW_W-1:0] nx_addr;
  qm_next_t [NODE_BANKS-1:0] nx_wdata;
  qm_next_t [NODE_BANKS-1:0] nx_rdata;
  logic [NODE_BANKS-1:0] nf_en;
  logic [NODE_BANKS-1:0] nf_we;
  logic [NODE_BANKS-1:0][NODE_ROW_W-1:0] nf_addr;
  qm_info_t [NODE_BANKS-1:0] nf_wdata;
  qm_info_t [NODE_BANKS-1:0] nf_rdata;
  logic rel_valid;
  release_t rel;
  cnt_t held_cells;
  logic leak_valid;
  cnt_t leak_cells;
  logic [NUM_QUEUES-1:0] q_cut;
  logic cpl_valid;
  cpy_done_t cpl;
  queue_t cpl_queue;

  assign cfg = '0;

  stf_qm u_qm (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (cfg),
      .i_enq_valid (enq_valid),
      .i_enq       (enq),
      .o_near_full (near_full),
      .i_cpy_valid (cpy_valid),
      .i_cpy       (cpy),
      .o_cpy_ready (cpy_ready),
      .i_deq_valid (deq_valid),
      .i_deq_queue (i_deq_queue),
      .o_job_valid (job_valid),
      .o_job       (job),
      .o_q_ready   (q_ready),
      .o_q_nonempty(q_nonempty),
      .o_q_head    (q_head),
      .o_nx_en     (nx_en),
      .o_nx_we     (nx_we),
      .o_nx_addr   (nx_addr),
      .o_nx_wdata  (nx_wdata),
      .i_nx_rdata  (nx_rdata),
      .i_nx_uncorr ('0),
      .o_nf_en     (nf_en),
      .o_nf_we     (nf_we),
      .o_nf_addr   (nf_addr),
      .o_nf_wdata  (nf_wdata),
      .i_nf_rdata  (nf_rdata),
      .i_nf_uncorr ('0),
      .o_rel_valid (rel_valid),
      .o_rel       (rel),
      .o_held_cells(held_cells),
      .o_leak_valid(leak_valid),
      .o_leak_cells(leak_cells),
      .o_q_cut     (q_cut),
      .o_cpl_valid (cpl_valid),
      .o_cpl       (cpl),
      .o_cpl_queue (cpl_queue),
      .i_cpl_ready (1'b1)
  );

  // ---------------------------------------------------------------------------
  // Node banks as stf_lnk: one operation a bank a cycle, read word NODE_RD_LAT later.
  // Only the rows of the nodes in use are kept: unicast rows 0 .. 3, the copies' row.
  // ---------------------------------------------------------------------------
  localparam int UC_ROWS = 2 ** (UC_NODE_W - NODE_BANK_W);
  localparam int MC_ROW = NUM_CELLS / NODE_BANKS;
  localparam int MODEL_ROWS = UC_ROWS + 1;
  localparam int MROW_W = $clog2(MODEL_ROWS);

  function automatic logic [MROW_W-1:0] model_row(input logic [NODE_ROW_W-1:0] row);
    return (int'(row) == MC_ROW) ? MROW_W'(UC_ROWS) : MROW_W'(row);
  endfunction

  function automatic logic row_kept(input logic [NODE_ROW_W-1:0] row);
    return (int'(row) < UC_ROWS) || (int'(row) == MC_ROW);
  endfunction

  qm_next_t [NODE_BANKS-1:0][MODEL_ROWS-1:0] nx_mem_r;
  qm_info_t [NODE_BANKS-1:0][MODEL_ROWS-1:0] nf_mem_r;
  qm_next_t [NODE_RD_LAT-1:0][NODE_BANKS-1:0] nx_rd_r;
  qm_info_t [NODE_RD_LAT-1:0][NODE_BANKS-1:0] nf_rd_r;
  logic rows_kept;

  always_comb begin
    rows_kept = 1'b1;
    for (int b = 0; b < NODE_BANKS; b++) begin
      if (nx_en[b] && !row_kept(nx_addr[b])) rows_kept = 1'b0;
      if (nf_en[b] && !row_kept(nf_addr[b])) rows_kept = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NODE_BANKS; b++) begin
      if (nx_en[b] && nx_we[b]) nx_mem_r[b][model_row(nx_addr[b])] <= nx_wdata[b];
      if (nf_en[b] && nf_we[b]) nf_mem_r[b][model_row(nf_addr[b])] <= nf_wdata[b];
      nx_rd_r[0][b] <= nx_mem_r[b][model_row(nx_addr[b])];
      nf_rd_r[0][b] <= nf_mem_r[b][model_row(nf_addr[b])];
    end
    for (int s = 1; s < NODE_RD_LAT; s++) begin
      nx_rd_r[s] <= nx_rd_r[s-1];
      nf_rd_r[s] <= nf_rd_r[s-1];
    end
  end

  assign nx_rdata = nx_rd_r[NODE_RD_LAT-1];
  assign nf_rdata = nf_rd_r[NODE_RD_LAT-1];

  // ---------------------------------------------------------------------------
  // Neighbours. stf_ing enqueues a unicast frame of one of its ports, one cell, in e
  // only if o_near_full was low in e - 7; stf_mcr offers copies and the unit takes them while o_cpy_ready. A node is
  // in one queue at a time: it is enqueued again only after its job. The schedulers
  // dequeue only a ready queue of their own pipe.
  // ---------------------------------------------------------------------------
  localparam int USED_NODES = 2 ** UC_NODE_W + 2 ** MC_NODE_W;

  // Index of a node in use: unicast nodes first, then the copies'
  function automatic int used_idx(input node_t node);
    if (int'(node) >= NUM_CELLS)
      return 2 ** UC_NODE_W + int'(MC_NODE_W'(node - node_t'(NUM_CELLS)));
    return int'(UC_NODE_W'(node));
  endfunction

  logic [UC_LAG-1:0] near_full_hist_r;
  logic [USED_NODES-1:0] busy_r;  // queued: enqueued, its job not yet out
  logic [USED_NODES-1:0] busy_nxt;
  logic [QM_ENQ_SRC-1:0] src_valid;
  qentry_t [QM_ENQ_SRC-1:0] src;

  always_comb begin
    logic [USED_NODES-1:0] taken;
    taken = busy_r;
    for (int p = 0; p < NUM_PIPES; p++) begin
      enq[p].queue = queue_t'(i_enq_queue[p]);
      enq[p].node = node_t'(i_enq_node[p]);
      enq[p].info = i_enq_info[p];
      enq[p].info.head = cell_ptr_t'(i_enq_node[p]);  // a unicast frame's node is its head cell
      enq[p].info.len = len_t'(LEN_MIN) + len_t'(i_enq_info[p].len[LEN_SPAN_W-1:0]);
      enq[p].info.mc = 1'b0;
      enq[p].info.cnt_a = ccnt_t'(i_enq_info[p].cnt_a[0]);
      // The ingress port is one of the enqueueing pipe's
      enq[p].info.src = port_t'(p * PORTS_PER_PIPE) + port_t'(pport_t'(i_enq_info[p].src));
      enq_valid[p] = i_enq_req[p] && !near_full_hist_r[UC_LAG-1] && !taken[used_idx(enq[p].node)];
      if (enq_valid[p]) taken[used_idx(enq[p].node)] = 1'b1;
    end
    for (int c = 0; c < 2; c++) begin
      cpy[c].queue = queue_t'(NUM_UC_QUEUES) + queue_t'(i_cpy_queue[c]);
      cpy[c].node = node_t'(NUM_CELLS) + node_t'(i_cpy_node[c]);
      cpy[c].info = i_cpy_info[c];
      cpy[c].info.len = len_t'(LEN_MIN) + len_t'(i_cpy_info[c].len[LEN_SPAN_W-1:0]);
      cpy[c].info.mc = 1'b1;
      cpy[c].info.cnt_a = '0;
      cpy_valid[c] = i_cpy_req[c] && !taken[used_idx(cpy[c].node)];
      if (cpy_valid[c] && cpy_ready[c]) taken[used_idx(cpy[c].node)] = 1'b1;
    end
    for (int p = 0; p < NUM_PIPES; p++) begin
      deq_valid[p] = i_deq_req[p] && q_ready[i_deq_queue[p]] &&
          (port_pipe(queue_port(i_deq_queue[p])) == PIPE_W'(p));
    end
    // Enqueues in the unit's source order
    for (int p = 0; p < NUM_PIPES; p++) begin
      src_valid[p] = enq_valid[p];
      src[p] = enq[p];
    end
    for (int c = 0; c < 2; c++) begin
      src_valid[NUM_PIPES+c] = cpy_valid[c] && cpy_ready[c];
      src[NUM_PIPES+c] = cpy[c];
    end
    busy_nxt = taken;
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (job_valid[p]) busy_nxt[used_idx(job[p].node)] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      near_full_hist_r <= '0;
      busy_r <= '0;
    end else begin
      near_full_hist_r <= {near_full_hist_r[UC_LAG-2:0], near_full};
      busy_r <= busy_nxt;
    end
  end

  assign o_q_ready = q_ready;
  assign o_busy = busy_r;

  // ---------------------------------------------------------------------------
  // Scoreboard of the symbolic queue: its frame count by enqueue and dequeue, and the
  // tracked entry with the number of jobs of the queue still due before it
  // ---------------------------------------------------------------------------
  queue_t sym_queue_r;
  node_t sym_node_r;
  logic [CNT_Q_W-1:0] cnt_r;
  logic trk_r;  // tracked entry enqueued, its job not yet out
  logic done_r;  // its job is out
  logic sym_deq_r;  // tracked entry dequeued, its job due
  logic again_r;  // the node was enqueued again after the job
  logic [CNT_Q_W-1:0] ahead_r;  // jobs of the queue due before the tracked entry's
  logic [CNT_Q_W-1:0] deq_ahead_r;  // dequeues of the queue due before its dequeue
  logic [CNT_Q_W-1:0] ahead_max_r;
  info_t info_r;
  logic start;
  logic [CNT_Q_W-1:0] start_ahead;
  info_t start_info;
  logic [SRC_W-1:0] n_enq_q;
  logic deq_q;
  logic [NUM_PIPES-1:0] job_q;
  logic job_any_q;
  logic sym_enq;

  always_comb begin
    n_enq_q = '0;
    start = 1'b0;
    start_ahead = '0;
    start_info = '0;
    sym_enq = 1'b0;
    for (int s = 0; s < QM_ENQ_SRC; s++) begin
      if (src_valid[s] && (src[s].node == sym_node_r)) sym_enq = 1'b1;
      if (src_valid[s] && (src[s].queue == sym_queue_r)) begin
        if ((src[s].node == sym_node_r) && i_track && !trk_r) begin
          start = 1'b1;
          start_ahead = cnt_r + CNT_Q_W'(n_enq_q);  // queued, and earlier sources now
          start_info = src[s].info;
        end
        n_enq_q = n_enq_q + 1'b1;
      end
    end
    deq_q = 1'b0;
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (deq_valid[p] && (i_deq_queue[p] == sym_queue_r)) deq_q = 1'b1;
      job_q[p] = job_valid[p] && (job[p].queue == sym_queue_r);
    end
    job_any_q = job_q != '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sym_queue_r <= i_sym_queue;
      sym_node_r <= i_sym_node;
      cnt_r <= '0;
      trk_r <= 1'b0;
      done_r <= 1'b0;
      sym_deq_r <= 1'b0;
      again_r <= 1'b0;
      ahead_r <= '0;
      deq_ahead_r <= '0;
      ahead_max_r <= '0;
      info_r <= '0;
    end else begin
      cnt_r <= cnt_r + CNT_Q_W'(n_enq_q) - CNT_Q_W'(deq_q);
      if (start) begin  // a new entry of the node, tracked once the last one is out
        trk_r <= 1'b1;
        done_r <= 1'b0;
        sym_deq_r <= 1'b0;
        ahead_r <= start_ahead;
        deq_ahead_r <= start_ahead - CNT_Q_W'(deq_q);  // a dequeue now takes one ahead
        ahead_max_r <= start_ahead;
        info_r <= start_info;
      end else if (trk_r && job_any_q) begin
        if (ahead_r == '0) begin
          trk_r  <= 1'b0;
          done_r <= 1'b1;
        end else begin
          ahead_r <= ahead_r - 1'b1;
        end
      end
      if (trk_r && deq_q) begin
        if (deq_ahead_r == '0) sym_deq_r <= 1'b1;
        else deq_ahead_r <= deq_ahead_r - 1'b1;
      end
      if (start) again_r <= 1'b0;
      else if (done_r && sym_enq) again_r <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic order_ok;
  logic data_ok;
  logic single_ok;
  logic no_dup_ok;

  always_comb begin
    order_ok  = 1'b1;
    data_ok   = 1'b1;
    single_ok = 1'b1;
    no_dup_ok = 1'b1;
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (trk_r && job_q[p] && ((ahead_r == '0) != (job[p].node == sym_node_r))) order_ok = 1'b0;
      if (trk_r && job_q[p] && (ahead_r == '0) && (job[p].info != info_r)) data_ok = 1'b0;
      if (trk_r && job_valid[p] && (job[p].node == sym_node_r) && !job_q[p]) single_ok = 1'b0;
      if (done_r && !again_r && job_valid[p] && (job[p].node == sym_node_r)) no_dup_ok = 1'b0;
    end
  end

  // The tracked entry's job is the next job of its queue once the jobs ahead are out,
  // and no job of its queue before that names it
  p_qm_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_ok);
  // ... with the descriptor it was enqueued with
  p_qm_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) data_ok);
  // No other queue gives a job of it while it is queued, and no second job follows
  p_qm_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) single_ok);
  p_qm_no_dup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) no_dup_ok);
  // The queue has frames exactly when enqueues outnumber dequeues
  p_qm_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    q_nonempty[sym_queue_r] == (cnt_r != '0));
  // Once the entries ahead are dequeued, a ready head is the tracked entry's
  p_qm_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(trk_r && !sym_deq_r && (deq_ahead_r == '0) && q_ready[sym_queue_r]) ||
        (q_head[sym_queue_r] == info_r));

  // The node banks see only the rows the model keeps
  p_qm_rows_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rows_kept);

  // Reachability: the tracked entry leaves behind two or more entries
  c_qm_order :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    trk_r && job_any_q && (ahead_r == '0) && (int'(ahead_max_r) >= 2));

`ifdef FORMAL
  // Reset in the first cycle; free afterwards (reset under traffic)
  logic fv_first_r = 1'b1;
  always_ff @(posedge i_clk) fv_first_r <= 1'b0;
  m_reset_first :
  assume property (@(posedge i_clk) !fv_first_r || !i_rst_n);
`endif

  logic unused;
  assign unused = ^{rel_valid, rel, held_cells, leak_valid, leak_cells, q_cut, cpl_valid, cpl,
                    cpl_queue};

endmodule
