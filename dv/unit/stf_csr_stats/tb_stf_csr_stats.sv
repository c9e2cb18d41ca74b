// Unit test of stf_csr_stats: every lane loaded every cycle (hot rows for same-row
// hazards), counters read and written over the register port against an independent count.

module tb_stf_csr_stats;
  import stf_pkg::*;

  // Unit contract (microarchitecture, "Statistics"): an event on an input in cycle c is in
  // a counter read whose setup phase is at c + EVT_LAG or later; a read is the count at
  // one cycle between its setup and its data (all lanes of the counter at once)
  localparam int EVT_LAG = 3;
  localparam int MAX_WAIT = 200;  // cycles to a read's data: a queue lane's skid drains
  localparam int KEEP = 512;  // cycles of event history kept
  localparam int PFC_LAG = 16;  // swept counters: bound of the interface specification
  localparam int RANDOM_CYCLES = 6000;
  localparam int WRAP_CYCLES = 150000;  // 2 x 16,383 bytes a cycle on one port: past 2^32
  localparam int HOT_PORT = 3;

  typedef longint unsigned u64_t;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = !clk;

  csr_req_t                                        req;
  logic                                            hit;
  logic                                            wait_st;
  logic                                            rd_done;
  logic        [                31:0]              rd_data;
  logic                                            clear_done;
  ing_evt_t    [       NUM_PIPES-1:0]              ing_evt;
  rd_evt_t     [       NUM_PIPES-1:0]              rd_evt;
  mcr_evt_t                                        mcr_evt;
  sch_evt_t    [       NUM_PIPES-1:0]              sch_evt;
  fcm_evt_t                                        fcm_evt;
  ecc_evt_t    [    NUM_ECC_MEMS-1:0]              ecc_evt;
  logic                                            inj_done;
  logic        [      NUM_QUEUES-1:0]              q_cut;
  cnt_t        [      NUM_QUEUES-1:0]              qdepth;
  cnt_t        [          NUM_PG-1:0]              pg_p;
  cnt_t        [          NUM_PG-1:0]              pg_hr;
  logic        [       NUM_PORTS-1:0][NUM_TC-1:0]  pfc_xoff;
  logic        [       NUM_PORTS-1:0][NUM_TC-1:0]  pfc_pause;
  stat_irq_t                                       irq;

  stf_csr_stats u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .o_clear_done(clear_done),
      .i_req       (req),
      .o_hit       (hit),
      .o_wait      (wait_st),
      .o_rd_done   (rd_done),
      .o_rd_data   (rd_data),
      .i_ing_evt   (ing_evt),
      .i_rd_evt    (rd_evt),
      .i_mcr_evt   (mcr_evt),
      .i_sch_evt   (sch_evt),
      .i_fcm_evt   (fcm_evt),
      .i_ecc_evt   (ecc_evt),
      .i_inj_done  (inj_done),
      .i_q_cut     (q_cut),
      .i_qdepth    (qdepth),
      .i_pg_p      (pg_p),
      .i_pg_hr     (pg_hr),
      .i_pfc_xoff  (pfc_xoff),
      .i_pfc_pause (pfc_pause),
      .o_irq       (irq)
  );

  // ---------------------------------------------------------------------------
  // Independent count: what the interface specification says each event adds
  // ---------------------------------------------------------------------------
  u64_t q_cnt[NUM_QUEUES][8];  // every event so far
  u64_t p_cnt[NUM_PORTS][8];
  u64_t drop_cnt[NUM_DROP_REASONS];
  u64_t misc_cnt[string];
  u64_t xoff_cnt[NUM_PORTS][NUM_TC];
  u64_t pause_cnt[NUM_PORTS][NUM_TC];

  // Recent events, to place a read back at its setup cycle
  typedef struct {
    longint at;  // cycle the event is on the inputs
    bit port;  // else queue
    int idx;
    int k;
    u64_t n;
  } pend_t;
  pend_t pend[$];

  longint cycle;
  int errors;
  int reads_checked;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("FAIL cycle %0d: %s", cycle, msg);
  endfunction

  function automatic void add_q(int q, int k, u64_t n);
    q_cnt[q][k] += n;
    pend.push_back('{at: cycle + 1, port: 1'b0, idx: q, k: k, n: n});
  endfunction

  function automatic void add_p(int i, int k, u64_t n);
    p_cnt[i][k] += n;
    pend.push_back('{at: cycle + 1, port: 1'b1, idx: i, k: k, n: n});
  endfunction

  function automatic void clear_model();
    foreach (q_cnt[q, k]) q_cnt[q][k] = 0;
    foreach (p_cnt[i, k]) p_cnt[i][k] = 0;
    foreach (drop_cnt[r]) drop_cnt[r] = 0;
    foreach (xoff_cnt[i, g]) begin
      xoff_cnt[i][g]  = 0;
      pause_cnt[i][g] = 0;
    end
    misc_cnt.delete();
    pend.delete();
  endfunction

  function automatic int urange(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic int pipe_of_port(int port);
    return port / PORTS_PER_PIPE;
  endfunction

  function automatic int port_of_queue(int q);
    if (q < NUM_UC_QUEUES) return q / QUEUES_PER_PORT;
    return (q - NUM_UC_QUEUES) / MC_QUEUES_PER_PORT;
  endfunction

  // A queue of the ports of a pipe; hot queues half the time
  function automatic int pipe_queue(int p);
    int port = p * PORTS_PER_PIPE + (($urandom % 2 == 1) ? 1 : urange(0, PORTS_PER_PIPE - 1));
    if ($urandom % 3 == 0) return NUM_UC_QUEUES + port * MC_QUEUES_PER_PORT + urange(0, 1);
    return port * QUEUES_PER_PORT + (($urandom % 2 == 1) ? 2 : urange(0, QUEUES_PER_PORT - 1));
  endfunction

  function automatic int hot(int n, int hot_val);
    return ($urandom % 2 == 1) ? hot_val : urange(0, n - 1);
  endfunction

  function automatic int rand_len(bit big);
    if (big) return (1 << LEN_W) - 1;
    return ($urandom % 4 == 0) ? (1 << LEN_W) - 1 : urange(0, 9216);
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus: one cycle of events, driven after the edge
  // ---------------------------------------------------------------------------
  bit wrap_phase;
  bit gap_phase;  // wrap traffic with an idle fate cycle in eight: queue lanes can be read
  bit copy_flood;  // a copy on both copy lanes every cycle, no egress events
  bit traffic_on;
  logic [NUM_PORTS-1:0][NUM_TC-1:0] xoff_prev;
  logic [NUM_PORTS-1:0][NUM_TC-1:0] pause_prev;

  task automatic drive_events();
    ing_evt = '0;
    rd_evt = '0;
    mcr_evt = '0;
    sch_evt = '0;
    fcm_evt = '0;
    ecc_evt = '0;
    inj_done = 1'b0;
    q_cut = '0;
    if (!traffic_on) return;
    for (int p = 0; p < NUM_PIPES; p++) begin
      // Frame fate
      if (wrap_phase ? !(gap_phase && cycle % 8 == 0) : ($urandom % 8 != 0)) begin
        stat_fate_t f;
        f = '0;
        f.valid = 1'b1;
        f.drop = wrap_phase ? 1'b0 : ($urandom % 3 == 0);
        f.reason = f.drop ? drop_e'(urange(1, 11)) : DR_NONE;
        f.q_known = wrap_phase || ($urandom % 5 != 0);
        f.queue = queue_t'(wrap_phase ? 7 : hot(NUM_UC_QUEUES, 5));
        f.src = port_t'(wrap_phase ? HOT_PORT : hot(NUM_PORTS, HOT_PORT));
        f.ecn = !f.drop && ($urandom % 4 == 0);
        f.len = len_t'(rand_len(wrap_phase));
        ing_evt[p].fate = f;
        add_p(int'(f.src), 0, 1);
        add_p(int'(f.src), 1, u64_t'(f.len));
        if (f.drop) begin
          add_p(int'(f.src), 4, 1);
          add_p(int'(f.src), 5, u64_t'(f.len));
          drop_cnt[f.reason]++;
        end
        if (f.q_known && f.drop) begin
          add_q(int'(f.queue), 4, 1);
          add_q(int'(f.queue), 5, u64_t'(f.len));
        end else if (f.q_known) begin
          add_q(int'(f.queue), 0, 1);
          add_q(int'(f.queue), 1, u64_t'(f.len));
          if (f.ecn) add_q(int'(f.queue), 6, 1);
        end
      end
      // Transmit or drain, never both
      if (!copy_flood && $urandom % 4 != 0) begin
        int q = pipe_queue(p);
        int len = rand_len(1'b0);
        if ($urandom % 4 != 0) begin
          rd_evt[p].tx = '{valid: 1'b1, queue: queue_t'(q), port: port_t'(port_of_queue(q)),
                           len: len_t'(len)};
          add_q(q, 2, 1);
          add_q(q, 3, len);
          add_p(port_of_queue(q), 2, 1);
          add_p(port_of_queue(q), 3, len);
        end else begin
          int src = hot(NUM_PORTS, HOT_PORT);
          bit mc = q >= NUM_UC_QUEUES;
          drop_e reason = ($urandom % 2) ? DR_DRAIN_DISABLED : DR_DRAIN_WATCHDOG;
          rd_evt[p].drain = '{valid: 1'b1, mc: mc, reason: reason, queue: queue_t'(q),
                              src: port_t'(src), len: len_t'(len)};
          add_q(q, 4, 1);
          add_q(q, 5, len);
          if (!mc) begin
            add_p(src, 4, 1);
            add_p(src, 5, len);
            drop_cnt[reason]++;
          end
        end
      end
    end
    // Copies
    for (int l = 0; l < 2; l++) begin
      if (copy_flood || $urandom % 5 != 0) begin
        int q = NUM_UC_QUEUES + hot(NUM_MC_QUEUES, 3);
        int len = rand_len(1'b0);
        bit ok = ($urandom % 3 != 0);
        bit ecn = ok && ($urandom % 3 == 0);
        mcr_evt.copy[l] = '{valid: 1'b1, ok: ok, ecn: ecn, queue: queue_t'(q), len: len_t'(len)};
        mcr_evt.cpy_drop[l] = !ok;
        if (!ok) misc_cnt["CPY_DROP"]++;
        add_q(q, ok ? 0 : 4, 1);
        add_q(q, ok ? 1 : 5, len);
        if (ecn) add_q(q, 6, 1);
      end else if ($urandom % 2) begin
        mcr_evt.sup_src[l] = 1'b1;
        misc_cnt["SUP_SRC"]++;
      end else begin
        mcr_evt.sup_dis[l] = 1'b1;
        misc_cnt["SUP_DIS"]++;
      end
    end
    // Error and credit events, now and then
    if ($urandom % 16 == 0) begin
      int n = urange(0, 4);
      fcm_evt.dbl_free = 3'(n);
      misc_cnt["DBL_FREE"] += n;
      n = urange(0, 2);
      fcm_evt.dbl_alloc = (BANK_W + 1)'(n);
      misc_cnt["DBL_ALLOC"] += n;
      fcm_evt.audit_err = $urandom % 2;
      misc_cnt["AUDIT_ERR"] += fcm_evt.audit_err;
      fcm_evt.ptr = cell_ptr_t'($urandom);
    end
    if ($urandom % 16 == 0) begin
      for (int m = 0; m < NUM_ECC_MEMS; m++) begin
        int c = urange(0, 3);
        int u = urange(0, 1);
        ecc_evt[m].corr = 4'(c);
        ecc_evt[m].uncorr = 4'(u);
        ecc_evt[m].addr = node_t'($urandom);
        misc_cnt[$sformatf("ECC_CORR%0d", m)] += c;
        misc_cnt[$sformatf("ECC_UNCORR%0d", m)] += u;
      end
    end
    if ($urandom % 8 == 0) begin
      for (int p = 0; p < NUM_PIPES; p++) begin
        for (int i = p * PORTS_PER_PIPE; i < (p + 1) * PORTS_PER_PIPE; i++) begin
          sch_evt[p].credit_ovf[i] = ($urandom % 3 == 0);
          misc_cnt["CREDIT_OVF"] += sch_evt[p].credit_ovf[i];
        end
      end
    end
    if ($urandom % 32 == 0) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        q_cut[q] = ($urandom % 8 == 0);
        misc_cnt["Q_CUT"] += q_cut[q];
      end
    end
    // PFC state toggles; rises counted as the specification defines them
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int g = 0; g < NUM_TC; g++) begin
        if ($urandom % 6 == 0) pfc_xoff[i][g] = !pfc_xoff[i][g];
        if ($urandom % 6 == 0) pfc_pause[i][g] = !pfc_pause[i][g];
        if (pfc_xoff[i][g] && !xoff_prev[i][g]) xoff_cnt[i][g]++;
        if (pfc_pause[i][g] && !pause_prev[i][g]) pause_cnt[i][g]++;
      end
    end
    xoff_prev  = pfc_xoff;
    pause_prev = pfc_pause;
  endtask

  // ---------------------------------------------------------------------------
  // Register port
  // ---------------------------------------------------------------------------
  task automatic idle_req();
    req = '0;
  endtask

  // One read: setup, then access cycles until the data; returns the setup cycle and the
  // cycle of the data
  longint last_done_at;
  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data, output bit mapped,
                          output longint setup_at);
    int waits;
    @(negedge clk);
    req = '0;
    req.setup = 1'b1;
    req.addr = addr;
    #0.1;
    mapped = hit;
    if (mapped && !wait_st) fail($sformatf("read of 0x%04x without wait states", addr));
    setup_at = cycle;
    @(negedge clk);
    req = '0;
    waits = 0;
    data = '0;
    if (mapped) begin
      forever begin
        if (rd_done) break;
        if (++waits > MAX_WAIT) begin
          fail($sformatf("read of 0x%04x: no data after %0d cycles", addr, MAX_WAIT));
          break;
        end
        @(negedge clk);
      end
      if (waits < 3) fail($sformatf("read of 0x%04x: data after %0d cycles", addr, waits));
      data = rd_data;
    end
    last_done_at = cycle;
  endtask

  // A write: setup, then (counter low words) access cycles until the slot is taken; the
  // write strobe in the last access cycle, as stf_csr gives it
  task automatic reg_write(input logic [15:0] addr, input logic [31:0] wdata);
    bit waits_for_slot;
    int waits;
    @(negedge clk);
    req = '0;
    req.setup = 1'b1;
    req.write = 1'b1;
    req.addr = addr;
    req.wdata = wdata;
    req.strb = 4'hF;
    #0.1;
    waits_for_slot = wait_st;
    @(negedge clk);
    req.setup = 1'b0;
    waits = 0;
    if (waits_for_slot) begin
      while (!rd_done && waits++ < MAX_WAIT) @(negedge clk);
      if (!rd_done) fail($sformatf("write of 0x%04x: no end after %0d cycles", addr, MAX_WAIT));
      @(negedge clk);
    end
    req.wr = 1'b1;
    @(negedge clk);
    req = '0;
  endtask

  // 64-bit read: low word, then high word from the latch
  task automatic read64(input logic [15:0] addr, output u64_t value, output longint setup_at);
    logic [31:0] lo, hi;
    bit m1, m2;
    longint t2;
    reg_read(addr, lo, m1, setup_at);
    reg_read(addr + 16'd4, hi, m2, t2);
    if (!m1 || !m2) fail($sformatf("0x%04x not mapped", addr));
    value = {hi, lo};
  endtask

  // 64-bit write: high word held, then the low word sets both
  task automatic write64(input logic [15:0] addr, input u64_t value);
    reg_write(addr + 16'd4, value[63:32]);
    reg_write(addr, value[31:0]);
  endtask

  // ---------------------------------------------------------------------------
  // Cycle count: a cycle ends at a rising edge; inputs set at the falling edge before it
  // (or just after the edge before it) belong to it
  // ---------------------------------------------------------------------------
  always @(negedge clk) begin
    if (rst_n) cycle++;
    while (pend.size() > 0 && pend[0].at < cycle - KEEP) void'(pend.pop_front());
  end

  // Events change once a cycle, just after the edge
  always @(posedge clk) begin
    #0.2;
    if (rst_n && clear_done) drive_events();
  end

  // Queue and port counters while traffic runs: exact at the read's setup cycle
  task automatic check_live(int reads);
    for (int n = 0; n < reads; n++) begin
      u64_t got;
      longint at;
      bit is_port = $urandom % 2;
      int idx = is_port ? hot(NUM_PORTS, HOT_PORT) : hot(NUM_QUEUES, 5);
      int k = urange(0, 7);
      logic [15:0] addr = is_port ? 16'(32'h9000 + 32'h40 * idx + 8 * k) :
                                    16'(32'h6000 + 32'h40 * idx + 8 * k);
      read64(addr, got, at);
      reads_checked++;
      if (!(is_port ? k > 5 : k > 6)) check_snapshot(is_port, idx, k, got, at);
      else if (got != 0) fail($sformatf("unused counter 0x%04x reads 0x%016x", addr, got));
    end
  endtask

  // A live read equals the count visible at one cycle from its setup to its data (the low
  // word's read: the high word comes from its latch)
  task automatic check_snapshot(bit is_port, int idx, int k, u64_t got, longint at);
    bit hit_one = 1'b0;
    u64_t lo_v = is_port ? p_vis_at(idx, k, at) : q_vis_at(idx, k, at);
    for (longint x = at; x <= last_done_at && !hit_one; x++) begin
      if (got == (is_port ? p_vis_at(idx, k, x) : q_vis_at(idx, k, x))) hit_one = 1'b1;
    end
    if (!hit_one)
      fail($sformatf("%s[%0d][%0d] read 0x%016x: no cycle from %0d to %0d has that count (0x%016x at setup)",
                     is_port ? "P_CNT" : "Q_CNT", idx, k, got, at, last_done_at, lo_v));
  endtask

  // The visible count at a past setup cycle: visible now less the events aged since
  function automatic u64_t q_vis_at(int q, int k, longint at);
    return q_cnt[q][k] - pending_after(1'b0, q, k, at);
  endfunction

  function automatic u64_t p_vis_at(int i, int k, longint at);
    return p_cnt[i][k] - pending_after(1'b1, i, k, at);
  endfunction

  // Sum of the events of one counter too recent for a read set up at 'at'
  function automatic u64_t pending_after(bit port, int idx, int k, longint at);
    u64_t s = 0;
    foreach (pend[j]) begin
      if (pend[j].port == port && pend[j].idx == idx && pend[j].k == k &&
          pend[j].at > at - EVT_LAG)
        s += pend[j].n;
    end
    return s;
  endfunction

  // Everything exact once the events have stopped
  task automatic check_all(string phase);
    u64_t got;
    longint at;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int k = 0; k < 8; k++) begin
        read64(16'(32'h6000 + 32'h40 * q + 8 * k), got, at);
        if (got != ((k < 7) ? q_cnt[q][k] : 0))
          fail($sformatf("%s: Q_CNT[%0d][%0d] 0x%016x, count 0x%016x", phase, q, k, got,
                         (k < 7) ? q_cnt[q][k] : 0));
      end
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int k = 0; k < 8; k++) begin
        read64(16'(32'h9000 + 32'h40 * i + 8 * k), got, at);
        if (got != ((k < 6) ? p_cnt[i][k] : 0))
          fail($sformatf("%s: P_CNT[%0d][%0d] 0x%016x, count 0x%016x", phase, i, k, got,
                         (k < 6) ? p_cnt[i][k] : 0));
      end
      for (int g = 0; g < NUM_TC; g++) begin
        read64(16'(32'hA000 + 32'h80 * i + 8 * g), got, at);
        if (got != xoff_cnt[i][g])
          fail($sformatf("%s: XOFF_CNT[%0d][%0d] %0d, count %0d", phase, i, g, got, xoff_cnt[i][g]));
        read64(16'(32'hA040 + 32'h80 * i + 8 * g), got, at);
        if (got != pause_cnt[i][g])
          fail($sformatf("%s: PAUSE_CNT[%0d][%0d] %0d, count %0d", phase, i, g, got,
                         pause_cnt[i][g]));
      end
    end
    for (int r = 0; r < NUM_DROP_REASONS; r++) begin
      read64(16'(32'h9400 + 8 * r), got, at);
      if (got != drop_cnt[r]) fail($sformatf("%s: DROP64[%0d] %0d, count %0d", phase, r, got, drop_cnt[r]));
    end
    check_misc(phase, 16'h94C0, "DBL_FREE");
    check_misc(phase, 16'h94C8, "DBL_ALLOC");
    check_misc(phase, 16'h94D0, "AUDIT_ERR");
    check_misc(phase, 16'h94D8, "SUP_SRC");
    check_misc(phase, 16'h94E0, "SUP_DIS");
    check_misc(phase, 16'h94E8, "CPY_DROP");
    check_misc(phase, 16'h94F0, "CREDIT_OVF");
    check_misc(phase, 16'h94F8, "Q_CUT");
    for (int m = 0; m < NUM_ECC_MEMS; m++) begin
      check_misc(phase, 16'(32'h9480 + 8 * m), $sformatf("ECC_CORR%0d", m));
      check_misc(phase, 16'(32'h94A0 + 8 * m), $sformatf("ECC_UNCORR%0d", m));
    end
  endtask

  task automatic check_misc(string phase, logic [15:0] addr, string name);
    u64_t got;
    longint at;
    u64_t want = misc_cnt.exists(name) ? misc_cnt[name] : 0;
    read64(addr, got, at);
    if (got != want) fail($sformatf("%s: %s %0d, count %0d", phase, name, got, want));
  endtask

  // Swept PFC counters while traffic runs: within the lag bound
  task automatic check_pfc_live();
    for (int n = 0; n < 20; n++) begin
      u64_t got;
      longint at;
      int i = urange(0, NUM_PORTS - 1);
      int g = urange(0, NUM_TC - 1);
      u64_t cnt_before = xoff_cnt[i][g];
      u64_t cnt_after;
      read64(16'(32'hA000 + 32'h80 * i + 8 * g), got, at);
      cnt_after = xoff_cnt[i][g];
      // no rise after the read; rises of one bit in PFC_LAG cycles are at most PFC_LAG / 2 + 1
      if (got > cnt_after || got + u64_t'(PFC_LAG / 2 + 1) < cnt_before)
        fail($sformatf("XOFF_CNT[%0d][%0d] %0d while the count is %0d .. %0d", i, g, got, cnt_before,
                       cnt_after));
    end
  endtask

  task automatic quiesce();
    traffic_on = 1'b0;
    repeat (3 * NUM_PORTS + 16) @(negedge clk);
  endtask

  // Watermarks and PG state: the PG and queue inputs move, writes restart watermarks
  task automatic check_watermarks();
    int hr_max[NUM_PG];
    int q_max[NUM_QUEUES];
    logic [31:0] got;
    bit m;
    longint at;
    int pg = HOT_PORT * NUM_TC + 3;
    int qq = 9;
    int qm = NUM_UC_QUEUES + 5;  // a copy queue
    for (int g = 0; g < NUM_PG; g++) hr_max[g] = 0;
    for (int q = 0; q < NUM_QUEUES; q++) q_max[q] = 0;
    for (int step = 0; step < 400; step++) begin
      @(negedge clk);
      pg_hr[pg] = cnt_t'(urange(0, 300));
      pg_p[pg] = cnt_t'(urange(0, 3000));
      qdepth[qq] = cnt_t'(urange(0, 5000));
      qdepth[qm] = cnt_t'(urange(0, 5000));
      if (int'(pg_hr[pg]) > hr_max[pg]) hr_max[pg] = pg_hr[pg];
      if (int'(qdepth[qq]) > q_max[qq]) q_max[qq] = qdepth[qq];
      if (int'(qdepth[qm]) > q_max[qm]) q_max[qm] = qdepth[qm];
    end
    // Inputs held while they are read back
    reg_read(16'(32'h9820 + 32'h40 * HOT_PORT + 4 * 3), got, m, at);
    if (got[15:0] != 16'(hr_max[pg]) || got[31] != pfc_xoff[HOT_PORT][3])
      fail($sformatf("PG_HR_WM 0x%08x, max %0d xoff %0d", got, hr_max[pg], pfc_xoff[HOT_PORT][3]));
    reg_read(16'(32'h9800 + 32'h40 * HOT_PORT + 4 * 3), got, m, at);
    if (got != {16'(pg_hr[pg]), 16'(pg_p[pg])}) fail($sformatf("PG_CELLS 0x%08x", got));
    reg_read(16'(32'h9C00 + 4 * qq), got, m, at);
    if (got != 32'(q_max[qq])) fail($sformatf("QDEPTH_WM 0x%08x, max %0d", got, q_max[qq]));
    reg_read(16'(32'h9C00 + 4 * qm), got, m, at);
    if (got != 32'(q_max[qm])) fail($sformatf("QDEPTH_WM[%0d] 0x%08x, max %0d", qm, got, q_max[qm]));
    // A write restarts each at the current value
    pg_hr[pg] = cnt_t'(5);
    qdepth[qq] = cnt_t'(7);
    reg_write(16'(32'h9820 + 32'h40 * HOT_PORT + 4 * 3), 32'hFFFF_FFFF);
    reg_write(16'(32'h9C00 + 4 * qq), 32'd0);
    reg_read(16'(32'h9820 + 32'h40 * HOT_PORT + 4 * 3), got, m, at);
    if (got[15:0] != 16'd5) fail($sformatf("PG_HR_WM after a write 0x%08x", got));
    reg_read(16'(32'h9C00 + 4 * qq), got, m, at);
    if (got != 32'd7) fail($sformatf("QDEPTH_WM after a write 0x%08x", got));
    // Unmapped addresses in the window
    reg_read(16'h9478, got, m, at);  // DROP64 index 15 (14 is CPY_WRED)
    if (m) fail("0x9478 mapped");
    reg_read(16'(32'h6000 + 32'h40 * NUM_QUEUES), got, m, at);
    if (m) fail("Q_CNT past the last queue mapped");
  endtask

  // Counter writes while the events stand still: a preload of every kind of counter (high
  // word held, then the low word), a low-word write alone (high word 0), checked by reads
  task automatic check_writes();
    u64_t v;
    int q_uc = hot(NUM_UC_QUEUES, 5);
    int q_mc = NUM_UC_QUEUES + hot(NUM_MC_QUEUES, 3);
    int i = hot(NUM_PORTS, HOT_PORT);
    int g = urange(0, NUM_TC - 1);
    for (int k = 0; k < 7; k++) begin
      v = {$urandom, $urandom};
      write64(16'(32'h6000 + 32'h40 * q_uc + 8 * k), v);
      q_cnt[q_uc][k] = v;
      v = {$urandom, $urandom};
      write64(16'(32'h6000 + 32'h40 * q_mc + 8 * k), v);
      q_cnt[q_mc][k] = v;
    end
    for (int k = 0; k < 6; k++) begin
      v = {$urandom, $urandom};
      write64(16'(32'h9000 + 32'h40 * i + 8 * k), v);
      p_cnt[i][k] = v;
    end
    v = {$urandom, $urandom};
    write64(16'(32'h9400 + 8 * 3), v);
    drop_cnt[3] = v;
    v = {$urandom, $urandom};
    write64(16'h94F8, v);
    misc_cnt["Q_CUT"] = v;
    v = {$urandom, $urandom};
    write64(16'(32'hA000 + 32'h80 * i + 8 * g), v);
    xoff_cnt[i][g] = v;
    v = {$urandom, $urandom};
    write64(16'(32'hA040 + 32'h80 * i + 8 * g), v);
    pause_cnt[i][g] = v;
    // A low word alone: the high word becomes 0
    reg_write(16'(32'h6000 + 32'h40 * q_uc + 8 * 3), 32'h1234_5678);
    q_cnt[q_uc][3] = 64'h1234_5678;
    reg_write(16'(32'h9000 + 32'h40 * i + 8 * 4), 32'd0);
    p_cnt[i][4] = 0;
    // RO aliases ignore writes
    reg_write(16'(32'h3000 + 32'h10 * i), 32'hFFFF_FFFF);
    reg_write(16'(32'h3200 + 4 * 3), 32'hFFFF_FFFF);
    check_all("writes");
  endtask

  // A preload just below 2^32, then the carry under traffic: every read one snapshot
  task automatic check_preload_carry();
    u64_t got;
    longint at;
    bit crossed = 1'b0;
    bit crossed_q = 1'b0;
    write64(16'(32'h9000 + 32'h40 * HOT_PORT + 8 * 1), 64'hFFFF_FFFF - 64'd3_000_000);
    p_cnt[HOT_PORT][1] = 64'hFFFF_FFFF - 64'd3_000_000;
    write64(16'(32'h6000 + 32'h40 * 7 + 8 * 1), 64'h1_FFFF_FFFF - 64'd2_000_000);
    q_cnt[7][1] = 64'h1_FFFF_FFFF - 64'd2_000_000;
    traffic_on = 1'b1;
    wrap_phase = 1'b1;
    gap_phase = 1'b1;
    for (int n = 0; n < 60; n++) begin
      read64(16'(32'h9000 + 32'h40 * HOT_PORT + 8 * 1), got, at);
      reads_checked++;
      check_snapshot(1'b1, HOT_PORT, 1, got, at);
      if (got[63:32] != 0) crossed = 1'b1;
      // queue 7's byte counter (two fate lanes) crosses 2^33
      read64(16'(32'h6000 + 32'h40 * 7 + 8 * 1), got, at);
      reads_checked++;
      check_snapshot(1'b0, 7, 1, got, at);
      if (got[63:32] == 2) crossed_q = 1'b1;
    end
    if (!crossed) fail("preloaded RX_BYTES never passed 2^32");
    if (!crossed_q) fail("preloaded Q_ENQ_BYTES never passed 2^33");
    wrap_phase = 1'b0;
    gap_phase = 1'b0;
    quiesce();
    check_all("preload carry");
  endtask

  // Saturated replication: both copy lanes busy every cycle; multicast queue counters read
  // back to back, each with no more than the fewest wait states
  task automatic check_copy_flood();
    u64_t got;
    longint at;
    traffic_on = 1'b1;
    copy_flood = 1'b1;
    for (int n = 0; n < 200; n++) begin
      int q = NUM_UC_QUEUES + hot(NUM_MC_QUEUES, 3);
      int k = urange(0, 6);
      read64(16'(32'h6000 + 32'h40 * q + 8 * k), got, at);
      reads_checked++;
      check_snapshot(1'b0, q, k, got, at);
      if (last_done_at - at > 2 * 4 + 2)
        fail($sformatf("Q_CNT[%0d][%0d] read in a copy flood took %0d cycles", q, k,
                       last_done_at - at));
    end
    copy_flood = 1'b0;
    quiesce();
    check_all("copy flood");
  endtask

  initial begin
    u64_t got;
    longint at;
    bit crossed;
    cycle = 0;
    errors = 0;
    reads_checked = 0;
    traffic_on = 1'b0;
    wrap_phase = 1'b0;
    gap_phase = 1'b0;
    copy_flood = 1'b0;
    idle_req();
    pfc_xoff = '0;
    pfc_pause = '0;
    xoff_prev = '0;
    pause_prev = '0;
    pg_p = '0;
    pg_hr = '0;
    qdepth = '0;
    clear_model();
    drive_events();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    while (!clear_done) @(negedge clk);
    $display("counters cleared %0d cycles after reset", cycle);

    // Random traffic on every lane with reads between
    traffic_on = 1'b1;
    for (int n = 0; n < RANDOM_CYCLES / 40; n++) begin
      check_live(4);
      if (n % 10 == 0) check_pfc_live();
    end
    quiesce();
    check_all("random");

    // One port's byte counter past 2^32 at two lanes a cycle; reads are one snapshot
    traffic_on = 1'b1;
    wrap_phase = 1'b1;
    crossed = 1'b0;
    for (int n = 0; n < WRAP_CYCLES / 1000; n++) begin
      repeat (960) @(negedge clk);
      read64(16'(32'h9000 + 32'h40 * HOT_PORT + 8 * 1), got, at);
      reads_checked++;
      check_snapshot(1'b1, HOT_PORT, 1, got, at);
      if (got[63:32] != 0) crossed = 1'b1;
    end
    if (!crossed) fail("RX_BYTES never passed 2^32");
    wrap_phase = 1'b0;
    check_live(200);
    quiesce();
    check_all("wrap");

    check_watermarks();
    check_writes();
    check_preload_carry();
    check_copy_flood();

    // Reset with counts in the RAMs: every counter reads 0 after the clear
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    clear_model();
    qdepth = '0;  // stf_adm's counters reset with the block
    pg_hr = '0;
    pg_p = '0;
    rst_n = 1'b1;
    pfc_xoff = '0;
    pfc_pause = '0;
    xoff_prev = '0;
    pause_prev = '0;
    while (!clear_done) @(negedge clk);
    check_all("after reset");
    begin
      logic [31:0] got;
      bit m;
      longint at;
      reg_read(16'(32'h9C00 + 4 * 9), got, m, at);
      if (got != 0) fail($sformatf("QDEPTH_WM after reset 0x%08x", got));
      reg_read(16'(32'h9C00 + 4 * (NUM_UC_QUEUES + 5)), got, m, at);
      if (got != 0) fail($sformatf("QDEPTH_WM of a copy queue after reset 0x%08x", got));
      reg_read(16'(32'h9820 + 32'h40 * HOT_PORT + 4 * 3), got, m, at);
      if (got[15:0] != 0) fail($sformatf("PG_HR_WM after reset 0x%08x", got));
    end

    $display("%0d live reads checked", reads_checked);
    if (errors == 0) $display("TEST PASS tb_stf_csr_stats");
    else $fatal(1, "TEST FAIL tb_stf_csr_stats: %0d errors", errors);
    $finish;
  end

  initial begin
    #20000000;
    $fatal(1, "TEST FAIL tb_stf_csr_stats: time-out");
  end

endmodule
