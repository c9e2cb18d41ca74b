// Top-level tests: constrained-random soak. A random configuration, then epochs of random
// traffic and events (pauses, port disable, MAC credit stalls, ECC single-bit flips,
// egress backpressure) with every environment check on; the drain and final checks end it.

class stf_soak_cfg;
  // Scalars and per-queue ranges by randomize(); the per-queue values are drawn in
  // post_randomize (the solver gives skewed values for large arrays, and is slow)
  rand int alpha_mc;  // signed log2
  rand int alpha_lo, alpha_hi;  // unicast queues' alpha range
  rand int qmin_max;
  rand int quantum_lo;
  rand int sp_pct, ecn_pct;  // share of queues with SP, unicast queues with ECN
  rand int ll_pool_pct, hr_pool_pct;  // pools in percent of the cells
  rand int xoff_lo, xoff_hi;
  rand int lossless_count;

  // Multicast queues and alpha_mc stay at alpha >= 2: the model's copy checks and
  // multicast DT_LIMIT are exact only away from their thresholds (dv/README.rst, Limits)
  constraint c_alpha {
    alpha_mc inside {[1 : 3]};
    alpha_lo inside {[-4 : 3]};
    alpha_hi inside {[-4 : 3]};
    alpha_lo <= alpha_hi;
  }
  constraint c_queues {
    qmin_max inside {[0 : 12]};
    quantum_lo inside {[256 : 9216]};
    sp_pct inside {[0 : 10]};
    ecn_pct inside {[0 : 50]};
  }
  constraint c_pools {
    ll_pool_pct inside {[6 : 16]};
    hr_pool_pct inside {[10 : 38]};
    xoff_lo inside {[16 : 128]};
    xoff_hi inside {[16 : 128]};
    xoff_lo <= xoff_hi;
    lossless_count inside {[0 : 2]};
  }

  // drawn in post_randomize
  int alpha_q[NUM_QUEUES];
  int qmin[NUM_UC_QUEUES];
  int quantum[NUM_QUEUES];
  bit sp[NUM_QUEUES];
  bit ecn[NUM_UC_QUEUES];
  int ecn_th[NUM_UC_QUEUES];
  int xoff_th[NUM_TC];
  int tc_qmap[NUM_TC];
  bit [NUM_TC-1:0] tc_mcqmap;
  bit [NUM_TC-1:0] lossless;
  int ll_pool, hr_pool;

  function void post_randomize();
    int min_sum = 0;
    int skid = 2 * (72 + 4 + 2) + 4 + 2 * 78 + NUM_CELLS / 32;
    int ll_first;
    lossless = '0;
    while ($countones(lossless) < lossless_count) lossless[urange(0, NUM_TC - 1)] = 1'b1;
    foreach (tc_qmap[k]) tc_qmap[k] = urange(0, QUEUES_PER_PORT - 1);
    // a lossless queue carries one TC: the second lossless TC moves off the first's queue
    ll_first = -1;
    foreach (lossless[k]) begin
      if (!lossless[k]) continue;
      if (ll_first < 0) ll_first = k;
      else if (tc_qmap[k] == tc_qmap[ll_first])
        tc_qmap[k] = (tc_qmap[k] + urange(1, QUEUES_PER_PORT - 1)) % QUEUES_PER_PORT;
    end
    foreach (tc_mcqmap[k]) tc_mcqmap[k] = urange(0, 1);
    foreach (xoff_th[g]) xoff_th[g] = urange(xoff_lo, xoff_hi);
    foreach (alpha_q[i]) alpha_q[i] = (i < NUM_UC_QUEUES) ? urange(alpha_lo, alpha_hi) : urange(1, 3);
    foreach (quantum[i]) quantum[i] = urange(quantum_lo, MAX_FRAME_BYTES);
    foreach (sp[i]) sp[i] = urange(0, 99) < sp_pct;
    foreach (qmin[i]) begin
      qmin[i] = urange(0, qmin_max);
      min_sum += qmin[i];
    end
    foreach (ecn[i]) begin
      ecn[i] = urange(0, 99) < ecn_pct;
      // Queue i marks by WRED profile 1 + i mod 7: the queues of a profile share its threshold
      ecn_th[i] = (i < 7) ? urange(4, 160) : ecn_th[i%7];
    end
    ll_pool = NUM_CELLS * ll_pool_pct / 100;
    hr_pool = NUM_CELLS * hr_pool_pct / 100;
    // leave at least an eighth of the buffer to the shared pool
    if (NUM_CELLS - ll_pool - hr_pool - min_sum - skid < NUM_CELLS / 8)
      hr_pool = NUM_CELLS - ll_pool - min_sum - skid - NUM_CELLS / 8;
    if (hr_pool < 0) hr_pool = 0;
  endfunction

  function string describe();
    int n_sp = 0, n_ecn = 0;
    foreach (sp[i]) n_sp += sp[i];
    foreach (ecn[i]) n_ecn += ecn[i];
    return $sformatf(
        "LOSSLESS_TC 0x%02h, LL_POOL %0d, HR_POOL %0d, XOFF_TH %0d/%0d/%0d/%0d/%0d/%0d/%0d/%0d, ALPHA_MC 2^%0d, alpha 2^%0d..2^%0d, QMIN 0..%0d, quantum %0d..9216, %0d SP queues, %0d ECN queues, TC_QMAP %0d%0d%0d%0d%0d%0d%0d%0d, TC_MCQMAP 0x%02h",
        lossless, ll_pool, hr_pool, xoff_th[0], xoff_th[1], xoff_th[2], xoff_th[3], xoff_th[4],
        xoff_th[5], xoff_th[6], xoff_th[7], alpha_mc, alpha_lo, alpha_hi, qmin_max, quantum_lo,
        n_sp, n_ecn, tc_qmap[0], tc_qmap[1],
        tc_qmap[2], tc_qmap[3], tc_qmap[4], tc_qmap[5], tc_qmap[6], tc_qmap[7], tc_mcqmap);
  endfunction

  task write(stf_env env);
    bit [31:0] qmap = '0;
    env.csr_write('h0038, ll_pool / 8);  // LL_FLOOR first: a smaller pool must not set XOFF
    env.csr_write('h0030, ll_pool);
    env.csr_write('h0034, hr_pool);
    for (int g = 0; g < NUM_TC; g++) begin
      env.csr_write('h0040 + 4 * g, xoff_th[g]);
      env.csr_write('h0060 + 4 * g, xoff_th[g] / 2);
    end
    // Through the empty set: the reset set may share a queue under the drawn map and the
    // drawn set under the reset map, and either write would be refused
    env.csr_write('h001C, 0);
    for (int k = 0; k < NUM_TC; k++) qmap[3*k+:3] = 3'(tc_qmap[k]);
    env.csr_write('h0020, qmap);
    env.csr_write('h001C, lossless);
    if (env.model.reg_value('h001C) != 32'(lossless) || env.model.reg_value('h0020) != qmap)
      stf_status::fail($sformatf("soak configuration refused: LOSSLESS_TC 0x%02h TC_QMAP 0x%06h",
                                 lossless, qmap));
    env.csr_write('h0024, tc_mcqmap);
    env.csr_write('h0028, 4'(alpha_mc));
    for (int qq = 0; qq < NUM_QUEUES; qq++) begin
      bit uc = qq < NUM_UC_QUEUES;
      bit ecn_on = uc && ecn[qq];
      env.csr_write('h1000 + 'h10 * qq, 32'(4'(alpha_q[qq])) | (32'(sp[qq]) << 4));
      if (uc) env.csr_write('h1004 + 'h10 * qq, qmin[qq]);
      env.csr_write('h1008 + 'h10 * qq, quantum[qq]);
      if (ecn_on) begin  // marked from ecn_th up: WRED_MIN = WRED_MAX, ECN_EN
        env.wred_profile(1 + qq % 7, ecn_th[qq], ecn_th[qq], 32'h20);
        env.wred_queue(qq, 1 + qq % 7);
      end
    end
    write_feature_regs(env);
  endtask

  // Hook for shaper rates and WRED drop profiles: add their fields and constraints above
  // and write them here
  virtual task write_feature_regs(stf_env env);
  endtask
endclass

class stf_tests_soak extends stf_test_base;
  localparam int EPOCH = 2500;

  int disabled_port = -1;
  int stall_port, stall_from, stall_to;
  int ecc_at, ecc_mem;
  int hot_port;
  // event tallies for the report
  int n_pause_epochs, n_disables, n_stalls, n_ecc, n_backpressure, n_hot, n_mc;

  function new(stf_env env);
    super.new(env);
  endfunction

  virtual task run_case(string test, output bit found);
    found = 1;
    case (test)
      "soak": soak();
      default: found = 0;
    endcase
  endtask

  function int soak_size();
    int s = urange(0, 9);
    if (s < 5) return urange(64, 300);
    if (s < 8) return urange(301, 3000);
    return urange(3001, 9216);
  endfunction

  function frame_kind_e soak_kind();
    int r = urange(0, 999);
    if (r >= 100) return FK_GOOD;
    if (r < 4) return FK_BAD_KEEP;
    if (r < 7) return FK_BAD_SRC;
    if (r < 10) return FK_NO_DEST;
    return bad_kind();
  endfunction

  // One epoch's frames from every source at a random load; the disabled port (if any)
  // takes none, not even copies (replication time is not visible)
  function void epoch_traffic();
    hot_port = (urange(0, 99) < 50) ? urange(0, NUM_PORTS - 1) : -1;
    if (hot_port == disabled_port) hot_port = -1;
    if (hot_port >= 0) n_hot++;
    for (int src = 0; src < NUM_PORTS; src++) begin
      int load = urange(30, 100);
      longint budget = (longint'(EPOCH) * LINE_TOKENS * load) / (100 * BYTE_COST);
      longint bytes = 0;
      if (env.igdrv[pipe_of(src)].pending[src%PORTS_PER_PIPE].size() > 40) continue;
      set_load(src, load);
      while (bytes < budget) begin
        stf_frame f;
        int len = soak_size();
        frame_kind_e kind = soak_kind();
        if (urange(0, 99) < 8) begin
          port_map_t bm = '0;
          int n = urange(2, 4);
          while ($countones(bm) < n) begin
            int d = urange(0, NUM_PORTS - 1);
            if (d != disabled_port) bm[d] = 1'b1;
          end
          f = env.new_frame(src, lossy_tc(), bm, len, kind);
          n_mc++;
        end else begin
          int d;
          do
            d = (hot_port >= 0 && urange(0, 2) > 0) ? hot_port : urange(0, NUM_PORTS - 1);
          while (d == disabled_port);
          f = env.new_frame(src, urange(0, NUM_TC - 1), port_map_t'(1) << d, len, kind);
        end
        env.send(f, src);
        bytes += f.length() + WIRE_OVERHEAD;
      end
    end
  endfunction

  // Events of one epoch: decided at its start, run by cycle offset
  task run_epoch();
    int pause_ports[$], pause_tcs[$];
    bit backpressure;
    stall_port = -1;
    ecc_at = -1;
    // port disable: no frame to the port left at ingress, replication settled, then the
    // write; enabled again at the end of the epoch
    if (disabled_port < 0 && urange(0, 99) < 15) begin
      disabled_port = urange(0, NUM_PORTS - 1);
      for (int c = 0; c < 20000 && frame_to_port_left(disabled_port); c += 10) env.wait_cycles(10);
      env.wait_cycles(500);
      env.csr_write('h0018, ~(32'h1 << disabled_port) & ((32'h1 << NUM_PORTS) - 1));
      n_disables++;
    end
    epoch_traffic();
    if (urange(0, 99) < 50) begin
      int n = urange(1, 3);
      n_pause_epochs++;
      for (int k = 0; k < n; k++) begin
        int port = urange(0, NUM_PORTS - 1);
        int tc = urange(0, NUM_TC - 1);
        pause_ports.push_back(port);
        pause_tcs.push_back(tc);
        if (urange(0, 3) == 0) env.pause.set(port, tc, 1);  // held for the epoch
        else env.pause.toggle(port, tc, urange(2, 400));
      end
    end
    if (urange(0, 99) < 30) begin
      stall_port = urange(0, NUM_PORTS - 1);
      stall_from = urange(0, EPOCH / 2);
      stall_to = stall_from + urange(100, 1200);
      n_stalls++;
    end
    if (urange(0, 99) < 25) begin
      ecc_at  = urange(0, EPOCH - 100);
      ecc_mem = urange(0, 3);
    end
    backpressure = urange(0, 99) < 15;
    if (backpressure) begin
      n_backpressure++;
      foreach (env.egmon[p]) begin
        env.egmon[p].mode = TR_RANDOM;
        env.egmon[p].ready_pct = 80;
      end
    end
    for (int c = 0; c < EPOCH; c += 10) begin
      if (stall_port >= 0 && c == stall_from / 10 * 10) env.mac.hold_credits[stall_port] = 1;
      if (stall_port >= 0 && c == stall_to / 10 * 10) env.mac.hold_credits[stall_port] = 0;
      if (ecc_at >= 0 && c == ecc_at / 10 * 10) begin
        env.csr_write('h00A0, 32'h8000_0000 | (32'h100 << urange(0, 7)) | ecc_mem);
        n_ecc++;
      end
      env.wait_cycles(10);
    end
    if (stall_port >= 0) env.mac.hold_credits[stall_port] = 0;
    foreach (pause_ports[k]) env.pause.set(pause_ports[k], pause_tcs[k], 0);
    if (backpressure) foreach (env.egmon[p]) env.egmon[p].mode = TR_ALWAYS;
    if (disabled_port >= 0 && urange(0, 1)) begin
      env.csr_write('h0018, (32'h1 << NUM_PORTS) - 1);
      env.sb.disable_cut_port.delete();  // a later disable may cut a frame again
      disabled_port = -1;
    end
  endtask

  // Work conservation on (it leaves out paused TCs, ports short of credits and disabled
  // ports); the lag check off: pauses, credit stalls and disables break its premise
  task soak();
    stf_soak_cfg cfg = new();
    int cycles = 200000;
    longint start;
    void'($value$plusargs("SOAK_CYCLES=%d", cycles));
    cfg.srandom(stim_next());  // the solver's generator from +SEED too
    if (cfg.randomize() != 1) stf_status::fail("soak: configuration randomize() failed");
    $display("SOAK configuration: %s", cfg.describe());
    cfg.write(env);
    env.wait_cycles(500);  // QMIN and MIN_RSV settle
    env.checks.work_on = 1;
    env.max_cycles = env.sys.cycle + cycles + 400000;
    start = env.sys.cycle;
    while (env.sys.cycle - start < cycles) run_epoch();
    // everything released: the rest drains
    env.pause.reset();
    foreach (env.mac.hold_credits[i]) env.mac.hold_credits[i] = 0;
    if (disabled_port >= 0) begin
      env.csr_write('h0018, (32'h1 << NUM_PORTS) - 1);
      disabled_port = -1;
    end
    run_traffic(400000);
    env.print_drops();
    $display("SOAK %0d cycles of traffic: %0d frames delivered, %0d multicast frames sent; epochs with pauses %0d, port disables %0d, credit stalls %0d, ECC flips %0d, backpressure %0d, hot port %0d",
             env.sys.cycle - start, env.sb.frames_checked, n_mc, n_pause_epochs, n_disables,
             n_stalls, n_ecc, n_backpressure, n_hot);
    env.checks.report("soak");
    $display("SOAK pause starts %0d, worst %0d counted cycles (bound %0d)", env.pause_starts,
             env.pause_worst, env.PAUSE_BOUND);
    if (env.sb.frames_checked == 0) stf_status::soft_error("soak: no frame delivered");
    env.final_checks();
  endtask
endclass
