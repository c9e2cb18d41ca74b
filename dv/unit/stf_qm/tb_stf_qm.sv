// Unit test of stf_qm against per-queue SystemVerilog queues, with a behavioural model
// of the NEXT/INFO banks (single-port, data NODE_RD_LAT after the read, random contents).
// +TEST=qm_one_bank: every node in one bank at the contract's enqueue rate.
// +TEST=qm_rate: copies at two a cycle with unicast, random banks: the write rings keep up.
// +TEST=qm_cut_pair: cut phase mostly on the two lossless queues of one egress port.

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
  qm_next_t [NODE_BANKS-1:0]                 nx_wdata;
  qm_next_t [NODE_BANKS-1:0]                 nx_rdata;
  logic     [NODE_BANKS-1:0]                 nx_uncorr;
  logic     [NODE_BANKS-1:0]                 nf_en;
  logic     [NODE_BANKS-1:0]                 nf_we;
  logic     [NODE_BANKS-1:0][NODE_ROW_W-1:0] nf_addr;
  qm_info_t [NODE_BANKS-1:0]                 nf_wdata;
  qm_info_t [NODE_BANKS-1:0]                 nf_rdata;
  logic     [NODE_BANKS-1:0]                 nf_uncorr;
  logic                                      rel_valid;
  release_t                                  rel;
  cnt_t                                      held_cells;
  logic     [NUM_QUEUES-1:0]                 q_cut;
  logic                                      cpl_valid;
  cpy_done_t                                 cpl;
  queue_t                                    cpl_queue;
  logic                                      cpl_ready;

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
      .o_q_cut     (q_cut),
      .o_cpl_valid (cpl_valid),
      .o_cpl       (cpl),
      .o_cpl_queue (cpl_queue),
      .i_cpl_ready (cpl_ready)
  );

  // ---------------------------------------------------------------------------
  // NEXT and INFO banks: single-port, corrected data NODE_RD_LAT cycles after the
  // read; in the cut phase some reads return garbage with the uncorrectable flag
  // ---------------------------------------------------------------------------
  qm_next_t nx_mem[NODE_BANKS][NODE_ROWS];
  qm_info_t nf_mem[NODE_BANKS][NODE_ROWS];
  qm_next_t [NODE_RD_LAT-1:0][NODE_BANKS-1:0] nx_pipe;
  qm_info_t [NODE_RD_LAT-1:0][NODE_BANKS-1:0] nf_pipe;
  logic [NODE_RD_LAT-1:0][NODE_BANKS-1:0] nx_err_pipe;
  logic [NODE_RD_LAT-1:0][NODE_BANKS-1:0] nf_err_pipe;
  int err_per_mille = 0;
  longint err_burst_until = 0;  // qm_cut_pair: a burst of errors after a pair cut
  longint last_inject = -1000000;
  longint cycle = 0;
  bit debug;  // +debug: cut events, qm_one_bank levels; +dq=Q: queue trace; +dn=N: NEXT words
  int debug_queue = -1;
  int debug_node = -1;
  int debug_node2 = -1;

  localparam int INFO_WORDS = ($bits(qm_info_t) + 31) / 32;

  function automatic qm_info_t random_bits_word();
    logic [INFO_WORDS*32-1:0] v;
    for (int i = 0; i < INFO_WORDS; i++) v[i*32+:32] = $urandom();
    return v[$bits(qm_info_t)-1:0];
  endfunction

  function automatic info_t random_bits_info();
    qm_info_t w;
    w = random_bits_word();
    return w.info;
  endfunction

  // The cut walk's INFO reads take no injected error: its releases are checked exactly
  function automatic logic walk_reads_bank(int b);
    return u_dut.u_info.rd_uses_bank[NUM_PIPES] && (int'(u_dut.u_info.rd_bank[NUM_PIPES]) == b);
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
      nx_pipe[0][b] <= qm_next_t'({$urandom(), $urandom()});
      nf_pipe[0][b] <= random_bits_word();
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
        err = (int'($urandom_range(999)) < ((cycle < err_burst_until) ? 300 : err_per_mille));
        if (err) last_inject <= cycle;
        nx_err_pipe[0][b] <= err;
        if (!err) nx_pipe[0][b] <= nx_mem[b][nx_addr[b]];
      end
      if (nf_en[b] && nf_we[b]) nf_mem[b][nf_addr[b]] <= nf_wdata[b];
      if (nf_en[b] && !nf_we[b]) begin
        err = (int'($urandom_range(999)) < ((cycle < err_burst_until) ? 300 : err_per_mille))
            && !walk_reads_bank(b);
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

  // ---------------------------------------------------------------------------
  // qm_one_bank: posted writes expected from the enqueues, one queue per write ring
  // (enqueue source), checked against the RAM write ports; a write superseded by a later
  // one of the same node leaves its ring without a RAM write. The ring's entries are the
  // level that o_near_full follows (unit contracts, "Node memories")
  // ---------------------------------------------------------------------------
  localparam int WQ_NEAR_LEVEL = QM_WQ_DEPTH - QM_WQ_NEAR_FREE;  // near full above this
  localparam int WORD_W = $bits(qm_info_t);
  localparam int MEM_NEXT = 0;
  localparam int MEM_INFO = 1;
  localparam int ONE_BANK = 0;  // the bank of every node in qm_one_bank

  typedef struct {
    longint stamp;  // cycle of the enqueue
    longint dead_from;  // first cycle the entry is superseded (0: live)
    longint written;  // cycle of its RAM write (0: none)
    node_t node;
    logic [WORD_W-1:0] data;
  } exp_write_t;

  exp_write_t exp_wr[2][QM_ENQ_SRC][$];
  bit check_wq = 1'b0;
  int wq_peak[2] = '{0, 0};
  int wq_near_rises = 0;
  int wq_near_cycles = 0;
  int ram_writes = 0;
  int superseded = 0;
  logic near_full_last = 1'b0;

  function automatic string mem_name(int mem);
    return (mem == MEM_NEXT) ? "NEXT" : "INFO";
  endfunction

  // Entries of enqueues up to cycle `upto` still in the ring
  function automatic int wq_level(int mem, int ring, longint upto);
    int n;
    n = 0;
    foreach (exp_wr[mem][ring][i]) if (exp_wr[mem][ring][i].stamp <= upto) n++;
    return n;
  endfunction

  // The write is pushed the cycle after the enqueue and supersedes the ring entries of
  // its node from the cycle after that
  function automatic void expect_write(int mem, int ring, node_t node, logic [WORD_W-1:0] data);
    for (int r = 0; r < QM_ENQ_SRC; r++) begin
      foreach (exp_wr[mem][r][i]) begin
        if (exp_wr[mem][r][i].node == node && exp_wr[mem][r][i].dead_from == 0
            && exp_wr[mem][r][i].written == 0) begin
          exp_wr[mem][r][i].dead_from = cycle + 2;
          superseded++;
        end
      end
    end
    exp_wr[mem][ring].push_back('{stamp: cycle, dead_from: 0, written: 0, node: node, data: data});
  endfunction

  // A RAM write is the head of one ring: pushed, and not superseded before this cycle
  // Gone from the ring's front in this cycle: superseded before it, or written in it
  function automatic bit wq_gone(int mem, int r, int i);
    exp_write_t e;
    e = exp_wr[mem][r][i];
    return e.stamp <= cycle - 2 && ((e.dead_from != 0 && e.dead_from <= cycle) || e.written == cycle);
  endfunction

  // A RAM write is one of the two oldest entries of one ring: pushed, not superseded
  // before this cycle and not yet written
  function automatic void check_ram_write(int mem, int b, int row, logic [WORD_W-1:0] data);
    for (int r = 0; r < QM_ENQ_SRC; r++) begin
      for (int i = 0; i < 2 && i < exp_wr[mem][r].size(); i++) begin
        exp_write_t e;
        e = exp_wr[mem][r][i];
        if (e.stamp > cycle - 2 || (e.dead_from != 0 && e.dead_from <= cycle) || e.written != 0)
          continue;
        if (int'(e.node) % NODE_BANKS != b || int'(e.node) / NODE_BANKS != row) continue;
        if (e.data !== data)
          $fatal(
              1,
              "cycle %0d: %s bank %0d write row %0d data %0h, expected %0h (ring %0d, enqueue of cycle %0d)",
              cycle,
              mem_name(
                  mem
              ),
              b,
              row,
              data,
              e.data,
              r,
              e.stamp
          );
        exp_wr[mem][r][i].written = cycle;
        ram_writes++;
        return;
      end
    end
    $fatal(1, "cycle %0d: %s bank %0d write of row %0d data %0h is no ring's front entry", cycle,
           mem_name(mem), b, row, data);
  endfunction

  // Sampled at the end of each cycle: `cycle` is the cycle that ends
  always @(posedge clk) begin
    if (rst_n && check_wq) begin
      logic near;
      near = 1'b0;
      // o_near_full of a cycle: the writes of enqueues two or more cycles back, less the
      // RAM writes before this cycle, leave fewer than QM_WQ_NEAR_FREE free in a queue
      for (int mem = 0; mem < 2; mem++) begin
        for (int r = 0; r < QM_ENQ_SRC; r++) begin
          if (wq_level(mem, r, cycle - 2) > WQ_NEAR_LEVEL) near = 1'b1;
        end
      end
      if (near_full !== near)
        $fatal(
            1, "cycle %0d: o_near_full %0b, the write-queue levels give %0b", cycle, near_full, near
        );
      // Copies are refused in exactly the cycles o_near_full is high
      if (cpy_ready !== {2{!near_full}})
        $fatal(1, "cycle %0d: o_cpy_ready %b with o_near_full %0b", cycle, cpy_ready, near_full);
      if (debug)
        $display(
            "cycle %0d: o_near_full %0b, ring 0 level NEXT %0d INFO %0d, enqueues %0d copies %0d",
            cycle,
            near_full,
            wq_level(
                MEM_NEXT, 0, cycle - 2
            ),
            wq_level(
                MEM_INFO, 0, cycle - 2
            ),
            $countones(
                enq_valid
            ),
            $countones(
                cpy_valid & cpy_ready
            )
        );

      if (near_full && !near_full_last) wq_near_rises++;
      if (near_full) wq_near_cycles++;
      near_full_last = near_full;
      for (int b = 0; b < NODE_BANKS; b++) begin
        if (nx_en[b] && nx_we[b])
          check_ram_write(MEM_NEXT, b, int'(nx_addr[b]), WORD_W'(nx_wdata[b]));
        if (nf_en[b] && nf_we[b])
          check_ram_write(MEM_INFO, b, int'(nf_addr[b]), WORD_W'(nf_wdata[b]));
      end
      // Up to two entries gone from a ring's front leave in this cycle
      for (int mem = 0; mem < 2; mem++) begin
        for (int r = 0; r < QM_ENQ_SRC; r++) begin
          if (exp_wr[mem][r].size() != 0 && wq_gone(mem, r, 0)) begin
            if (exp_wr[mem][r].size() > 1 && wq_gone(mem, r, 1)) void'(exp_wr[mem][r].pop_front());
            void'(exp_wr[mem][r].pop_front());
          end
        end
      end
      // With the writes of last cycle's enqueues queued, no queue is past its depth
      for (int mem = 0; mem < 2; mem++) begin
        for (int b = 0; b < QM_ENQ_SRC; b++) begin
          int level;
          level = wq_level(mem, b, cycle - 1);
          if (level > wq_peak[mem]) wq_peak[mem] = level;
          if (level > QM_WQ_DEPTH)
            $fatal(
                1,
                "cycle %0d: %s ring %0d at %0d entries, depth %0d",
                cycle,
                mem_name(
                    mem
                ),
                b,
                level,
                QM_WQ_DEPTH
            );
        end
      end
    end
  end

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
  bit cut_pair = 1'b0;  // qm_cut_pair: most cut-phase frames to pair_port's lossless queues
  int pair_port = 0;
  int pair_cuts = 0;  // cuts of one pair queue while the other holds frames
  int lossless_rels = 0;
  int same_queue_pairs = 0;
  int enq_deq_same = 0;
  phase_e phase;
  int hot[4];  // hot queues: two unicast, two multicast
  // Expected releases of the cut in progress: the lossy sums, then the frames or copies
  // from the tail back to the head
  longint rel_exp_lossy;
  longint rel_exp_min;
  qentry_t walk_exp[$];
  queue_t rel_exp_queue;
  int walk_rels = 0;
  int walk_cpls = 0;
  int cpl_stalls = 0;
  longint last_walk = -1000000;  // last cycle a cut walk was in progress
  int nf_latency = 0;  // cycles unicast enqueues go on after o_near_full

  function automatic logic is_lossless_queue(int q);
    return (q < NUM_UC_QUEUES) && ((q % QUEUES_PER_PORT) == 1 || (q % QUEUES_PER_PORT) == 2);
  endfunction

  function automatic int pipe_of(int q);
    return int'(port_pipe(queue_port(queue_t'(q))));
  endfunction

  bit short_frames = 1'b0;  // qm_rate: one-cell frames, so the buffer never fills
  int cpy_pct = -1;  // qm_rate: copy rate apart from the unicast rate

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
    if (short_frames) info.len = len_t'($urandom_range(64, 128));
    info.mc = is_copy;
    info.lossless = is_lossless_queue(q);
    if (info.lossless) info.tc = tc_t'(3 + (q % QUEUES_PER_PORT) - 1);
    info.cnt_a = ccnt_t'($urandom_range(int'(frame_cells(info.len))));
    // A lossless frame's bucket is fixed at SOP: all its cells in HEADROOM or none
    if (info.lossless) info.cnt_a = $urandom_range(1) ? ccnt_t'(frame_cells(info.len)) : '0;
    if (is_copy) info.cnt_a = '0;
    return info;
  endfunction

  // The successor's tag kept in NEXT (interface of stf_qm: a copy's packet; a unicast
  // frame's src, tc, lossless and headroom)
  function automatic qm_tag_t exp_tag(info_t info);
    qm_uc_tag_t uc;
    if (info.mc) return qm_tag_t'(info.pkt);
    uc.src = info.src;
    uc.tc = info.tc;
    uc.lossless = info.lossless;
    uc.headroom = info.lossless && (info.cnt_a != '0);
    return qm_tag_t'(uc);
  endfunction

  // stf_ing enqueues only frames of its own pipe's ingress ports
  function automatic port_t lane_src(int pipe, port_t src);
    // qm_cut_pair: one ingress port a pipe, so the pair's per-port counts are nonzero
    if (cut_pair && (phase == PH_CUT)) return port_t'({PIPE_W'(pipe), PPORT_W'(0)});
    return port_t'({PIPE_W'(pipe), src[PPORT_W-1:0]});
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
        // qm_cut_pair: most frames to the two lossless queues of pair_port
        if (cut_pair && ($urandom_range(7) != 0)) q = pair_port * QUEUES_PER_PORT + 1 + $urandom_range(1);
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
    if (walk_exp.size() != 0)
      $fatal(1, "cut of queue %0d: %0d frames or copies not released (next node %0d)",
             rel_exp_queue, walk_exp.size(), walk_exp[0].node);
  endfunction

  // One frame or copy of the walk: the next expected, from the tail back
  function automatic qentry_t walk_next(string what);
    if (walk_exp.size() == 0) $fatal(1, "cycle %0d: %s with no cut frame left", cycle, what);
    return walk_exp.pop_front();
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
      if (rel.lossless || rel.p_only) begin
        qentry_t e;
        e = walk_next("frame release");
        if (int'(e.queue) >= NUM_UC_QUEUES || rel.src != e.info.src || rel.tc != e.info.tc
            || rel.lossless != e.info.lossless || rel.p_only != !e.info.lossless
            || rel.ncells != cnt_t'(frame_cells(e.info.len))
            || rel.cnt_a != (e.info.lossless ? cnt_t'(e.info.cnt_a) : '0))
          $fatal(
              1,
              "cycle %0d: cut release src %0d tc %0d lossless %0d p_only %0d ncells %0d cnt_a %0d, expected node %0d: src %0d tc %0d lossless %0d ncells %0d cnt_a %0d",
              cycle, rel.src, rel.tc, rel.lossless, rel.p_only, rel.ncells, rel.cnt_a, e.node,
              e.info.src, e.info.tc, e.info.lossless, frame_cells(e.info.len), e.info.cnt_a);
        if (rel.lossless) lossless_rels++;
        walk_rels++;
        give_node(e.node);
      end else begin
        rel_exp_lossy -= longint'(rel.ncells);
        rel_exp_min -= longint'(rel.cnt_a);
      end
    end
    // +debug: the cut walk, node by node
    if (debug && u_dut.u_cut.cut_state_r == CUT_WAIT && u_dut.u_cut.i_ret_valid)
      $display("cycle %0d: walk INFO[%0d] prev %0d pkt %0d len %0d err %0d", cycle,
               u_dut.u_cut.walk_node_r, u_dut.u_cut.i_ret_data.prev,
               u_dut.u_cut.i_ret_data.info.pkt, u_dut.u_cut.i_ret_data.info.len,
               u_dut.u_cut.i_ret_err);
    if (debug && u_dut.u_cut.cut_state_r != CUT_IDLE)
      $display("cycle %0d: walk state %0d node %0d rd %0d grant %0d ret %0d cpl %0d/%0d node %0d",
               cycle, u_dut.u_cut.cut_state_r, u_dut.u_cut.walk_node_r, u_dut.u_cut.o_rd_valid,
               u_dut.u_cut.i_rd_grant, u_dut.u_cut.i_ret_valid, cpl_valid, cpl_ready, cpl.node);
    if (debug && q_cut != '0)
      $display("cycle %0d: cut head %0d tail %0d cells %0d", cycle, u_dut.u_cut.cap_head_r,
               u_dut.u_cut.cap_tail_r, u_dut.u_cut.cap_cells_r);
    if (u_dut.u_cut.cut_state_r != CUT_IDLE) last_walk = cycle;
    // Copies of a cut queue end one at a time: o_cpl is taken at the next edge with this
    // cycle's i_cpl_ready
    cpl_ready = ($urandom_range(3) != 0);
    if (cpl_valid && !cpl_ready) cpl_stalls++;
    if (cpl_valid && cpl_ready) begin
      qentry_t e;
      e = walk_next("copy completion");
      if (cpl_queue != e.queue || cpl.node != e.node || cpl.pkt != e.info.pkt)
        $fatal(1, "cycle %0d: cut completion queue %0d node %0d pkt %0d, expected %0d %0d %0d",
               cycle, cpl_queue, cpl.node, cpl.pkt, e.queue, e.node, e.info.pkt);
      walk_cpls++;
      give_node(e.node);
    end
    // Cuts: the model drops what was queued before the cycle the cut took effect
    if (q_cut != '0) begin
      int q;
      if (!$onehot(q_cut)) $fatal(1, "two cuts in one cycle");
      if (cycle - last_inject > 200 && cycle - last_walk > 200)
        $fatal(1, "cut without an uncorrectable read");
      check_rel_done();
      q = 0;
      for (int k = 0; k < NUM_QUEUES; k++) if (q_cut[k]) q = k;
      rel_exp_queue = queue_t'(q);
      rel_exp_lossy = 0;
      rel_exp_min = 0;
      while (model[q].size() != 0 && model[q][0].stamp < cycle - 1) begin
        qentry_t e;
        e = model_pop(q);
        // The walk goes from the tail back; a node comes back with its release
        walk_exp.push_front(e);
        if (debug)
          $display("cycle %0d: cut q%0d node %0d pkt %0d len %0d", cycle, q, e.node, e.info.pkt,
                   e.info.len);
        if (!e.info.lossless) begin
          rel_exp_lossy += longint'(frame_cells(e.info.len));
          if (!e.info.mc) rel_exp_min += longint'(e.info.cnt_a);
        end
        if (q < NUM_UC_QUEUES) held_exp -= longint'(frame_cells(e.info.len));
      end
      not_ready_for[q] = 0;
      cut_count++;
      if (cut_pair && is_lossless_queue(q) && (q / QUEUES_PER_PORT == pair_port)
          && (model[q - (q % QUEUES_PER_PORT) + 3 - (q % QUEUES_PER_PORT)].size() != 0)) begin
        pair_cuts++;
        // Cut the other queue soon too, while its counts still hold this cut's effects
        err_burst_until = cycle + 20;
      end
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
        // A broken queue waits for its cut while another queue is walked
        if (u_dut.u_cut.cut_state_r == CUT_IDLE) not_ready_for[q]++;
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
        enq[p].info.src = lane_src(p, enq[p].info.src);
        enq[p].info.head = cell_ptr_t'(node);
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
      if (room && (int'($urandom_range(99)) < ((cpy_pct >= 0) ? cpy_pct : enq_pct))
          && take_node(1'b1, node)) begin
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
      $display("cycle %0d q%0d: ready %0d nonempty %0d head len %0d, model %0d frames",
               cycle, debug_queue, q_ready[debug_queue], u_dut.o_q_nonempty[debug_queue],
               q_head[debug_queue].len, model[debug_queue].size());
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
    enq[0].info.src = lane_src(0, enq[0].info.src);
    enq[0].info.head = cell_ptr_t'(enq[0].node);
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
    enq[0].info.src = lane_src(0, enq[0].info.src);
    enq[0].info.head = cell_ptr_t'(enq[0].node);
    model_push(q, enq[0]);
    held_exp += longint'(frame_cells(enq[0].info.len));
    step(0, 0);
    if (!q_ready[q]) $fatal(1, "same-cycle dequeue and enqueue: new head not ready at once");
    // 1 -> 2 -> 1: enqueue C, dequeue B the next cycle; C's INFO comes from the posted write
    enq_valid[1] = 1'b1;
    enq[1].queue = queue_t'(q);
    void'(take_node(1'b0, enq[1].node));
    enq[1].info = make_info(q, 1'b0);
    enq[1].info.src = lane_src(1, enq[1].info.src);
    enq[1].info.head = cell_ptr_t'(enq[1].node);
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

  // ---------------------------------------------------------------------------
  // qm_one_bank: every node in bank 0, both pipes enqueueing in every cycle stf_ing
  // can (o_tready is registered from !i_qm_near_full and an enqueue follows its beat
  // by 6 cycles: an enqueue in cycle e needs o_near_full low in e - 7), both copy
  // lanes offered every cycle and held until taken, both pipes dequeuing every cycle
  // ---------------------------------------------------------------------------
  localparam int UC_NF_LAG = 7;
  localparam int STEADY_CYCLES = 15000;
  localparam int BURST_CYCLES = 15000;
  localparam int HOT_UC = 8;  // queues of the burst part
  localparam int HOT_MC = 4;
  localparam int LOW_NODES = 64;  // free nodes of a kind below which its queues dequeue first

  logic [UC_NF_LAG-1:0] nf_hist = '0;  // [k]: o_near_full k + 1 cycles back
  logic [1:0] cpy_held = '0;
  qentry_t [1:0] cpy_hold;
  int uc_in_flight = 0;  // unicast enqueues taken while o_near_full was high
  int uc_no_node = 0;  // allowed unicast enqueues not made: no free node in the bank
  int cpy_no_node = 0;
  int four_enq = 0;  // cycles with two unicast and two copy enqueues
  int bursts = 0;
  int steady_no_node;
  int hot_uc;
  logic burst_part = 1'b0;
  int hot_uc_set[HOT_UC];
  int hot_mc_set[HOT_MC];

  function automatic info_t one_bank_info(int q, logic is_copy);
    info_t info;
    info = make_info(q, is_copy);
    // Short frames keep the buffer's cells far from the limit: nodes bind first
    info.len =
        len_t'(($urandom_range(3) == 0) ? $urandom_range(257, 512) : $urandom_range(64, 256));
    info.cnt_a = ccnt_t'($urandom_range(int'(frame_cells(info.len))));
    return info;
  endfunction

  // Model push and the posted writes it needs: NEXT of the tail, INFO of the node;
  // a node that heads an empty queue writes nothing
  function automatic void enqueue_one_bank(qentry_t e, int ring);
    int q;
    q = int'(e.queue);
    if (model[q].size() != 0) begin
      qm_next_t next_word;
      qm_info_t info_word;
      next_word.node = e.node;
      next_word.tag = exp_tag(e.info);
      info_word.info = e.info;
      info_word.prev = model[q][$].entry.node;
      expect_write(MEM_NEXT, ring, model[q][$].entry.node, WORD_W'(next_word));
      expect_write(MEM_INFO, ring, e.node, WORD_W'(info_word));
    end
    model_push(q, e);
  endfunction

  function automatic logic take_bank_node(logic is_copy, output node_t node);
    if (!is_copy && pool[ONE_BANK].size() != 0) begin
      node = pool[ONE_BANK].pop_front();
      return 1'b1;
    end
    if (is_copy && cpool[ONE_BANK].size() != 0) begin
      node = cpool[ONE_BANK].pop_front();
      return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic drive_one_bank(logic run);
    logic [NUM_QUEUES-1:0] taken;
    logic uc_allowed;
    int enqs;
    enq_valid = '0;
    deq_valid = '0;
    enqs = 0;
    taken = '0;
    // Dequeues: a ready queue of the pipe's ports, every cycle one is ready; the kind
    // whose free nodes run low first, so the enqueues rarely wait for a node
    for (int p = 0; p < NUM_PIPES; p++) begin
      int cand[$];
      int prefer;  // 0 unicast, 1 multicast, 2 either
      prefer = 2;
      if (cpool[ONE_BANK].size() < LOW_NODES) prefer = 1;
      else if (pool[ONE_BANK].size() < LOW_NODES) prefer = 0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (q_ready[q] && pipe_of(q) == p && (prefer == 2 || prefer == int'(q >= NUM_UC_QUEUES)))
          cand.push_back(q);
      end
      if (cand.size() == 0) begin
        for (int q = 0; q < NUM_QUEUES; q++) begin
          if (q_ready[q] && pipe_of(q) == p) cand.push_back(q);
        end
      end
      if (cand.size() != 0) begin
        int q;
        q = cand[$urandom_range(cand.size()-1)];
        deq_valid[p] = 1'b1;
        deq_queue[p] = queue_t'(q);
        exp_job[p].push_back(model_pop(q));
      end
    end
    // Unicast: both pipes whenever the upstream may; a quarter of them to one queue
    uc_allowed = run && !nf_hist[UC_NF_LAG-1];
    nf_hist = {nf_hist[UC_NF_LAG-2:0], near_full};
    if (uc_allowed && near_full) uc_in_flight += NUM_PIPES;
    if ($urandom_range(199) == 0) hot_uc = $urandom_range(NUM_UC_QUEUES - 1);
    for (int p = 0; p < NUM_PIPES && uc_allowed; p++) begin
      node_t node;
      if (take_bank_node(1'b0, node)) begin
        int q;
        if (burst_part) q = hot_uc_set[$urandom_range(HOT_UC-1)];
        else q = ($urandom_range(3) == 0) ? hot_uc : $urandom_range(NUM_UC_QUEUES - 1);
        enq_valid[p] = 1'b1;
        enq[p].queue = queue_t'(q);
        enq[p].node  = node;
        enq[p].info  = one_bank_info(q, 1'b0);
        enq[p].info.src = lane_src(p, enq[p].info.src);
        enq[p].info.head = cell_ptr_t'(node);
        enqueue_one_bank(enq[p], p);
        held_exp += longint'(frame_cells(enq[p].info.len));
        if (taken[q]) same_queue_pairs++;
        if (deq_valid[pipe_of(q)] && deq_queue[pipe_of(q)] == queue_t'(q)) enq_deq_same++;
        taken[q] = 1'b1;
        enq_count++;
        enqs++;
      end else begin
        uc_no_node++;
      end
    end
    // Copies: offered on both lanes every cycle, held until o_cpy_ready takes them
    for (int c = 0; c < 2; c++) begin
      if (!cpy_held[c] && run) begin
        node_t node;
        if (take_bank_node(1'b1, node)) begin
          int q;
          if (burst_part) q = hot_mc_set[$urandom_range(HOT_MC-1)];
          else q = NUM_UC_QUEUES + $urandom_range(NUM_MC_QUEUES - 1);
          cpy_hold[c].queue = queue_t'(q);
          cpy_hold[c].node = node;
          cpy_hold[c].info = one_bank_info(q, 1'b1);
          cpy_held[c] = 1'b1;
        end else begin
          cpy_no_node++;
        end
      end
      cpy_valid[c] = cpy_held[c];
      cpy[c] = cpy_hold[c];
      if (cpy_held[c] && cpy_ready[c]) begin
        int q;
        q = int'(cpy_hold[c].queue);
        enqueue_one_bank(cpy_hold[c], NUM_PIPES + c);
        if (taken[q]) same_queue_pairs++;
        taken[q] = 1'b1;
        cpy_held[c] = 1'b0;
        cpy_count++;
        enqs++;
      end
    end
    if (enqs == 4) four_enq++;
  endtask

  task automatic one_bank_step(logic run);
    @(negedge clk);
    cycle++;
    check_outputs();
    drive_one_bank(run);
  endtask

  task automatic qm_one_bank();
    int left;
    check_wq = 1'b1;
    hot_uc   = $urandom_range(NUM_UC_QUEUES - 1);
    // Steady: every source at the contract's rate throughout
    for (int i = 0; i < STEADY_CYCLES; i++) one_bank_step(1'b1);
    // Bursts onto a few backlogged queues: idle until o_near_full has been low for the
    // unicast lag and a few cycles more, then every source at once, so a burst's first
    // unicast enqueues and copies meet in the write queue
    $display(
        "qm_one_bank: steady part: allowed enqueues without a free node: unicast %0d, copies %0d",
        uc_no_node, cpy_no_node);
    steady_no_node = uc_no_node + cpy_no_node;
    burst_part = 1'b1;
    for (int k = 0; k < HOT_UC; k++) hot_uc_set[k] = $urandom_range(NUM_UC_QUEUES - 1);
    for (int k = 0; k < HOT_MC; k++)
      hot_mc_set[k] = NUM_UC_QUEUES + $urandom_range(NUM_MC_QUEUES - 1);
    for (int i = 0; i < BURST_CYCLES;) begin
      int low;
      int wait_cycles;
      int on_cycles;
      low = 0;
      wait_cycles = UC_NF_LAG + $urandom_range(12);
      on_cycles = $urandom_range(20, 60);
      // Nodes for the whole burst, so every source enqueues in each cycle it may
      while (low < wait_cycles || pool[ONE_BANK].size() < 2 * on_cycles
             || cpool[ONE_BANK].size() < 2 * on_cycles + 2) begin
        one_bank_step(1'b0);
        low = near_full ? 0 : low + 1;
        i++;
      end
      for (int j = 0; j < on_cycles; j++) one_bank_step(1'b1);
      i += on_cycles;
      bursts++;
    end
    // Drain: held copies still go in, nothing new
    left = 1;
    for (int i = 0; i < 20000 && left != 0; i++) begin
      one_bank_step(1'b0);
      left = int'(cpy_held[0]) + int'(cpy_held[1]);
      for (int q = 0; q < NUM_QUEUES; q++) left += model[q].size();
    end
    for (int i = 0; i < 30; i++) one_bank_step(1'b0);
    if (left != 0) $fatal(1, "drain: %0d frames left in the model", left);
    for (int mem = 0; mem < 2; mem++) begin
      for (int b = 0; b < QM_ENQ_SRC; b++) begin
        if (exp_wr[mem][b].size() != 0)
          $fatal(
              1,
              "%s ring %0d: %0d posted writes never left the ring",
              mem_name(
                  mem
              ),
              b,
              exp_wr[mem][b].size()
          );
      end
    end
    if (held_cells != '0) $fatal(1, "held cells %0d after the drain", held_cells);
    if (q_ready != '0) $fatal(1, "a queue is ready after the drain");
    if (near_full) $fatal(1, "o_near_full high after the drain");
    $display(
        "qm_one_bank: %0d cycles, %0d enqueues, %0d copies, %0d jobs, %0d RAM writes, %0d cycles with four enqueues",
        cycle, enq_count, cpy_count, jobs_seen, ram_writes, four_enq);
    $display(
        "qm_one_bank: %0d bursts; near full %0d times, %0d cycles; %0d unicast enqueues while near full; peak level NEXT %0d INFO %0d of %0d",
        bursts, wq_near_rises, wq_near_cycles, uc_in_flight, wq_peak[MEM_NEXT], wq_peak[MEM_INFO],
        QM_WQ_DEPTH);
    if (uc_no_node + cpy_no_node != steady_no_node)
      $fatal(
          1,
          "burst part: %0d allowed enqueues without a free node",
          uc_no_node + cpy_no_node - steady_no_node
      );
    $display("qm_one_bank: forwarded NEXT %0d INFO %0d, read stalls %0d, superseded writes %0d",
             fwd_next, fwd_info, read_stall, superseded);
    // The case aimed at: near full often, with unicast enqueues still arriving from
    // upstream that took a ring past the level a copy ring can reach (near-full level + 2)
    if (wq_near_rises < 1000 || uc_in_flight == 0 || four_enq == 0
        || (wq_peak[MEM_INFO] <= WQ_NEAR_LEVEL + 2 && wq_peak[MEM_NEXT] <= WQ_NEAR_LEVEL + 2))
      $fatal(1, "qm_one_bank: near-full case not reached");
  endtask

  // qm_rate: two copies offered every cycle and unicast at 70 % a pipe, nodes in random
  // banks, both pipes dequeueing every cycle: the write rings must keep up (copies
  // accepted, o_near_full rare)
  task automatic qm_rate();
    int cycles;
    int offered;
    int accepted;
    int near;
    int uc;
    phase = PH_RANDOM;
    short_frames = 1'b1;
    cpy_pct = 100;
    cycles = 1500;
    offered = 0;
    accepted = 0;
    near = 0;
    uc = 0;
    for (int i = 0; i < 100; i++) step(70, 100);
    for (int i = 0; i < cycles; i++) begin
      step(70, 100);
      offered += $countones(cpy_valid);
      accepted += $countones(cpy_valid & cpy_ready);
      uc += $countones(enq_valid);
      if (near_full) near++;
    end
    $display("qm_rate: %0d cycles: copies %0d of %0d offered, %0d unicast enqueues, near full %0d cycles",
             cycles, accepted, offered, uc, near);
    if (offered < cycles * 19 / 10) $fatal(1, "qm_rate: copies not offered at the rate aimed at");
    if (accepted < offered * 98 / 100 || near > cycles / 50)
      $fatal(1, "qm_rate: write rings do not keep up with the enqueue rate");
  endtask

  int seed;
  string test_name;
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
    cpl_ready = 1'b0;

    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    if (test_name == "qm_one_bank") begin
      qm_one_bank();
      $display("TEST PASS tb_stf_qm qm_one_bank");
      $finish;
    end else if (test_name == "qm_rate") begin
      qm_rate();
      $display("TEST PASS tb_stf_qm qm_rate");
      $finish;
    end else if (test_name == "qm_cut_pair") begin
      cut_pair  = 1'b1;
      pair_port = $urandom_range(NUM_PORTS - 1);
    end else if (test_name != "") begin
      $fatal(1, "unknown test %s", test_name);
    end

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
      // the last cut's walk, about 4 cycles a node
      for (int i = 0; i < 8 * NUM_NODES && walk_exp.size() != 0; i++) step(0, 100);
      for (int i = 0; i < 30; i++) step(0, 100);
      if (left != 0) $fatal(1, "drain: %0d frames left in the model", left);
    end
    check_rel_done();
    if (held_cells != '0) $fatal(1, "held cells %0d after the drain", held_cells);
    if (q_ready != '0) $fatal(1, "a queue is ready after the drain");
    if (cut_count == 0 || lossless_rels == 0) $fatal(1, "no queue cut of a lossless queue");
    $display("tb_stf_qm: cut walks: %0d frame releases, %0d copy completions, %0d held",
             walk_rels, walk_cpls, cpl_stalls);
    if (walk_rels == 0 || walk_cpls == 0 || cpl_stalls == 0)
      $fatal(1, "cut walk not exercised on unicast and multicast queues with a held completion");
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
    if (cut_pair) begin
      $display("tb_stf_qm: %0d cuts of a lossless queue of port %0d while the other held frames",
               pair_cuts, pair_port);
      if (pair_cuts == 0) $fatal(1, "no cut beside a busy lossless queue of the same port");
      $display("TEST PASS tb_stf_qm qm_cut_pair");
    end else begin
      $display("TEST PASS tb_stf_qm");
    end
    $finish;
  end

endmodule
