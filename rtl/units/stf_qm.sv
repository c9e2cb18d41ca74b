// Queue manager: unicast and multicast queues as linked lists of nodes, NEXT and
// INFO in stf_lnk behind posted per-bank write queues with forwarding; head INFO
// cached per queue (stf_qm_qstate, two halves); 2 unicast + 2 copy enqueues and 2
// dequeues a cycle; the cut of a queue with a bad NEXT or INFO word.

module stf_qm
  import stf_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  cfg_t                                      i_cfg,
    // Unicast enqueues from stf_ing, never refused
    input  logic     [ NUM_PIPES-1:0]                 i_enq_valid,
    input  qentry_t  [ NUM_PIPES-1:0]                 i_enq,
    output logic                                      o_near_full,
    // Copy enqueues from stf_mcr
    input  logic     [           1:0]                 i_cpy_valid,
    input  qentry_t  [           1:0]                 i_cpy,
    output logic     [           1:0]                 o_cpy_ready,
    // Dequeues, one per egress pipe, only of a queue with o_q_ready set
    input  logic     [ NUM_PIPES-1:0]                 i_deq_valid,
    input  queue_t   [ NUM_PIPES-1:0]                 i_deq_queue,
    output logic     [ NUM_PIPES-1:0]                 o_job_valid,
    output qentry_t  [ NUM_PIPES-1:0]                 o_job,
    // Cached queue heads
    output logic     [NUM_QUEUES-1:0]                 o_q_ready,
    output logic     [NUM_QUEUES-1:0]                 o_q_nonempty,  // has frames (head may be loading)
    output info_t    [NUM_QUEUES-1:0]                 o_q_head,
    // NEXT and INFO banks in stf_lnk
    output logic     [NODE_BANKS-1:0]                 o_nx_en,
    output logic     [NODE_BANKS-1:0]                 o_nx_we,
    output logic     [NODE_BANKS-1:0][NODE_ROW_W-1:0] o_nx_addr,
    output qm_next_t [NODE_BANKS-1:0]                 o_nx_wdata,
    input  qm_next_t [NODE_BANKS-1:0]                 i_nx_rdata,
    input  logic     [NODE_BANKS-1:0]                 i_nx_uncorr,
    output logic     [NODE_BANKS-1:0]                 o_nf_en,
    output logic     [NODE_BANKS-1:0]                 o_nf_we,
    output logic     [NODE_BANKS-1:0][NODE_ROW_W-1:0] o_nf_addr,
    output qm_info_t [NODE_BANKS-1:0]                 o_nf_wdata,
    input  qm_info_t [NODE_BANKS-1:0]                 i_nf_rdata,
    input  logic     [NODE_BANKS-1:0]                 i_nf_uncorr,
    // Queue cut release to stf_adm, audit and status
    output logic                                      o_rel_valid,
    output release_t                                  o_rel,
    output cnt_t                                      o_held_cells,
    // Cells of a cut unicast queue (to LEAKED, with the cut's release)
    output logic                                      o_leak_valid,
    output cnt_t                                      o_leak_cells,
    output logic     [NUM_QUEUES-1:0]                 o_q_cut,
    // Copies of a cut multicast queue, ended as at their egress (to stf_mcr)
    output logic                                      o_cpl_valid,
    output cpy_done_t                                 o_cpl,
    output queue_t                                    o_cpl_queue,
    input  logic                                      i_cpl_ready
);

  localparam int NEXT_W = $bits(qm_next_t);
  localparam int INFO_W = $bits(qm_info_t);
  localparam int RD_N = NUM_PIPES + 1;  // INFO readers: the channels, then the cut walk
  localparam int QIDX_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;
  localparam int HELD_W = CNT_W + 3;

  logic unused_cfg;
  assign unused_cfg = ^i_cfg;  // no configuration is used here

  function automatic logic src_is_mc(input int s);
    return s >= NUM_PIPES;
  endfunction

  function automatic logic queue_is_mc(input int q);
    return q >= NUM_UC_QUEUES;
  endfunction

  function automatic logic [PIPE_W-1:0] queue_pipe(input queue_t queue);
    return port_pipe(queue_port(queue));
  endfunction

  // ---------------------------------------------------------------------------
  // Per-queue state in stf_qm_qstate, QS_BLOCKS blocks of QS_COUNT queues; their
  // reads are zero for the other block's queues and are joined by OR
  // ---------------------------------------------------------------------------
  localparam int QS_BLOCKS = 2;
  localparam int QS_COUNT = NUM_QUEUES / QS_BLOCKS;

  logic  [QS_BLOCKS-1:0][ QS_COUNT-1:0]               qs_ready;
  logic  [QS_BLOCKS-1:0][ QS_COUNT-1:0]               qs_nonempty;
  info_t [QS_BLOCKS-1:0][ QS_COUNT-1:0]               qs_head;
  logic  [QS_BLOCKS-1:0][NUM_PIPES-1:0][QS_COUNT-1:0] qs_nx_pend;
  logic  [QS_BLOCKS-1:0][NUM_PIPES-1:0][QS_COUNT-1:0] qs_nf_pend;
  logic  [QS_BLOCKS-1:0][ QS_COUNT-1:0]               qs_broken;
  logic  [QS_BLOCKS-1:0][QM_ENQ_SRC-1:0]              qs_src_empty;
  node_t [QS_BLOCKS-1:0][QM_ENQ_SRC-1:0]              qs_src_tail;
  logic  [QS_BLOCKS-1:0][NUM_PIPES-1:0]               qs_deq_one;
  logic  [QS_BLOCKS-1:0][NUM_PIPES-1:0]               qs_deq_two;
  node_t [QS_BLOCKS-1:0][NUM_PIPES-1:0]               qs_deq_head_node;
  info_t [QS_BLOCKS-1:0][NUM_PIPES-1:0]               qs_deq_head_info;
  node_t [QS_BLOCKS-1:0][NUM_PIPES-1:0]               qs_deq_next_node;
  node_t [QS_BLOCKS-1:0][NUM_PIPES-1:0]               qs_nx_pick_node;
  node_t [QS_BLOCKS-1:0][NUM_PIPES-1:0]               qs_nf_pick_node;
  node_t   [QS_BLOCKS-1:0]                            qs_cut_head_node;
  qm_tag_t [QS_BLOCKS-1:0]                            qs_cut_head_tag;
  node_t   [QS_BLOCKS-1:0]                            qs_cut_tail;

  logic  [QM_ENQ_SRC-1:0]                             src_empty;  // queue empty after this cycle
  node_t [QM_ENQ_SRC-1:0]                             src_tail;
  logic  [ NUM_PIPES-1:0]                             deq_one;  // dequeued queue holds one frame
  logic  [ NUM_PIPES-1:0]                             deq_two;  // ... or two
  node_t [ NUM_PIPES-1:0]                             deq_head_node;
  info_t [ NUM_PIPES-1:0]                             deq_head_info;
  node_t [ NUM_PIPES-1:0]                             deq_next_node;
  node_t [ NUM_PIPES-1:0]                             nx_pick_node;
  node_t [ NUM_PIPES-1:0]                             nf_pick_node;
  node_t                                              cut_head_node;
  qm_tag_t                                            cut_head_tag;
  node_t                                              cut_tail;

  always_comb begin
    src_empty = '0;
    src_tail = '0;
    deq_one = '0;
    deq_two = '0;
    deq_head_node = '0;
    deq_head_info = '0;
    deq_next_node = '0;
    nx_pick_node = '0;
    nf_pick_node = '0;
    cut_head_node = '0;
    cut_head_tag = '0;
    cut_tail = '0;
    for (int h = 0; h < QS_BLOCKS; h++) begin
      src_empty = src_empty | qs_src_empty[h];
      cut_head_node = cut_head_node | qs_cut_head_node[h];
      cut_head_tag = cut_head_tag | qs_cut_head_tag[h];
      cut_tail = cut_tail | qs_cut_tail[h];
      for (int s = 0; s < QM_ENQ_SRC; s++) src_tail[s] = src_tail[s] | qs_src_tail[h][s];
      deq_one = deq_one | qs_deq_one[h];
      deq_two = deq_two | qs_deq_two[h];
      for (int p = 0; p < NUM_PIPES; p++) begin
        deq_head_node[p] = deq_head_node[p] | qs_deq_head_node[h][p];
        deq_head_info[p] = info_t'(deq_head_info[p] | qs_deq_head_info[h][p]);
        deq_next_node[p] = deq_next_node[p] | qs_deq_next_node[h][p];
        nx_pick_node[p]  = nx_pick_node[p] | qs_nx_pick_node[h][p];
        nf_pick_node[p]  = nf_pick_node[p] | qs_nf_pick_node[h][p];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Enqueue sources in order: unicast pipe 0, pipe 1, copy 0, copy 1
  // ---------------------------------------------------------------------------
  logic       [QM_ENQ_SRC-1:0] src_valid;
  qentry_t    [QM_ENQ_SRC-1:0] src;
  ccnt_t      [QM_ENQ_SRC-1:0] src_cells;
  qm_tag_t    [QM_ENQ_SRC-1:0] src_tag;  // the tag NEXT of its predecessor keeps

  always_comb begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      src_valid[p] = i_enq_valid[p];
      src[p] = i_enq[p];
    end
    for (int c = 0; c < 2; c++) begin
      src_valid[NUM_PIPES+c] = i_cpy_valid[c] && o_cpy_ready[c];
      src[NUM_PIPES+c] = i_cpy[c];
    end
    for (int s = 0; s < QM_ENQ_SRC; s++) begin
      src_cells[s] = frame_cells(src[s].info.len);
      src_tag[s] = qm_tag(src[s].info.mc, src[s].info.pkt, src[s].info.src, src[s].info.tc,
                          src[s].info.lossless, src[s].info.cnt_a);
    end
  end

  // ---------------------------------------------------------------------------
  // Dequeue decode and the cut taking effect this cycle
  // ---------------------------------------------------------------------------
  logic   [ NUM_PIPES-1:0] deq_info;  // frames left: INFO[new head] is read
  logic   [ NUM_PIPES-1:0] deq_next;  // two or more left: NEXT[new head] is read
  logic                    cut_now;
  queue_t                  cut_queue;

  always_comb begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      deq_info[p] = i_deq_valid[p] && !deq_one[p];
      deq_next[p] = deq_info[p] && !deq_two[p];
    end
  end

  // ---------------------------------------------------------------------------
  // Link stage: each enqueue links behind the queue's tail or an earlier enqueue
  // of this cycle, or becomes the head of a queue that is (or becomes) empty. Linked
  // behind: NEXT of the predecessor gets the node and its tag, INFO of the node gets
  // the descriptor and the predecessor (the head writes neither).
  // ---------------------------------------------------------------------------
  logic  [QM_ENQ_SRC-1:0]             nx_wr_valid;
  node_t [QM_ENQ_SRC-1:0]             nx_wr_node;
  logic  [QM_ENQ_SRC-1:0][NEXT_W-1:0] nx_wr_data;
  logic  [QM_ENQ_SRC-1:0]             nf_wr_valid;
  node_t [QM_ENQ_SRC-1:0]             nf_wr_node;
  logic  [QM_ENQ_SRC-1:0][INFO_W-1:0] nf_wr_data;

  always_comb begin
    for (int s = 0; s < QM_ENQ_SRC; s++) begin
      queue_t   queue;
      logic     first;
      node_t    prev_node;
      qm_next_t next_word;
      qm_info_t info_word;
      queue = src[s].queue;
      first = 1'b1;
      prev_node = src_tail[s];
      for (int j = 0; j < s; j++) begin
        if (src_valid[j] && (src[j].queue == queue)) begin
          first = 1'b0;
          prev_node = src[j].node;
        end
      end
      next_word.node = src[s].node;
      next_word.tag = src_tag[s];
      info_word.info = src[s].info;
      info_word.prev = prev_node;
      nx_wr_valid[s] = src_valid[s] && !(first && src_empty[s]);
      nx_wr_node[s] = prev_node;
      nx_wr_data[s] = next_word;
      nf_wr_valid[s] = nx_wr_valid[s];
      nf_wr_node[s] = src[s].node;
      nf_wr_data[s] = info_word;
    end
  end

  // ---------------------------------------------------------------------------
  // Node memories
  // ---------------------------------------------------------------------------
  qm_fetch_t [ NUM_PIPES-1:0]             nx_req_r;
  qm_fetch_t [ NUM_PIPES-1:0]             nf_req_r;
  qm_fetch_t [ NUM_PIPES-1:0]             nx_req_nxt;
  qm_fetch_t [ NUM_PIPES-1:0]             nf_req_nxt;
  logic      [ NUM_PIPES-1:0]             nx_grant;
  logic      [ NUM_PIPES-1:0]             nf_grant;
  logic      [ NUM_PIPES-1:0]             nx_ret_valid;
  queue_t    [ NUM_PIPES-1:0]             nx_ret_tag;
  logic      [ NUM_PIPES-1:0][NEXT_W-1:0] nx_ret_data;
  qm_next_t  [ NUM_PIPES-1:0]             nx_ret_next;
  logic      [ NUM_PIPES-1:0]             nx_ret_err;
  logic      [      RD_N-1:0]             nf_ret_valid;
  queue_t    [      RD_N-1:0]             nf_ret_tag;
  logic      [      RD_N-1:0][INFO_W-1:0] nf_ret_data;
  logic      [      RD_N-1:0]             nf_ret_err;
  logic                                   nx_near_full;
  logic                                   nf_near_full;
  node_t     [ NUM_PIPES-1:0]             nx_rd_node;
  queue_t    [ NUM_PIPES-1:0]             nx_rd_tag;
  logic      [ NUM_PIPES-1:0]             nx_rd_valid;
  node_t     [      RD_N-1:0]             nf_rd_node;
  queue_t    [      RD_N-1:0]             nf_rd_tag;
  logic      [      RD_N-1:0]             nf_rd_valid;
  logic      [      RD_N-1:0]             nf_grant_all;
  logic                                   walk_rd_valid;
  node_t                                  walk_rd_node;
  logic      [NODE_BANKS-1:0][NEXT_W-1:0] nx_wdata_bits;
  logic      [NODE_BANKS-1:0][NEXT_W-1:0] nx_rdata_bits;
  logic      [NODE_BANKS-1:0][INFO_W-1:0] nf_wdata_bits;
  logic      [NODE_BANKS-1:0][INFO_W-1:0] nf_rdata_bits;

  always_comb begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      nx_rd_valid[p] = nx_req_r[p].valid;
      nx_rd_node[p]  = nx_req_r[p].node;
      nx_rd_tag[p]   = nx_req_r[p].queue;
      nf_rd_valid[p] = nf_req_r[p].valid;
      nf_rd_node[p]  = nf_req_r[p].node;
      nf_rd_tag[p]   = nf_req_r[p].queue;
      nf_grant[p]    = nf_grant_all[p];
      nx_ret_next[p] = qm_next_t'(nx_ret_data[p]);
    end
    nf_rd_valid[RD_N-1] = walk_rd_valid;
    nf_rd_node[RD_N-1]  = walk_rd_node;
    nf_rd_tag[RD_N-1]   = '0;
    for (int b = 0; b < NODE_BANKS; b++) begin
      o_nx_wdata[b] = qm_next_t'(nx_wdata_bits[b]);
      nx_rdata_bits[b] = i_nx_rdata[b];
      o_nf_wdata[b] = qm_info_t'(nf_wdata_bits[b]);
      nf_rdata_bits[b] = i_nf_rdata[b];
    end
  end

  stf_qm_node #(
      .WIDTH(NEXT_W)
  ) u_next (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_wr_valid (nx_wr_valid),
      .i_wr_node  (nx_wr_node),
      .i_wr_data  (nx_wr_data),
      .i_rd_valid (nx_rd_valid),
      .i_rd_node  (nx_rd_node),
      .i_rd_tag   (nx_rd_tag),
      .o_rd_grant (nx_grant),
      .o_ret_valid(nx_ret_valid),
      .o_ret_tag  (nx_ret_tag),
      .o_ret_data (nx_ret_data),
      .o_ret_err  (nx_ret_err),
      .o_near_full(nx_near_full),
      .o_en       (o_nx_en),
      .o_we       (o_nx_we),
      .o_addr     (o_nx_addr),
      .o_wdata    (nx_wdata_bits),
      .i_rdata    (nx_rdata_bits),
      .i_uncorr   (i_nx_uncorr)
  );

  // INFO: a unicast frame's head cell is its node id; those rings do not store it
  stf_qm_node #(
      .WIDTH      (INFO_W),
      .RD_N       (RD_N),
      .NODE_DATA_W(CELL_W)
  ) u_info (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_wr_valid (nf_wr_valid),
      .i_wr_node  (nf_wr_node),
      .i_wr_data  (nf_wr_data),
      .i_rd_valid (nf_rd_valid),
      .i_rd_node  (nf_rd_node),
      .i_rd_tag   (nf_rd_tag),
      .o_rd_grant (nf_grant_all),
      .o_ret_valid(nf_ret_valid),
      .o_ret_tag  (nf_ret_tag),
      .o_ret_data (nf_ret_data),
      .o_ret_err  (nf_ret_err),
      .o_near_full(nf_near_full),
      .o_en       (o_nf_en),
      .o_we       (o_nf_we),
      .o_addr     (o_nf_addr),
      .o_wdata    (nf_wdata_bits),
      .i_rdata    (nf_rdata_bits),
      .i_uncorr   (i_nf_uncorr)
  );

  // Copies stop in each cycle a write queue is near full (both flags are registered);
  // stf_ing stops unicast upstream and still enqueues for 6 cycles after that one
  assign o_near_full = nx_near_full || nf_near_full;
  assign o_cpy_ready = {2{!o_near_full}};

  // ---------------------------------------------------------------------------
  // Head fetch channels, one per egress pipe. The successor of the head is kept
  // per queue, so a dequeue moves the head at once and reads INFO[new head] and,
  // when it has a successor, NEXT[new head]: both nodes are still queued, so their
  // words cannot be rewritten by a reuse of the node. A request waits in its
  // channel register until its bank is granted; a queue that finds the register
  // taken waits in *_PEND and is picked round-robin.
  // ---------------------------------------------------------------------------
  logic [NUM_PIPES-1:0][NUM_QUEUES-1:0] nx_pend;
  logic [NUM_PIPES-1:0][NUM_QUEUES-1:0] nf_pend;
  logic [NUM_PIPES-1:0][NUM_QUEUES-1:0] nx_pick_gnt;
  logic [NUM_PIPES-1:0][NUM_QUEUES-1:0] nf_pick_gnt;
  logic [NUM_PIPES-1:0][    QIDX_W-1:0] nx_pick_idx;
  logic [NUM_PIPES-1:0][    QIDX_W-1:0] nf_pick_idx;
  logic [NUM_PIPES-1:0]                 nx_pick_valid;
  logic [NUM_PIPES-1:0]                 nf_pick_valid;
  logic [NUM_PIPES-1:0]                 nx_free;
  logic [NUM_PIPES-1:0]                 nf_free;
  logic [NUM_PIPES-1:0]                 nx_load_pick;
  logic [NUM_PIPES-1:0]                 nx_load_deq;
  logic [NUM_PIPES-1:0]                 nf_load_pick;
  logic [NUM_PIPES-1:0]                 nf_load_deq;

  always_comb begin
    for (int h = 0; h < QS_BLOCKS; h++) begin
      for (int p = 0; p < NUM_PIPES; p++) begin
        nx_pend[p][h*QS_COUNT+:QS_COUNT] = qs_nx_pend[h][p];
        nf_pend[p][h*QS_COUNT+:QS_COUNT] = qs_nf_pend[h][p];
      end
    end
  end

  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_chan
    stf_rr_arb #(
        .N(NUM_QUEUES)
    ) u_nx_pick (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (nx_pend[p]),
        .i_advance  (nx_free[p]),
        .o_gnt      (nx_pick_gnt[p]),
        .o_gnt_idx  (nx_pick_idx[p]),
        .o_gnt_valid(nx_pick_valid[p])
    );

    stf_rr_arb #(
        .N(NUM_QUEUES)
    ) u_nf_pick (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (nf_pend[p]),
        .i_advance  (nf_free[p]),
        .o_gnt      (nf_pick_gnt[p]),
        .o_gnt_idx  (nf_pick_idx[p]),
        .o_gnt_valid(nf_pick_valid[p])
    );
  end

  always_comb begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      nx_free[p] = !nx_req_r[p].valid || nx_grant[p];
      nf_free[p] = !nf_req_r[p].valid || nf_grant[p];
      nx_load_pick[p] = nx_free[p] && nx_pick_valid[p];
      nx_load_deq[p] = nx_free[p] && !nx_pick_valid[p] && deq_next[p];
      nf_load_pick[p] = nf_free[p] && nf_pick_valid[p];
      nf_load_deq[p] = nf_free[p] && !nf_pick_valid[p] && deq_info[p];

      // A picked queue has its new head in its head node; a dequeue takes it from
      // the successor
      nx_req_nxt[p] = nx_req_r[p];
      if (nx_free[p]) nx_req_nxt[p].valid = 1'b0;
      if (nx_load_pick[p]) begin
        nx_req_nxt[p].valid = 1'b1;
        nx_req_nxt[p].queue = queue_t'(nx_pick_idx[p]);
        nx_req_nxt[p].node  = nx_pick_node[p];
      end else if (nx_load_deq[p]) begin
        nx_req_nxt[p].valid = 1'b1;
        nx_req_nxt[p].queue = i_deq_queue[p];
        nx_req_nxt[p].node  = deq_next_node[p];
      end

      nf_req_nxt[p] = nf_req_r[p];
      if (nf_free[p]) nf_req_nxt[p].valid = 1'b0;
      if (nf_load_pick[p]) begin
        nf_req_nxt[p].valid = 1'b1;
        nf_req_nxt[p].queue = queue_t'(nf_pick_idx[p]);
        nf_req_nxt[p].node  = nf_pick_node[p];
      end else if (nf_load_deq[p]) begin
        nf_req_nxt[p].valid = 1'b1;
        nf_req_nxt[p].queue = i_deq_queue[p];
        nf_req_nxt[p].node  = deq_next_node[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nx_req_r <= '0;
      nf_req_r <= '0;
    end else begin
      nx_req_r <= nx_req_nxt;
      nf_req_r <= nf_req_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Per-queue state blocks
  // ---------------------------------------------------------------------------
  info_t [NUM_PIPES-1:0] nf_ret_info;

  qm_info_t [NUM_PIPES-1:0] nf_ret_word;

  always_comb begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      nf_ret_word[p] = qm_info_t'(nf_ret_data[p]);
      nf_ret_info[p] = nf_ret_word[p].info;
    end
  end

  for (genvar h = 0; h < QS_BLOCKS; h++) begin : g_qstate
    logic [NUM_PIPES-1:0][QS_COUNT-1:0] nx_pick_gnt_blk;
    logic [NUM_PIPES-1:0][QS_COUNT-1:0] nf_pick_gnt_blk;

    always_comb begin
      for (int p = 0; p < NUM_PIPES; p++) begin
        nx_pick_gnt_blk[p] = nx_pick_gnt[p][h*QS_COUNT+:QS_COUNT];
        nf_pick_gnt_blk[p] = nf_pick_gnt[p][h*QS_COUNT+:QS_COUNT];
      end
    end

    stf_qm_qstate #(
        .FIRST(h * QS_COUNT),
        .COUNT(QS_COUNT)
    ) u_qstate (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_src_valid    (src_valid),
        .i_src          (src),
        .i_src_tag      (src_tag),
        .i_deq_valid    (i_deq_valid),
        .i_deq_queue    (i_deq_queue),
        .i_cut_now      (cut_now),
        .i_cut_queue    (cut_queue),
        .i_nx_load_pick (nx_load_pick),
        .i_nx_pick_gnt  (nx_pick_gnt_blk),
        .i_nx_load_deq  (nx_load_deq),
        .i_nf_load_pick (nf_load_pick),
        .i_nf_pick_gnt  (nf_pick_gnt_blk),
        .i_nf_load_deq  (nf_load_deq),
        .i_nx_ret_valid (nx_ret_valid),
        .i_nx_ret_tag   (nx_ret_tag),
        .i_nx_ret_data  (nx_ret_next),
        .i_nx_ret_err   (nx_ret_err),
        .i_nf_ret_valid (nf_ret_valid[NUM_PIPES-1:0]),
        .i_nf_ret_tag   (nf_ret_tag[NUM_PIPES-1:0]),
        .i_nf_ret_data  (nf_ret_info),
        .i_nf_ret_err   (nf_ret_err[NUM_PIPES-1:0]),
        .o_ready        (qs_ready[h]),
        .o_nonempty     (qs_nonempty[h]),
        .o_head         (qs_head[h]),
        .o_nx_pend      (qs_nx_pend[h]),
        .o_nf_pend      (qs_nf_pend[h]),
        .o_broken       (qs_broken[h]),
        .o_src_empty    (qs_src_empty[h]),
        .o_src_tail     (qs_src_tail[h]),
        .o_deq_one      (qs_deq_one[h]),
        .o_deq_two      (qs_deq_two[h]),
        .o_deq_head_node(qs_deq_head_node[h]),
        .o_deq_head_info(qs_deq_head_info[h]),
        .o_deq_next_node(qs_deq_next_node[h]),
        .o_nx_pick_node (qs_nx_pick_node[h]),
        .o_nf_pick_node (qs_nf_pick_node[h]),
        .o_cut_head_node(qs_cut_head_node[h]),
        .o_cut_head_tag (qs_cut_head_tag[h]),
        .o_cut_tail     (qs_cut_tail[h])
    );
  end

  assign o_q_ready = qs_ready;
  assign o_q_nonempty = qs_nonempty;
  assign o_q_head = qs_head;

  // ---------------------------------------------------------------------------
  // Jobs: the dequeued head, the cycle after the dequeue
  // ---------------------------------------------------------------------------
  logic    [NUM_PIPES-1:0] job_valid_r;
  qentry_t [NUM_PIPES-1:0] job_r;
  ccnt_t   [NUM_PIPES-1:0] job_cells;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_valid_r <= '0;
      job_r <= '0;
    end else begin
      job_valid_r <= i_deq_valid;
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (i_deq_valid[p]) begin
          job_r[p].queue <= i_deq_queue[p];
          job_r[p].node  <= deq_head_node[p];
          job_r[p].info  <= deq_head_info[p];
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      job_cells[p] = frame_cells(job_r[p].info.len);
    end
  end

  assign o_job_valid = job_valid_r;
  assign o_job = job_r;

  // ---------------------------------------------------------------------------
  // Queued-cell counts, one cycle behind the queue state
  // ---------------------------------------------------------------------------
  qm_cnt_ev_t [QM_ENQ_SRC-1:0] cnt_enq_r;
  qm_cnt_ev_t [ NUM_PIPES-1:0] cnt_job;
  cnt_t                        cut_lossy;
  cnt_t                        cut_min;
  cnt_t                        cut_cells;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_enq_r <= '0;
    end else begin
      for (int s = 0; s < QM_ENQ_SRC; s++) begin
        cnt_enq_r[s].valid <= src_valid[s];
        cnt_enq_r[s].queue <= src[s].queue;
        cnt_enq_r[s].cells <= src_cells[s];
        cnt_enq_r[s].cnt_a <= src[s].info.cnt_a;
        cnt_enq_r[s].lossless <= src[s].info.lossless;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      cnt_job[p].valid = job_valid_r[p];
      cnt_job[p].queue = job_r[p].queue;
      cnt_job[p].cells = job_cells[p];
      cnt_job[p].cnt_a = job_r[p].info.cnt_a;
      cnt_job[p].lossless = job_r[p].info.lossless;
    end
  end

  stf_qm_cnt u_cnt (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_enq      (cnt_enq_r),
      .i_job      (cnt_job),
      .i_cut_now  (cut_now),
      .i_cut_queue(cut_queue),
      .o_cut_lossy(cut_lossy),
      .o_cut_min  (cut_min),
      .o_cut_cells(cut_cells)
  );

  // ---------------------------------------------------------------------------
  // Queue cut: one broken queue at a time, walked back from its tail through the
  // INFO memory's low-priority reader
  // ---------------------------------------------------------------------------
  logic [NUM_QUEUES-1:0] broken;
  logic                  cut_leak_valid;
  cnt_t                  cut_leak_cells;

  assign broken = qs_broken;

  stf_qm_cut u_cut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_broken       (broken),
      .o_cut_now      (cut_now),
      .o_cut_queue    (cut_queue),
      .i_cut_lossy    (cut_lossy),
      .i_cut_min      (cut_min),
      .i_cut_cells    (cut_cells),
      .i_cut_head_node(cut_head_node),
      .i_cut_head_tag (cut_head_tag),
      .i_cut_tail     (cut_tail),
      .o_rd_valid     (walk_rd_valid),
      .o_rd_node      (walk_rd_node),
      .i_rd_grant     (nf_grant_all[RD_N-1]),
      .i_ret_valid    (nf_ret_valid[RD_N-1]),
      .i_ret_data     (qm_info_t'(nf_ret_data[RD_N-1])),
      .i_ret_err      (nf_ret_err[RD_N-1]),
      .o_cpl_valid    (o_cpl_valid),
      .o_cpl          (o_cpl),
      .o_cpl_queue    (o_cpl_queue),
      .i_cpl_ready    (i_cpl_ready),
      .o_leak_valid   (cut_leak_valid),
      .o_leak_cells   (cut_leak_cells),
      .o_q_cut        (o_q_cut),
      .o_rel_valid    (o_rel_valid),
      .o_rel          (o_rel)
  );

  logic unused_walk_tag;
  assign unused_walk_tag = ^nf_ret_tag[RD_N-1];

  // ---------------------------------------------------------------------------
  // Held cells: unicast frames in, jobs out, cut frames leaked
  // ---------------------------------------------------------------------------
  cnt_t              held_r;
  logic [HELD_W-1:0] held_sum;

  always_comb begin
    held_sum = HELD_W'(held_r);
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (i_enq_valid[p]) held_sum = held_sum + HELD_W'(src_cells[p]);
      if (job_valid_r[p] && (int'(job_r[p].queue) < NUM_UC_QUEUES)) begin
        held_sum = held_sum - HELD_W'(job_cells[p]);
      end
    end
    if (cut_leak_valid) held_sum = held_sum - HELD_W'(cut_leak_cells);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= cnt_t'(held_sum);
    end
  end

  assign o_held_cells = held_r;
  assign o_leak_valid = cut_leak_valid;
  assign o_leak_cells = cut_leak_cells;

`ifndef SYNTHESIS
  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_assert_pipe
    a_deq_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_deq_valid[p] |-> o_q_ready[i_deq_queue[p]])
    else $error("stf_qm: dequeue of a queue that is not ready");
    a_deq_pipe :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_deq_valid[p] |-> (port_pipe(
        queue_port(i_deq_queue[p])
    ) == PIPE_W'(p)));
    a_one_job :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) |-> o_job_valid[p] == $past(
        i_deq_valid[p]
    ));
    a_enq_unicast :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enq_valid[p] |-> (int'(i_enq[p].queue) < NUM_UC_QUEUES)
        && (int'(i_enq[p].node) < NUM_CELLS));
    a_nx_one_request :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(nx_load_pick[p] && nx_load_deq[p]) && !(nf_load_pick[p] && nf_load_deq[p]));
  end
  for (genvar c = 0; c < 2; c++) begin : g_assert_cpy
    a_cpy_multicast :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cpy_valid[c] && o_cpy_ready[c] |-> (int'(i_cpy[c].queue) >= NUM_UC_QUEUES)
        && (int'(i_cpy[c].node) >= NUM_CELLS) && (int'(i_cpy[c].node) < NUM_NODES));
  end
  a_two_pipes_deq_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    &i_deq_valid |-> (i_deq_queue[0] != i_deq_queue[1]));
  a_held_never_negative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !held_sum[HELD_W-1])
  else $error("stf_qm: held cells below zero");
  if (NUM_QUEUES % QS_BLOCKS != 0) begin : g_bad_split
    $error("stf_qm: %0d queues do not split into %0d blocks", NUM_QUEUES, QS_BLOCKS);
  end
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_assert_queue
    // The counts follow the queue state one cycle later
    if (q < NUM_UC_QUEUES) begin : g_uc
      a_empty_counts_zero :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !o_q_nonempty[q] |=> (u_cnt.lossy_uc_r[q] == '0) && (u_cnt.min_r[q] == '0)
          && (u_cnt.ll_r[q] == '0))
      else $error("stf_qm: empty queue %0d with nonzero count", q);
    end else begin : g_mc
      a_empty_counts_zero :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !o_q_nonempty[q] |=> (u_cnt.lossy_mc_r[q-NUM_UC_QUEUES] == '0))
      else $error("stf_qm: empty queue %0d with nonzero count", q);
    end
  end
`endif

endmodule
