// Unit test of stf_qm against per-queue SystemVerilog queues, with a behavioural model
// of the NEXT/INFO banks (single-port, data NODE_RD_LAT after the read, random contents).

module tb_stf_qm;
  import stf_pkg::*;

  localparam int CUT_WAIT = 400;  // cycles a nonempty queue may stay not ready
  localparam int NUM_PHASES = 6;

  // Phases, run in order
  typedef enum int {
    PH_DIRECTED = 0,
    PH_RANDOM   = 1,
    PH_HOT      = 2,  // few queues, both pipes and both copies on the same queue
    PH_BANK     = 3,  // every node in one bank
    PH_CUT      = 4,  // uncorrectable NEXT/INFO reads
    PH_DRAIN    = 5
  } phase_e;

  typedef struct {
    qentry_t entry;
    longint  stamp;  // cycle of the enqueue
  } model_entry_t;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = !clk;

  cfg_t                                      cfg;
  logic     [ NUM_PIPES-1:0]                 enq_valid;
  qentry_t  [ NUM_PIPES-1:0]                 enq;
  logic                                      near_full;
  logic     [           1:0]                 cpy_valid;
  qentry_t  [           1:0]                 cpy;
  logic     [           1:0]                 cpy_ready;
  logic     [ NUM_PIPES-1:0]                 deq_valid;
  queue_t   [ NUM_PIPES-1:0]                 deq_queue;
  logic     [ NUM_PIPES-1:0]                 job_valid;
  qentry_t  [ NUM_PIPES-1:0]                 job;
  logic     [NUM_QUEUES-1:0]                 q_ready;
  info_t    [NUM_QUEUES-1:0]                 q_head;
  logic     [NODE_BANKS-1:0]                 nx_en;
  logic     [NODE_BANKS-1:0]                 nx_we;
  logic     [NODE_BANKS-1:0][NODE_ROW_W-1:0] nx_addr;
  node_t    [NODE_BANKS-1:0]                 nx_wdata;
  node_t    [NODE_BANKS-1:0]                 nx_rdata;
  logic     [NODE_BANKS-1:0]                 nx_uncorr;
  logic     [NODE_BANKS-1:0]                 nf_en;
  logic     [NODE_BANKS-1:0]                 nf_we;
  logic     [NODE_BANKS-1:0][NODE_ROW_W-1:0] nf_addr;
  info_t    [NODE_BANKS-1:0]                 nf_wdata;
  info_t    [NODE_BANKS-1:0]                 nf_rdata;
  logic     [NODE_BANKS-1:0]                 nf_uncorr;
  logic                                      rel_valid;
  release_t                                  rel;
  cnt_t                                      held_cells;
  logic     [NUM_QUEUES-1:0]                 q_cut;

  stf_qm u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_cfg       (cfg),
      .i_enq_valid (enq_valid),
      .i_enq       (enq),
      .o_near_full (near_full),
      .i_cpy_valid (cpy_valid),
      .i_cpy       (cpy),
      .o_cpy_ready (cpy_ready),
      .i_deq_valid (deq_valid),
      .i_deq_queue (deq_queue),
      .o_job_valid (job_valid),
      .o_job       (job),
      .o_q_ready   (q_ready),
      .o_q_head    (q_head),
      .o_nx_en     (nx_en),
      .o_nx_we     (nx_we),
      .o_nx_addr   (nx_addr),
      .o_nx_wdata  (nx_wdata),
      .i_nx_rdata  (nx_rdata),
      .i_nx_uncorr (nx_uncorr),
      .o_nf_en     (nf_en),
      .o_nf_we     (nf_we),
      .o_nf_addr   (nf_addr),
      .o_nf_wdata  (nf_wdata),
      .i_nf_rdata  (nf_rdata),
      .i_nf_uncorr (nf_uncorr),
      .o_rel_valid (rel_valid),
      .o_rel       (rel),
      .o_held_cells(held_cells),
      .o_q_cut     (q_cut)
  );

  // ---------------------------------------------------------------------------
  // NEXT and INFO banks: single-port, corrected data NODE_RD_LAT cycles after the
  // read; in the cut phase some reads return garbage with the uncorrectable flag
  // ---------------------------------------------------------------------------
  node_t nx_mem[NODE_BANKS][NODE_ROWS];
  info_t nf_mem[NODE_BANKS][NODE_ROWS];
  node_t [NODE_RD_LAT-1:0][NODE_BANKS-1:0] nx_pipe;
  info_t [NODE_RD_LAT-1:0][NODE_BANKS-1:0] nf_pipe;
  logic [NODE_RD_LAT-1:0][NODE_BANKS-1:0] nx_err_pipe;
  logic [NODE_RD_LAT-1:0][NODE_BANKS-1:0] nf_err_pipe;
  int err_per_mille = 0;
  longint last_inject = -1000000;
  longint cycle = 0;
  bit debug;  // +debug: cut events; +dq=Q: queue trace; +dn=N: NEXT word trace
  int debug_queue = -1;
  int debug_node = -1;
  int debug_node2 = -1;

  localparam int INFO_WORDS = ($bits(info_t) + 31) / 32;

  function automatic info_t random_bits_info();
    logic [INFO_WORDS*32-1:0] v;
    for (int i = 0; i < INFO_WORDS; i++) v[i*32+:32] = $urandom();
    return v[$bits(info_t)-1:0];
  endfunction

  always @(posedge clk) begin
    for (int b = 0; b < NODE_BANKS; b++) begin
      logic err;
      if (rst_n && nx_en[b] && int'(nx_addr[b]) >= NODE_ROWS)
        $fatal(1, "NEXT address out of range");
      if (rst_n && nf_en[b] && int'(nf_addr[b]) >= NODE_ROWS)
        $fatal(1, "INFO address out of range");
      for (int s = NODE_RD_LAT - 1; s > 0; s--) begin
        nx_pipe[s][b] <= nx_pipe[s-1][b];
        nf_pipe[s][b] <= nf_pipe[s-1][b];
        nx_err_pipe[s][b] <= nx_err_pipe[s-1][b];
        nf_err_pipe[s][b] <= nf_err_pipe[s-1][b];
      end
      nx_err_pipe[0][b] <= 1'b0;
      nf_err_pipe[0][b] <= 1'b0;
      nx_pipe[0][b] <= node_t'($urandom());
      nf_pipe[0][b] <= random_bits_info();
      if (nx_en[b] && nx_we[b]) nx_mem[b][nx_addr[b]] <= nx_wdata[b];
      if (debug_node >= 0 && nx_en[b] && b == debug_node % NODE_BANKS
          && int'(nx_addr[b]) == debug_node / NODE_BANKS)
        $display(
            "cycle %0d: NEXT[%0d] %s %0d",
            cycle,
            debug_node,
            nx_we[b] ? "write" : "read",
            nx_we[b] ? nx_wdata[b] : nx_mem[b][nx_addr[b]]
        );
      if (nx_en[b] && !nx_we[b]) begin
        err = (int'($urandom_range(999)) < err_per_mille);
        if (err) last_inject <= cycle;
        nx_err_pipe[0][b] <= err;
        if (!err) nx_pipe[0][b] <= nx_mem[b][nx_addr[b]];
      end
      if (nf_en[b] && nf_we[b]) nf_mem[b][nf_addr[b]] <= nf_wdata[b];
      if (nf_en[b] && !nf_we[b]) begin
        err = (int'($urandom_range(999)) < err_per_mille);
        if (err) last_inject <= cycle;
        nf_err_pipe[0][b] <= err;
        if (!err) nf_pipe[0][b] <= nf_mem[b][nf_addr[b]];
      end
    end
  end

  assign nx_rdata  = nx_pipe[NODE_RD_LAT-1];
  assign nf_rdata  = nf_pipe[NODE_RD_LAT-1];
  assign nx_uncorr = nx_err_pipe[NODE_RD_LAT-1];
  assign nf_uncorr = nf_err_pipe[NODE_RD_LAT-1];

  // Coverage of the internal paths (reported, and required to be hit)
  int fwd_next = 0;
  int fwd_info = 0;
  int read_stall = 0;
  int pend_wait = 0;
  int near_full_cycles = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (u_dut.u_next.o_rd_grant[p] && u_dut.u_next.flight_in[p].fwd) fwd_next++;
        if (u_dut.u_info.o_rd_grant[p] && u_dut.u_info.flight_in[p].fwd) fwd_info++;
        if (u_dut.nx_req_r[p].valid && !u_dut.u_next.o_rd_grant[p]) read_stall++;
        if (u_dut.nx_pick_valid[p] || u_dut.nf_pick_valid[p]) pend_wait++;
      end
      if (near_full) near_full_cycles++;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model and free node pools
  // ---------------------------------------------------------------------------
  model_entry_t model[NUM_QUEUES][$];
  qentry_t exp_job[NUM_PIPES][$];
  node_t pool[NODE_BANKS][$];  // free unicast nodes by bank
  node_t cpool[NODE_BANKS][$];  // free copy nodes by bank
  int not_ready_for[NUM_QUEUES];
  longint held_exp = 0;
  longint mc_cells[NUM_QUEUES];  // cells queued per queue
  int jobs_seen = 0;
  int enq_count = 0;
  int cpy_count = 0;
  int cut_count = 0;
  int lossless_rels = 0;
  int same_queue_pairs = 0;
  int enq_deq_same = 0;
  phase_e phase;
  int hot[4];  // hot queues: two unicast, two multicast
  // Expected releases of the cut in progress
  longint rel_exp_lossy;
  longint rel_exp_min;
  longint rel_exp_port[NUM_PORTS];
  tc_t rel_exp_tc;
  queue_t rel_exp_queue;
  int nf_latency = 0;  // cycles unicast enqueues go on after o_near_full

  function automatic logic is_lossless_queue(int q);
    return (q < NUM_UC_QUEUES) && ((q % QUEUES_PER_PORT) == 1 || (q % QUEUES_PER_PORT) == 2);
  endfunction

  function automatic int pipe_of(int q);
    return int'(port_pipe(queue_port(queue_t'(q))));
  endfunction

  function automatic info_t make_info(int q, logic is_copy);
    info_t info;
    info = random_bits_info();
    case ($urandom_range(
        3
    ))
      0: info.len = len_t'($urandom_range(64, 128));
      1: info.len = len_t'($urandom_range(129, 1500));
      default: info.len = len_t'($urandom_range(1, MAX_FRAME_BYTES));
    endcase
    info.mc = is_copy;
    info.lossless = is_lossless_queue(q);
    if (info.lossless) info.tc = tc_t'(3 + (q % QUEUES_PER_PORT) - 1);
    info.cnt_a = ccnt_t'($urandom_range(int'(frame_cells(info.len))));
    return info;
  endfunction

  function automatic int pick_uc_queue();
    case (phase)
      PH_HOT, PH_DIRECTED: return hot[$urandom_range(1)];
      PH_BANK: return ($urandom_range(1) == 0) ? hot[0] : $urandom_range(NUM_UC_QUEUES - 1);
      PH_CUT: begin
        // Half the frames to lossless queues, so cuts release per ingress port
        int q;
        q = $urandom_range(NUM_UC_QUEUES - 1);
        if ($urandom_range(1) == 0) q = q - (q % QUEUES_PER_PORT) + 1 + $urandom_range(1);
        return q;
      end
      default: return $urandom_range(NUM_UC_QUEUES - 1);
    endcase
  endfunction

  function automatic int pick_mc_queue();
    if (phase == PH_HOT) return hot[2+$urandom_range(1)];
    return NUM_UC_QUEUES + $urandom_range(NUM_MC_QUEUES - 1);
  endfunction

  function automatic int pick_bank();
    if (phase == PH_BANK) return 0;
    return $urandom_range(NODE_BANKS - 1);
  endfunction

  function automatic logic take_node(input logic is_copy, output node_t node);
    int b;
    b = pick_bank();
    for (int k = 0; k < NODE_BANKS; k++) begin
      int bb;
      bb = (b + k) % NODE_BANKS;
      if (!is_copy && pool[bb].size() != 0) begin
        node = pool[bb].pop_front();
        return 1'b1;
      end
      if (is_copy && cpool[bb].size() != 0) begin
        node = cpool[bb].pop_front();
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void give_node(node_t node);
    if (int'(node) < NUM_CELLS) pool[int'(node)%NODE_BANKS].push_back(node);
    else cpool[int'(node)%NODE_BANKS].push_back(node);
  endfunction

  function automatic void check_rel_done();
    if (rel_exp_lossy != 0 || rel_exp_min != 0)
      $fatal(
          1,
          "cut of queue %0d: lossy release short by %0d cells, %0d min cells",
          rel_exp_queue,
          rel_exp_lossy,
          rel_exp_min
      );
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (rel_exp_port[i] != 0)
        $fatal(
            1,
            "cut of queue %0d: port %0d release short by %0d cells",
            rel_exp_queue,
            i,
            rel_exp_port[i]
        );
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Per-cycle checks on the registered outputs, then the next stimulus
  // ---------------------------------------------------------------------------
  function automatic qentry_t model_pop(int q);
    model_entry_t m;
    m = model[q].pop_front();
    mc_cells[q] -= longint'(frame_cells(m.entry.info.len));
    return m.entry;
  endfunction

  function automatic void model_push(int q, qentry_t e);
    model[q].push_back('{entry: e, stamp: cycle});
    mc_cells[q] += longint'(frame_cells(e.info.len));
  endfunction

  task automatic check_outputs();
    // Held cells count what was enqueued and not handed out by a job up to last cycle
    if (longint'(held_cells) != held_exp)
      $fatal(1, "held cells %0d, expected %0d", held_cells, held_exp);
    // Jobs: one per dequeue, in queue order, INFO intact
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (job_valid[p]) begin
        qentry_t e;
        if (exp_job[p].size() == 0) $fatal(1, "pipe %0d: job without a dequeue", p);
        e = exp_job[p].pop_front();
        if (job[p] !== e)
          $fatal(
              1,
              "pipe %0d: job queue %0d node %0d len %0d, expected queue %0d node %0d len %0d",
              p,
              job[p].queue,
              job[p].node,
              job[p].info.len,
              e.queue,
              e.node,
              e.info.len
          );
        if (int'(e.queue) < NUM_UC_QUEUES) held_exp -= longint'(frame_cells(e.info.len));
        give_node(e.node);
        jobs_seen++;
      end else if (exp_job[p].size() != 0) begin
        $fatal(1, "pipe %0d: dequeue without a job", p);
      end
    end
    // Releases of the cut in progress
    if (rel_valid) begin
      if (rel.kind != REL_CUT || rel.queue != rel_exp_queue)
        $fatal(
            1,
            "release kind %0d queue %0d, expected a cut of %0d",
            rel.kind,
            rel.queue,
            rel_exp_queue
        );
      if (rel.lossless) begin
        if (rel.tc != rel_exp_tc) $fatal(1, "cut release tc %0d, expected %0d", rel.tc, rel_exp_tc);
        rel_exp_port[rel.src] -= longint'(rel.ncells);
        lossless_rels++;
      end else begin
        rel_exp_lossy -= longint'(rel.ncells);
        rel_exp_min -= longint'(rel.cnt_a);
      end
    end
    // Cuts: the model drops what was queued before the cycle the cut took effect
    if (q_cut != '0) begin
      int q;
      if (!$onehot(q_cut)) $fatal(1, "two cuts in one cycle");
      if (cycle - last_inject > 200) $fatal(1, "cut without an uncorrectable read");
      check_rel_done();
      q = 0;
      for (int k = 0; k < NUM_QUEUES; k++) if (q_cut[k]) q = k;
      rel_exp_queue = queue_t'(q);
      rel_exp_lossy = 0;
      rel_exp_min = 0;
      rel_exp_tc = tc_t'(3 + (q % QUEUES_PER_PORT) - 1);
      for (int i = 0; i < NUM_PORTS; i++) rel_exp_port[i] = 0;
      while (model[q].size() != 0 && model[q][0].stamp < cycle - 1) begin
        qentry_t e;
        e = model_pop(q);
        if (e.info.lossless) begin
          rel_exp_port[e.info.src] += longint'(frame_cells(e.info.len));
        end else begin
          rel_exp_lossy += longint'(frame_cells(e.info.len));
          if (!e.info.mc) rel_exp_min += longint'(e.info.cnt_a);
        end
        if (q < NUM_UC_QUEUES) held_exp -= longint'(frame_cells(e.info.len));
        give_node(e.node);
      end
      not_ready_for[q] = 0;
      cut_count++;
      if (debug_node >= 0) $display("cycle %0d: cut of q%0d", cycle, q);
      if (debug)
        $display("cycle %0d: cut of queue %0d, %0d frames left", cycle, q, model[q].size());
    end
    // Cached heads against the model; a nonempty queue must become ready
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (q_ready[q]) begin
        if (model[q].size() == 0) $fatal(1, "queue %0d ready but empty", q);
        if (q_head[q] !== model[q][0].entry.info)
          $fatal(
              1,
              "queue %0d head INFO len %0d, expected len %0d (node %0d)",
              q,
              q_head[q].len,
              model[q][0].entry.info.len,
              model[q][0].entry.node
          );
        not_ready_for[q] = 0;
      end else if (model[q].size() != 0) begin
        not_ready_for[q]++;
        if (not_ready_for[q] > CUT_WAIT)
          $fatal(1, "queue %0d not ready for %0d cycles", q, not_ready_for[q]);
      end else begin
        not_ready_for[q] = 0;
      end
    end
  endtask

  task automatic drive(int enq_pct, int deq_pct);
    logic [NUM_QUEUES-1:0] taken;
    enq_valid = '0;
    cpy_valid = '0;
    deq_valid = '0;
    // Dequeues: a ready queue of the pipe's ports
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (int'($urandom_range(99)) < deq_pct) begin
        int cand[$];
        for (int q = 0; q < NUM_QUEUES; q++) begin
          if (q_ready[q] && pipe_of(q) == p) cand.push_back(q);
        end
        if (cand.size() != 0) begin
          int q;
          q = cand[$urandom_range(cand.size()-1)];
          deq_valid[p] = 1'b1;
          deq_queue[p] = queue_t'(q);
          exp_job[p].push_back(model_pop(q));
        end
      end
    end
    // Unicast enqueues, pipe 0 first; they stop a few cycles after o_near_full
    if (near_full) nf_latency++;
    else nf_latency = 0;
    taken = '0;
    for (int p = 0; p < NUM_PIPES; p++) begin
      node_t node;
      // The buffer holds the frames' cells: never more than NUM_CELLS
      logic  room;
      room = (nf_latency <= 1) && (held_exp + longint'(MAX_FRAME_CELLS) <= longint'(NUM_CELLS));
      if (room && (int'($urandom_range(99)) < enq_pct) && take_node(1'b0, node)) begin
        int q;
        q = pick_uc_queue();
        enq_valid[p] = 1'b1;
        enq[p].queue = queue_t'(q);
        enq[p].node = node;
        enq[p].info = make_info(q, 1'b0);
        model_push(q, enq[p]);
        held_exp += longint'(frame_cells(enq[p].info.len));
        if (taken[q]) same_queue_pairs++;
        if (deq_valid[pipe_of(q)] && deq_queue[pipe_of(q)] == queue_t'(q)) enq_deq_same++;
        taken[q] = 1'b1;
        enq_count++;
      end
    end
    // Copies, taken only with o_cpy_ready
    for (int c = 0; c < 2; c++) begin
      node_t node;
      int q;
      logic room;
      q = pick_mc_queue();
      room = mc_cells[q] + longint'(MAX_FRAME_CELLS) <= longint'(NUM_CELLS);
      if (room && (int'($urandom_range(99)) < enq_pct) && take_node(1'b1, node)) begin
        cpy_valid[c] = 1'b1;
        cpy[c].queue = queue_t'(q);
        cpy[c].node  = node;
        cpy[c].info  = make_info(q, 1'b1);
        if (cpy_ready[c]) begin
          model_push(q, cpy[c]);
          if (debug_queue == q || debug_node == int'(node) || debug_node2 == int'(node))
            $display("cycle %0d: copy %0d node %0d into q%0d", cycle, c, node, q);
          if (taken[q]) same_queue_pairs++;
          taken[q] = 1'b1;
          cpy_count++;
        end else begin
          give_node(node);
        end
      end
    end
  endtask

  task automatic step(int enq_pct, int deq_pct);
    @(negedge clk);
    cycle++;
    if (debug_queue >= 0) begin
      $display("cycle %0d q%0d: ready %0d state %0d head node %0d len %0d, model %0d frames",
               cycle, debug_queue, q_ready[debug_queue], u_dut.hstate_r[debug_queue],
               u_dut.head_node_r[debug_queue], q_head[debug_queue].len, model[debug_queue].size());
      for (int i = 0; i < model[debug_queue].size() && i < 3; i++)
      $display(
          "   model %0d: node %0d len %0d",
          i,
          model[debug_queue][i].entry.node,
          model[debug_queue][i].entry.info.len
      );
    end
    check_outputs();
    drive(enq_pct, deq_pct);
  endtask

  // Directed: empty -> one -> empty in one cycle, 1 -> 2 -> 1, ready within 2 cycles
  task automatic directed();
    int q;
    q = hot[0];
    // Enqueue A into the empty queue: ready within 2 cycles
    step(0, 0);
    enq_valid = '0;
    enq_valid[0] = 1'b1;
    enq[0].queue = queue_t'(q);
    void'(take_node(1'b0, enq[0].node));
    enq[0].info = make_info(q, 1'b0);
    model_push(q, enq[0]);
    held_exp += longint'(frame_cells(enq[0].info.len));
    step(0, 0);
    if (!q_ready[q]) step(0, 0);
    if (!q_ready[q]) $fatal(1, "enqueue to an empty queue not ready within 2 cycles");
    // Same cycle: dequeue A, enqueue B; B is the head the next cycle
    @(negedge clk);
    cycle++;
    check_outputs();
    drive(0, 0);
    deq_valid[pipe_of(q)] = 1'b1;
    deq_queue[pipe_of(q)] = queue_t'(q);
    exp_job[pipe_of(q)].push_back(model_pop(q));
    enq_valid[0] = 1'b1;
    enq[0].queue = queue_t'(q);
    void'(take_node(1'b0, enq[0].node));
    enq[0].info = make_info(q, 1'b0);
    model_push(q, enq[0]);
    held_exp += longint'(frame_cells(enq[0].info.len));
    step(0, 0);
    if (!q_ready[q]) $fatal(1, "same-cycle dequeue and enqueue: new head not ready at once");
    // 1 -> 2 -> 1: enqueue C, dequeue B the next cycle; C's INFO comes from the posted write
    enq_valid[1] = 1'b1;
    enq[1].queue = queue_t'(q);
    void'(take_node(1'b0, enq[1].node));
    enq[1].info = make_info(q, 1'b0);
    model_push(q, enq[1]);
    held_exp += longint'(frame_cells(enq[1].info.len));
    @(negedge clk);
    cycle++;
    check_outputs();
    drive(0, 0);
    deq_valid[pipe_of(q)] = 1'b1;
    deq_queue[pipe_of(q)] = queue_t'(q);
    exp_job[pipe_of(q)].push_back(model_pop(q));
    for (int i = 0; i < 12; i++) step(0, 0);
    if (!q_ready[q]) $fatal(1, "1->2->1: new head not ready after 12 cycles");
    // Two enqueues to one queue in one cycle, dequeued back to back
    for (int i = 0; i < 200; i++) step(60, 60);
  endtask

  int seed;
  int phase_cycles[NUM_PHASES] = '{0, 3000, 3000, 2000, 3000, 0};

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    debug = $test$plusargs("debug");
    void'($value$plusargs("dq=%d", debug_queue));
    void'($value$plusargs("dn=%d", debug_node));
    void'($value$plusargs("dm=%d", debug_node2));
    void'($urandom(seed));
    $display("tb_stf_qm: seed %0d, %0d queues, %0d node banks", seed, NUM_QUEUES, NODE_BANKS);
    cfg = cfg_t'(0);  // stf_qm uses no configuration
    enq_valid = '0;
    enq = '0;
    cpy_valid = '0;
    cpy = '0;
    deq_valid = '0;
    deq_queue = '0;
    for (int b = 0; b < NODE_BANKS; b++) begin
      for (int r = 0; r < NODE_ROWS; r++) begin
        nx_mem[b][r] = node_t'($urandom());
        nf_mem[b][r] = random_bits_info();
      end
    end
    for (int n = 0; n < NUM_NODES; n++) give_node(node_t'(n));
    for (int b = 0; b < NODE_BANKS; b++) begin
      for (int i = pool[b].size() - 1; i > 0; i--) begin
        int j;
        node_t t;
        j = $urandom_range(i);
        t = pool[b][i];
        pool[b][i] = pool[b][j];
        pool[b][j] = t;
      end
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      not_ready_for[q] = 0;
      mc_cells[q] = 0;
    end
    hot[0] = $urandom_range(NUM_UC_QUEUES - 1);
    hot[1] = ($urandom_range(1) == 0) ? hot[0] : $urandom_range(NUM_UC_QUEUES - 1);
    hot[2] = NUM_UC_QUEUES + $urandom_range(NUM_MC_QUEUES - 1);
    hot[3] = NUM_UC_QUEUES + $urandom_range(NUM_MC_QUEUES - 1);
    rel_exp_queue = '0;
    rel_exp_lossy = 0;
    rel_exp_min = 0;
    rel_exp_tc = '0;
    for (int i = 0; i < NUM_PORTS; i++) rel_exp_port[i] = 0;

    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    phase = PH_DIRECTED;
    directed();
    for (int ph = PH_RANDOM; ph <= PH_CUT; ph++) begin
      phase = phase_e'(ph);
      err_per_mille = (phase == PH_CUT) ? 4 : 0;
      // Hot phase: new hot queues, sometimes both pipes on one
      hot[0] = $urandom_range(NUM_UC_QUEUES - 1);
      hot[1] = ($urandom_range(1) == 0) ? hot[0] : $urandom_range(NUM_UC_QUEUES - 1);
      for (int i = 0; i < phase_cycles[ph]; i++) begin
        int rate;
        if (phase == PH_HOT) rate = (i % 300 < 20) ? 90 : 8;  // short queues, some bursts
        else rate = (i % 500 < 250) ? 90 : 50;  // overload, then below the dequeue rate
        step(rate, (phase == PH_HOT) ? 70 : 95);
      end
    end
    phase = PH_DRAIN;
    err_per_mille = 0;
    begin
      int left;
      left = 1;
      for (int i = 0; i < 20000 && left != 0; i++) begin
        step(0, 100);
        left = 0;
        for (int q = 0; q < NUM_QUEUES; q++) left += model[q].size();
      end
      for (int i = 0; i < 30; i++) step(0, 100);
      if (left != 0) $fatal(1, "drain: %0d frames left in the model", left);
    end
    check_rel_done();
    if (held_cells != '0) $fatal(1, "held cells %0d after the drain", held_cells);
    if (q_ready != '0) $fatal(1, "a queue is ready after the drain");
    if (cut_count == 0 || lossless_rels == 0) $fatal(1, "no queue cut of a lossless queue");
    if (same_queue_pairs == 0 || enq_deq_same == 0)
      $fatal(
          1,
          "same-queue cases not exercised (%0d pairs, %0d enqueue+dequeue)",
          same_queue_pairs,
          enq_deq_same
      );
    $display(
        "tb_stf_qm: %0d cycles, %0d enqueues, %0d copies, %0d jobs, %0d cuts (%0d lossless releases), %0d same-queue pairs, %0d enqueue+dequeue",
        cycle, enq_count, cpy_count, jobs_seen, cut_count, lossless_rels, same_queue_pairs,
        enq_deq_same);
    $display(
        "tb_stf_qm: forwarded NEXT %0d INFO %0d, read stalls %0d, pending picks %0d, near full %0d cycles",
        fwd_next, fwd_info, read_stall, pend_wait, near_full_cycles);
    if (fwd_next == 0 || fwd_info == 0 || read_stall == 0 || near_full_cycles == 0)
      $fatal(1, "forwarding, bank conflicts or near full not exercised");
    $display("TEST PASS tb_stf_qm");
    $finish;
  end

endmodule
