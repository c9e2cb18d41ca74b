// Top-level tests: multicast at its thresholds (copy checks, MC_FULL, multicast DT_LIMIT,
// copy ECN, packet release), full-rate replication; containment: a reclaim walk cut by a
// bad link word, a lossless queue cut under incast.

class stf_tests_mcx extends stf_test_base;

  function new(stf_env env);
    super.new(env);
  endfunction

  virtual task run_case(string test, output bit found);
    found = 1;
    case (test)
      "mc_overload": mc_overload();
      "mc_full_rate": mc_full_rate();
      "mc_node_limit": mc_node_limit();
      "mc_jumbo_reclaim": mc_jumbo_reclaim();
      "port_en_timing": port_en_timing();
      "reset_mid_replication": reset_mid_replication();
      "mc_walk_leak": mc_walk_leak();
      "cut_lossless_incast": cut_lossless_incast();
      "mc_cut_complete": mc_cut_complete();
      default: found = 0;
    endcase
  endtask

  // Random bitmap of ncopies ports out of dests[], the source added when with_src
  function port_map_t pick_ports(int dests[$], int ncopies, int src, bit with_src);
    port_map_t bm = '0;
    while ($countones(bm) < ncopies) begin
      int p = dests[urange(0, dests.size() - 1)];
      if (p != src) bm[p] = 1'b1;
    end
    if (with_src) bm[src] = 1'b1;
    return bm;
  endfunction

  // wide_jobs 64-byte jobs to every port pushed ahead of each busy source's queued frames
  function void wide_burst(int wide_jobs, ref int burst);
    for (int src = 0; src < NUM_PORTS; src++) begin
      int lport = src % PORTS_PER_PIPE;
      if (env.igdrv[pipe_of(src)].pending[lport].size() == 0) continue;  // the destinations
      for (int b = 0; b < wide_jobs; b++) begin
        stf_frame f = env.new_frame(src, 0, '1, 64);
        f.pipe = pipe_of(src);
        env.igdrv[pipe_of(src)].pending[lport].push_front(f);
        burst++;
      end
    end
  endfunction

  // Mixed unicast and multicast overload on four egress ports: lossy unicast at its DT
  // limit, copies refused by their queue checks, multicast frames dropped by DT_LIMIT at
  // SOP, jobs refused by the full job FIFO (MC_FULL), ECN marks on unicast and copies.
  // Drop, copy and mark counts must equal the model's exactly (every frame and copy is
  // matched at egress, every counter at the end), with enough decisions at the limits.
  task mc_overload();
    int dests[$] = '{0, 1, PORTS_PER_PIPE, PORTS_PER_PIPE + 1};
    int base = 600;
    int n_uc = 0, n_mc = 0, burst = 0;
    int marked = 0;
    int wide_jobs = 3;  // per source and burst; +MC_BURST=5 fills the job FIFO harder
    int alpha_mc_log2 = 0;  // +MC_ALPHA_MC=1: ALPHA_MC 2, fewer wide jobs dropped at SOP
    void'($value$plusargs("MC_BURST=%d", wide_jobs));
    void'($value$plusargs("MC_ALPHA_MC=%d", alpha_mc_log2));
    // SHFREE from reset cut to 600 cells by a larger HR_POOL (no lossless traffic here)
    env.csr_write('h0034, env.model.hr_pool + (env.model.reset_shfree() - base));
    env.csr_write('h0028, 32'(alpha_mc_log2) & 32'hF);  // ALPHA_MC
    foreach (dests[k]) begin
      for (int g = 0; g < 2; g++) begin
        int uq = env.model.uc_queue(dests[k], g == 0 ? 0 : 7);
        int mq = env.model.mc_queue(dests[k], g == 0 ? 0 : 7);
        // ECN on every second queue (WRED_MIN = WRED_MAX = threshold, ECN_EN: marked from
        // the threshold up); multicast queues at alpha 1/4 (pipe 0), 1/16 (pipe 1)
        env.csr_write('h1000 + 'h10 * mq, (k >= 2) ? 32'hC : 32'hE);
        if (k % 2 == 0) ecn_profile(uq, 24);
        else ecn_profile(mq, 40);
      end
    end
    env.wait_cycles(50);
    // Every port but the destinations at line rate: 3:1 onto the destinations before
    // copies; TC 0 and 7 only (lossy, unicast queues 0 and TC_QMAP[7], multicast 0 and 1)
    for (int src = 0; src < NUM_PORTS; src++) begin
      bit is_dest = 0;
      foreach (dests[k]) if (dests[k] == src) is_dest = 1;
      if (is_dest) continue;
      set_load(src, 100);
      for (int n = 0; n < 110; n++) begin
        int tc = urange(0, 1) ? 0 : 7;
        int len = urange(64, 1200);
        if (urange(0, 1)) begin
          env.send(env.new_frame(src, tc, port_map_t'(1) << dests[urange(0, 3)], len), src);
          n_uc++;
        end else begin
          env.send(env.new_frame(src, tc, pick_ports(dests, urange(2, 3), src, urange(0, 9) == 0), len),
                   src);
          n_mc++;
        end
      end
    end
    // Bursts of wide one-cell jobs from every source at once, ahead of its queued frames:
    // 16-port jobs take 8 cycles each, the job FIFO fills (MC_FULL). The first goes before
    // any frame, with the shared pool empty, so that it is admitted at SOP on every seed;
    // then one every 1,500 cycles, admitted or not as the pool stands.
    wide_burst(wide_jobs, burst);
    fork
      while (env.drivers_busy()) begin
        env.wait_cycles(1500);
        wide_burst(wide_jobs, burst);
      end
    join_none
    if ($test$plusargs("MC_DIAG")) stf_status::expect_errors = 1;  // list every mismatch
    if ($test$plusargs("MC_DIAG"))
      fork
        while (env.drivers_busy()) begin  // stops before the final register reads
          int full_reg, cpy_reg, dt_reg;
          read_reg('h3200 + 4 * DR_MC_FULL, full_reg);
          read_reg('h3358, cpy_reg);
          read_reg('h3200 + 4 * DR_DT_LIMIT, dt_reg);
          $display("DIAG %0d MC_FULL %0d model %0d, CPY_DROP %0d model %0d, DT_LIMIT %0d model %0d", env.sys.cycle,
                   full_reg, env.model.drop_cnt[DR_MC_FULL], cpy_reg, env.model.cpy_drop, dt_reg,
                   env.model.drop_cnt[DR_DT_LIMIT]);
          env.wait_cycles(20);
        end
      join_none
    run_traffic();
    env.print_drops();
    for (int i = 0; i < env.sb.ecn_marks.size(); i++) marked += env.sb.ecn_marks[i];
    $display("MC_OVERLOAD %0d unicast, %0d multicast, %0d wide one-cell jobs; DT_LIMIT %0d (multicast %0d), CPY_DROP %0d, MC_FULL %0d (job FIFO %0d, packet table %0d), NO_CELL %0d",
             n_uc, n_mc, burst, env.model.drop_cnt[DR_DT_LIMIT], env.model.mc_dt_drops,
             env.model.cpy_drop, env.model.drop_cnt[DR_MC_FULL], env.model.mc_full_job,
             env.model.mc_full_pkt, env.model.drop_cnt[DR_NO_CELL]);
    $display("MC_OVERLOAD ECN marks: %0d unicast, %0d copies (model), %0d frames marked at egress; %0d copy checks at a limit, %0d unicast SOP decisions near a packet release",
             env.model.ecn_marks_uc, env.model.ecn_marks_mc, marked, env.model.copy_close_calls,
             env.model.release_close_calls);
    if (env.model.drop_cnt[DR_DT_LIMIT] - env.model.mc_dt_drops == 0)
      stf_status::soft_error("no unicast DT_LIMIT drop");
    if (env.model.mc_dt_drops == 0) stf_status::soft_error("no multicast DT_LIMIT drop");
    if (env.model.cpy_drop == 0) stf_status::soft_error("no copy refused");
    if (env.model.mc_full_job == 0) stf_status::soft_error("no MC_FULL by the job FIFO");
    if (env.model.ecn_marks_uc == 0 || env.model.ecn_marks_mc == 0)
      stf_status::soft_error("no ECN mark on unicast or on copies");
    if (env.model.copy_close_calls < 20)
      stf_status::soft_error($sformatf("only %0d copy checks at a limit", env.model.copy_close_calls));
    env.final_checks();
  endtask

  // 64-byte multicast storm from every port of both pipes to wide bitmaps: replication
  // offers two copies a cycle against 16 egress ports at 25 Gb/s, so the multicast queues
  // sit at their copy-node limit (C[q] against alpha x free nodes). Every copy test there
  // must match the model (copy-test lags of the interface specification); the limit must
  // refuse copies in every 1,000-cycle window for +MC_HOLD= cycles (default 20,000).
  task mc_node_limit();
    int hold = 20000;
    int window = 1000;
    int run = 0, best_run = 0;
    int last_refused = 0;
    int frames;
    void'($value$plusargs("MC_HOLD=%d", hold));
    // TC 0 multicast queues at alpha 1 on even ports, 1/2 on odd ones
    for (int p = 0; p < NUM_PORTS; p++)
      env.csr_write('h1000 + 'h10 * env.model.mc_queue(p, 0), (p % 2) ? 32'hF : 32'h0);
    env.wait_cycles(50);
    // a 64-byte frame takes 11.4 cycles at 25 Gb/s; 10,000 cycles more to fill the queues
    frames = ((hold + 10000) * 10) / 114;
    for (int src = 0; src < NUM_PORTS; src++) begin
      int others[$];
      for (int p = 0; p < NUM_PORTS; p++) if (p != src) others.push_back(p);
      set_load(src, 100);
      for (int n = 0; n < frames; n++) begin
        port_map_t bm = pick_ports(others, urange(NUM_PORTS / 2, NUM_PORTS - 1), src, urange(0, 9) == 0);
        env.send(env.new_frame(src, 0, bm, 64), src);
      end
    end
    while (env.drivers_busy()) begin
      env.wait_cycles(window);
      if (env.model.mc_node_refused > last_refused) run++;
      else run = 0;
      if (run > best_run) best_run = run;
      last_refused = env.model.mc_node_refused;
    end
    run_traffic();
    env.print_drops();
    $display("MC_NODE_LIMIT %0d frames a port: %0d copies planned, CPY_DROP %0d, %0d by the node test (adm %0d .. %0d), longest run at the limit %0d windows of %0d cycles, MC_FULL %0d, %0d copy checks at a limit",
             frames, env.model.copies_planned, env.model.cpy_drop, env.model.mc_node_refused,
             env.model.mc_node_refused_first, env.model.mc_node_refused_last, best_run, window,
             env.model.drop_cnt[DR_MC_FULL], env.model.copy_close_calls);
    if (best_run * window < hold)
      stf_status::soft_error($sformatf("copy-node limit held %0d cycles, short of %0d", best_run * window, hold));
    env.final_checks();
  endtask

  // Jumbo multicast released in step: sources k and k + NUM_PORTS / 2 both send to ports
  // k + 1 and k + 1 + NUM_PORTS / 2, so each port pair holds the same packets in the same
  // order. Copies wait behind an egress pause of their TC on every port; the pause clears
  // on all ports at once and NUM_PORTS / 2 packets end together every frame time, their
  // releases pushing RECLAIM past RECLAIM_ALLOW. The excess comes out of SHFREE
  // (interface specification, Accounting): each SHFREE read lies within the model's bounds
  // (its reclaim excess bounds), and below SHFREE without the excess at least once; an
  // admission test the bounds leave open takes the block's outcome. +MC_RECLAIM_SQUEEZE=1
  // raises one queue's QMIN once the packets are queued, so that SHFREE is 16 plus the
  // walker's frees while the excess lasts, and sends unicast and two-copy multicast from
  // the pause's end: their admission tests then depend on the excess.
  task mc_jumbo_reclaim();
    int half = NUM_PORTS / 2;
    int tc = lossy_tc();
    int per_src;
    int reads = 0, below = 0, peak = 0;
    int sh_model[$], sh_low[$], sh_base[$];
    longint sh_cycle[$];
    int squeeze = 0;
    bit sampling = 1;
    // the queued packets well inside SHFREE: no admission test near its limit
    per_src = env.model.reset_shfree() / (4 * 72 * NUM_PORTS);
    if (per_src < 1) per_src = 1;
    if (per_src > 4) per_src = 4;
    void'($value$plusargs("MC_RECLAIM_SQUEEZE=%d", squeeze));
    for (int p = 0; p < NUM_PORTS; p++) pause_tc_on(p, tc);
    env.wait_cycles(20);
    for (int src = 0; src < NUM_PORTS; src++) begin
      int k = src % half;
      port_map_t bm = (port_map_t'(1) << ((k + 1) % half)) | (port_map_t'(1) << ((k + 1) % half + half));
      set_load(src, 100);
      for (int n = 0; n < per_src; n++) env.send(env.new_frame(src, tc, bm, 9216), src);
    end
    while (env.drivers_busy()) env.wait_cycles(10);
    env.wait_cycles(200);  // every copy queued
    if (squeeze) begin
      // MIN space counts whether used or not: SHFREE base at 16 - RECLAIM_ALLOW, so that
      // the releases bring SHFREE to 16 plus the walker's frees while RECLAIM passes it
      int qq = NUM_UC_QUEUES - 1;
      int take = env.model.shfree_base() + env.model.RECLAIM_ALLOW - 16;
      env.csr_write('h1004 + 'h10 * qq, env.model.qmin[qq] + take);
      env.wait_cycles(100);
      $display("MC_JUMBO_RECLAIM squeeze: QMIN[%0d] %0d, SHFREE base %0d", qq, env.model.qmin[qq],
               env.model.shfree_base());
    end
    // the model's SHFREE by cycle, for the reads below
    fork
      while (sampling) begin
        sh_model.push_back(env.model.shfree());
        sh_low.push_back(env.model.shfree_low());
        sh_base.push_back(env.model.clamp0(env.model.shfree_base()));
        sh_cycle.push_back(env.sys.cycle);
        if (sh_model.size() > 64) begin
          void'(sh_model.pop_front());
          void'(sh_low.pop_front());
          void'(sh_base.pop_front());
          void'(sh_cycle.pop_front());
        end
        env.wait_cycles(1);
      end
    join_none
    env.wait_cycles(70);
    for (int p = 0; p < NUM_PORTS; p++) env.pause.set(p, tc, 0);
    if (squeeze)
      for (int src = 0; src < NUM_PORTS; src++) begin
        port_map_t bm = (port_map_t'(1) << ((src + 2) % NUM_PORTS)) | (port_map_t'(1) << ((src + 3) % NUM_PORTS));
        set_load(src, 40);
        for (int n = 0; n < 40; n++) begin
          if (n % 4 == 3) env.send(env.new_frame(src, tc, bm, urange(64, 256)), src);
          else env.send(env.new_frame(src, tc, port_map_t'(1) << ((src + 1) % NUM_PORTS), urange(64, 600)), src);
        end
      end
    while (env.model.queued_frames > 0 && reads < 4000) begin
      int sh_reg, rc_reg;
      longint from = env.sys.cycle - 8;
      int lo = NUM_CELLS, hi = 0, base_lo = NUM_CELLS;
      bit [31:0] v;
      bit err;
      read_reg('h0080, sh_reg);
      foreach (sh_model[i]) if (sh_cycle[i] >= from) begin
        if (sh_low[i] < lo) lo = sh_low[i];
        if (sh_model[i] > hi) hi = sh_model[i];
        if (sh_base[i] < base_lo) base_lo = sh_base[i];
      end
      env.csr_read('h009C, v, err);
      if (int'(v[31:16]) > peak) peak = v[31:16];
      reads++;
      if (sh_reg < base_lo) below++;
      if (sh_reg > hi || sh_reg < lo)
        stf_status::soft_error($sformatf("SHFREE read %0d outside the model's %0d .. %0d (RECLAIM peak %0d)",
                                         sh_reg, lo, hi, peak));
    end
    sampling = 0;
    run_traffic();
    env.print_drops();
    $display("MC_JUMBO_RECLAIM %0d jumbo packets from each source, TC %0d: %0d SHFREE reads, %0d below SHFREE without the excess, RECLAIM peak %0d (RECLAIM_ALLOW %0d); %0d copy and SOP tests with an excess possible, %0d left open",
             per_src, tc, reads, below, peak, env.model.RECLAIM_ALLOW, env.model.rc_tests_ex, env.model.rc_open);
    if (peak <= env.model.RECLAIM_ALLOW)
      stf_status::soft_error($sformatf("RECLAIM peak %0d within RECLAIM_ALLOW %0d: the excess was not reached",
                                       peak, env.model.RECLAIM_ALLOW));
    else if (below == 0) stf_status::soft_error("no SHFREE read showed the reclaim excess");
    if (squeeze) begin
      if (env.model.rc_tests_ex == 0) stf_status::soft_error("no admission test while an excess was possible");
    end else begin
      if (drops_other_than(DR_NONE) != 0 || env.model.cpy_drop != 0)
        stf_status::soft_error("a frame or copy dropped");
      if (env.model.copies_planned != 2 * per_src * NUM_PORTS)
        stf_status::soft_error($sformatf("%0d copies planned, not %0d", env.model.copies_planned,
                                         2 * per_src * NUM_PORTS));
    end
    env.final_checks();
  endtask

  // PORT_EN of one port cleared and set again 300 times while unicast and short multicast
  // jobs (every bitmap holds the port) keep its SOP decisions and copy tests going, the
  // port loaded 75 % so that no copy test nears a node or entry limit: each decision as
  // the model has it (interface specification, Egress: PORT_EN write: SOP decisions from
  // first beats at w, copy tests from w + 2). The run must hold copy tests of a changed
  // port at w + 1 and w + 2 and unicast first beats at w - 1 and w: each write is aimed
  // from the model's replication schedule so that the port's next copy test falls at w + 1
  // or w + 2 (in turn), the lead from the call to w taken from the writes before.
  task port_en_timing();
    int target = urange(0, NUM_PORTS - 1);
    int others[$];
    int writes = 300;
    int load = 75 / (NUM_PORTS - 1) + 1;  // the port loaded about 75 % by all the others
    int frames = (60000 * load) / 3600 + 10;  // about 36 cycles a frame at line rate
    bit [NUM_PORTS-1:0] all_on = '1;
    longint lead = 3;  // adm cycles from the write's call to its w
    int aimed = 0, landed = 0;
    for (int p = 0; p < NUM_PORTS; p++) if (p != target) others.push_back(p);
    for (int src = 0; src < NUM_PORTS; src++) begin
      set_load(src, load);
      for (int n = 0; n < frames; n++) begin
        if (src != target && urange(0, 1) == 0) begin
          env.send(env.new_frame(src, lossy_tc(), port_map_t'(1) << target, urange(64, 600)), src);
        end else begin
          port_map_t bm = pick_ports(others, urange(1, 3), src, 0);
          bm[target] = 1'b1;
          env.send(env.new_frame(src, lossy_tc(), bm, urange(64, 256)), src);
        end
      end
    end
    env.wait_cycles(1000);
    for (int k = 0; k < writes && env.drivers_busy(); k++) begin
      bit [NUM_PORTS-1:0] en = all_on;
      int aim = 1 + ((k >> 1) & 1);  // copy test aimed at w + 1 or w + 2
      longint at = -1, called;
      int seen = env.model.pe_copy_old + env.model.pe_copy_new;
      en[target] = k[0];  // cleared on even writes, set on odd ones
      for (int c = 0; c < 400; c++) begin
        at = env.model.next_copy_test(target);
        if (at >= 0 && at - aim - lead == env.model.adm_cycle) break;
        env.wait_cycles(1);
      end
      called = env.model.adm_cycle;
      env.csr_write('h0018, 32'(en));
      if (at >= 0 && at - aim - lead == called) begin
        aimed++;
        lead = env.model.port_en_w - called;  // the APB may have been busy: follow it
      end
      if (k[0]) env.sb.disable_cut_port.delete();  // the next disable may cut a frame again
      env.wait_cycles(4);
      if (env.model.pe_copy_old + env.model.pe_copy_new > seen) landed++;
      env.wait_cycles(urange(100, 300));
    end
    env.csr_write('h0018, 32'(all_on));
    env.sb.disable_cut_port.delete();
    run_traffic();
    env.print_drops();
    $display("PORT_EN_TIMING port %0d, %0d writes (%0d aimed at a copy test, %0d with one at w + 1 or w + 2): copy tests at w + 1 %0d, at w + 2 %0d; unicast first beats at w - 1 %0d, at w %0d; SUP_DIS %0d, DRAIN_DISABLED %0d",
             target, writes, aimed, landed, env.model.pe_copy_old, env.model.pe_copy_new, env.model.pe_sop_old,
             env.model.pe_sop_new, env.model.sup_dis, env.model.drop_cnt[DR_DRAIN_DISABLED]);
    if (env.model.pe_copy_old == 0 || env.model.pe_copy_new == 0 || env.model.pe_sop_old == 0 ||
        env.model.pe_sop_new == 0)
      stf_status::soft_error("a PORT_EN edge case (copy test at w + 1, w + 2, first beat at w - 1, w) did not occur");
    env.final_checks();
  endtask

  // Reset while a wide multicast job is replicating and copies leave at egress; then a
  // second phase of unicast and multicast, checked in full: every frame and copy, the
  // counters, audit and every cell free after the drain (final checks).
  task reset_mid_replication();
    int waited = 0;
    int held;
    int checked0;
    for (int src = 0; src < NUM_PORTS; src++) begin
      int others[$];
      for (int p = 0; p < NUM_PORTS; p++) if (p != src) others.push_back(p);
      set_load(src, 70);
      for (int n = 0; n < 300; n++)
        env.send(env.new_frame(src, lossy_tc(), pick_ports(others, urange(NUM_PORTS / 2, NUM_PORTS - 1), src, 0),
                               urange(64, 1500)), src);
    end
    env.wait_cycles(2000 + urange(0, 1000));
    // a job between its first and last pair, copies queued and delivered already
    while (!(env.model.mc_jobs.size() > 1 && env.model.mc_next_port > 0 && env.model.mc_nodes_held > NUM_PORTS &&
             env.sb.frames_checked > 0) && waited < 5000) begin
      env.wait_cycles(1);
      waited++;
    end
    held = env.model.mc_nodes_held;
    $display("reset at cycle %0d: %0d jobs waiting, next bitmap port %0d, %0d copies queued, %0d delivered",
             env.sys.cycle, env.model.mc_jobs.size(), env.model.mc_next_port, held, env.sb.frames_checked);
    if (waited >= 5000) stf_status::soft_error("no replication with copies in flight to reset in");
    env.reset_dut(urange(1, 20));
    env.sb.reset();
    // the first phase's frames not started are dropped (the frame in progress ends whole)
    foreach (env.igdrv[p]) foreach (env.igdrv[p].pending[i]) env.igdrv[p].pending[i].delete();
    checked0 = env.sb.frames_checked;
    env.wait_cycles(200);
    for (int src = 0; src < NUM_PORTS; src++) begin
      int others[$];
      for (int p = 0; p < NUM_PORTS; p++) if (p != src) others.push_back(p);
      // no egress port oversubscribed for long: no copy test near a node or entry limit
      set_load(src, 25);
      for (int n = 0; n < 150; n++) begin
        if (urange(0, 1))
          env.send(env.new_frame(src, lossy_tc(), port_map_t'(1) << others[urange(0, NUM_PORTS - 2)], urange(64, 3000)),
                   src);
        else
          env.send(env.new_frame(src, lossy_tc(), pick_ports(others, urange(2, NUM_PORTS / 2), src, urange(0, 9) == 0),
                                 urange(64, 1500)), src);
      end
    end
    run_traffic();
    env.print_drops();
    $display("RESET_MID_REPLICATION second phase: %0d copies planned, %0d frames checked", env.model.copies_planned,
             env.sb.frames_checked - checked0);
    if (env.model.copies_planned == 0 || env.sb.frames_checked == checked0)
      stf_status::soft_error("second phase delivered nothing");
    env.final_checks();
  endtask

  // The former "ECN enable, ECN_TH = th" as a WRED and ECN profile (one of profiles
  // 1 ... 7, shared by the queues given the same threshold)
  task ecn_profile(int qq, int th);
    int p = 1 + th % 7;
    env.wred_profile(p, th, th, 32'h20);
    env.wred_queue(qq, p);
  endtask

  // Every frame to two ports, so that two copies a cycle leave replication at line rate
  // on all egress ports: no drop, every copy delivered, RECLAIM within its allowance
  task mc_full_rate();
    int order[NUM_PORTS];
    int shift1 = urange(1, NUM_PORTS - 1);
    int shift2;
    int sent = 0;
    int peak_u = 0;
    int reclaim;
    int phase_len[2] = '{64, 129};
    do shift2 = urange(1, NUM_PORTS - 1); while (shift2 == shift1);
    foreach (order[i]) order[i] = i;
    shuffle(order);
    // port order[k] sends to order[k + shift1] and order[k + shift2]: each egress port
    // takes two streams at half line rate
    // no burst credit from the idle time before: each source starts empty and may run
    // ahead of its rate by one frame only (both pipes at once can give two jobs a cycle,
    // which is over the replicator's stated rate)
    foreach (env.igdrv[p]) begin
      env.igdrv[p].token_cap = 2 * (64 + WIRE_OVERHEAD) * BYTE_COST;
      // starts spread over two frame times: sixteen first frames at once would be two
      // jobs a cycle for eight cycles
      foreach (env.igdrv[p].tokens[i]) env.igdrv[p].tokens[i] = -urange(0, 2 * (129 + WIRE_OVERHEAD) * BYTE_COST);
    end
    foreach (phase_len[ph]) begin
      for (int k = 0; k < NUM_PORTS; k++) begin
        int src = order[k];
        port_map_t bm = (port_map_t'(1) << order[(k+shift1)%NUM_PORTS]) |
            (port_map_t'(1) << order[(k+shift2)%NUM_PORTS]);
        longint budget = (longint'(12000) * LINE_TOKENS / 2) / BYTE_COST;
        longint bytes = 0;
        set_load(src, 50);
        while (bytes < budget) begin
          env.send(env.new_frame(src, lossy_tc(), bm, phase_len[ph]), src);
          bytes += phase_len[ph] + WIRE_OVERHEAD;
          sent++;
        end
      end
      while (env.drivers_busy()) begin
        for (int qq = NUM_UC_QUEUES; qq < NUM_QUEUES; qq++) if (env.model.u[qq] > peak_u) peak_u = env.model.u[qq];
        env.wait_cycles(10);
      end
    end
    run_traffic();
    env.print_drops();
    env.sb.print_throughput("mc_full_rate");
    begin
      bit [31:0] v;
      bit err;
      env.csr_read('h009C, v, err);
      reclaim = v[31:16];
    end
    $display("MC_FULL_RATE %0d frames of 64 and 129 bytes, each to two ports: %0d copies planned, %0d delivered; peak U of a multicast queue %0d cells; RECLAIM peak %0d (RECLAIM_ALLOW %0d)",
             sent, env.model.copies_planned, env.sb.frames_checked, peak_u, reclaim,
             env.model.RECLAIM_ALLOW);
    if (drops_other_than(DR_NONE) != 0 || env.model.cpy_drop != 0)
      stf_status::soft_error("admissible multicast dropped");
    if (env.model.copies_planned != 2 * sent || env.sb.frames_checked != 2 * sent)
      stf_status::soft_error($sformatf("%0d copies planned, %0d delivered, %0d expected",
                                       env.model.copies_planned, env.sb.frames_checked, 2 * sent));
    // at line rate a queue holds a few frames; a backlog that grows means copies fall behind
    if (peak_u > 64)
      stf_status::soft_error($sformatf("multicast queue backlog reached %0d cells", peak_u));
    env.final_checks();
  endtask

  // Double-bit flip in the link word of a multicast packet's first cell, armed with the
  // block idle: both copies end at that cell with err, the packet is released whole, the
  // reclaim walk stops there and the other cells are reported to LEAKED; audit reports it
  task mc_walk_leak();
    bit [31:0] v;
    bit err;
    int uncorr;
    int leak;
    stf_frame f;
    port_map_t bm = (port_map_t'(1) << 1) | (port_map_t'(1) << (PORTS_PER_PIPE + 2));
    env.csr_write('h0014, 32'h2);  // IRQ_ENABLE: uncorrectable
    // multicast and unicast first, so the walker and the link words have been used
    for (int n = 0; n < 10; n++) env.send(env.new_frame(0, 0, bm, urange(64, 3000)), 0);
    ecc_traffic(30);
    run_traffic();
    env.sb.cuts_allowed = 2;
    env.csr_write('h00A0, 32'h8000_0300);  // link memory, code word bits 0 and 1
    f = env.new_frame(0, 0, bm, urange(8 * 128 + 1, 20 * 128));
    env.send(f, 0);
    run_traffic();
    env.print_drops();
    $display("MC_WALK_LEAK packet id %0d of %0d cells: %0d copies cut, the last after %0d beats",
             f.id, f.nbeats(), env.sb.cuts_seen, env.sb.cut_sent);
    if (env.sb.cuts_seen != 2)
      stf_status::fail($sformatf("%0d copies cut, expected 2", env.sb.cuts_seen));
    if (env.sb.cut_sent != 1)
      stf_status::soft_error($sformatf("copy cut after %0d beats, expected 1 (first cell's link)",
                                       env.sb.cut_sent));
    // the walk frees the first cell and stops at its link: the rest leaks
    leak = f.nbeats() - 1;
    for (int c = 0; c < 100; c++) begin
      env.csr_read('h0098, v, err);
      if (v[15:0] == 16'(leak)) break;
      env.wait_cycles(100);
    end
    env.csr_read('h3304, v, err);
    uncorr = v;
    env.csr_read('h0010, v, err);
    $display("MC_WALK_LEAK ECC_UNCORR[link] %0d, IRQ_STATUS 0x%02h", uncorr, v);
    if (!v[1]) stf_status::soft_error($sformatf("IRQ_STATUS 0x%02h: uncorrectable bit clear", v));
    if (env.sys.irq !== 1'b1) stf_status::soft_error("o_irq low with IRQ_STATUS[1] enabled");
    // the word is read by each copy and by the walker, and each detecting read counts
    // (Error containment)
    if (uncorr != 3)
      stf_status::soft_error($sformatf("ECC_UNCORR[link] %0d, expected 3 detections", uncorr));
    env.expect_uncorr[0] = uncorr;
    env.expect_leak = leak;
    env.model.leaked = leak;
    env.audit_unchecked = 1;
    env.csr_read('h334C, v, err);
    $display("MC_WALK_LEAK AUDIT_ERR %0d", v);
    // A leak that LEAKED counts is not an audit mismatch (Error containment): at most one
    if (v > 1) stf_status::soft_error("the audit reported a leak that LEAKED counts more than once");
    env.final_checks();
  endtask

  // Double-bit flip in a NEXT (or, +CUT_MEM=2, INFO) word of a paused lossless queue that
  // holds an incast with headroom in use: the queue is cut when read, P and HR of every
  // source released exactly (no PG left in XOFF), the other lossless queue's frames all
  // delivered, its cells LEAKED. The model is told what the cut took, as in cut_leak.
  task cut_lossless_incast();
    int target = 1;
    int tc = 3;
    int other_tc = 4;
    int qq = env.model.uc_queue(target, tc);
    int srcs[$];
    int mem = 1;
    int ll_other = 0;
    int lost = 0, model_lost, v, out_seen;
    longint quiet_since;
    stf_frame sent_q[$];
    void'($value$plusargs("CUT_MEM=%d", mem));
    for (int p = 2; p < NUM_PORTS - 1 && srcs.size() < 6; p++) srcs.push_back(p);
    pause_tc_on(target, tc);
    // Three frames a source first, so the queue has a tail; then the injector is armed and
    // the incast goes on: its first enqueue writes the bad word, so every later frame of
    // the queue (XOFF at 128 cells a source, the rest in HEADROOM) is lost to the cut.
    // All of it is sent before the peer stops (850 cycles after XOFF).
    foreach (srcs[k]) begin
      set_load(srcs[k], 100);
      for (int n = 0; n < 3; n++) begin
        stf_frame f = env.new_frame(srcs[k], tc, port_map_t'(1) << target, urange(1000, 3000));
        env.send(f, srcs[k]);
        sent_q.push_back(f);
      end
    end
    wait_sent(300);
    env.csr_write('h0014, 32'h40);  // IRQ_ENABLE: queue cut
    env.csr_write('h00A0, 32'h8000_0300 | mem);
    env.wait_cycles(20);
    foreach (srcs[k]) begin
      int cells = 0;
      foreach (sent_q[i]) if (sent_q[i].sb.src == srcs[k]) cells += sent_q[i].nbeats();
      while (cells < 150) begin
        stf_frame f = env.new_frame(srcs[k], tc, port_map_t'(1) << target, urange(1000, 3000));
        env.send(f, srcs[k]);
        sent_q.push_back(f);
        cells += f.nbeats();
      end
      // then frames of the other lossless queue of the port, not paused
      for (int n = 0; n < 4; n++) begin
        env.send(env.new_frame(srcs[k], other_tc, port_map_t'(1) << target, urange(200, 1500)), srcs[k]);
        ll_other++;
      end
    end
    wait_sent(300);
    read_reg('h008C, v);
    $display("CUT_LOSSLESS queue %0d holds %0d frames, %0d cells; HR_USED %0d (model %0d)", qq,
             env.model.q[qq].size(), env.model.u[qq], v, env.model.hr_used);
    if (env.model.hr_used == 0) stf_status::fail("the incast used no headroom before the cut");
    foreach (srcs[k]) if (!env.model.xoff[srcs[k]][tc])
      stf_status::fail($sformatf("source %0d not in XOFF before the cut", srcs[k]));
    wait_sent(300);
    if (drops_other_than(DR_NONE) != 0) stf_status::fail("frames dropped before the cut");
    // the block releases the cut queue's P and HR when it finds the bad word; the model is
    // told once the queue has gone quiet
    env.check_xoff = 0;
    env.pause.set(target, tc, 0);
    for (int c = 0; c < 40000; c += 20) begin
      read_reg('h3360, v);
      if (v != 0) break;
      env.wait_cycles(20);
    end
    if (v != 1) stf_status::fail($sformatf("Q_CUT %0d after the queue was read", v));
    out_seen = env.sb.frames_out_tc[target][tc];
    quiet_since = env.sys.cycle;
    while (env.sys.cycle - quiet_since < 3000) begin
      if (env.sb.frames_out_tc[target][tc] != out_seen || env.monitors_busy()) begin
        out_seen = env.sb.frames_out_tc[target][tc];
        quiet_since = env.sys.cycle;
      end
      env.wait_cycles(10);
    end
    foreach (sent_q[i]) if (!env.sb.delivered.exists(sent_q[i].id)) lost += sent_q[i].cells_stored();
    model_lost = env.model.cut_queue(qq);
    env.model.leaked = lost;
    env.expect_leak = lost;
    env.expect_uncorr[mem] = 1;
    env.audit_unchecked = 1;
    env.wait_cycles(30);
    env.check_xoff = 1;
    $display("CUT_LOSSLESS %0d of %0d frames delivered, %0d cells lost (model queue held %0d); other lossless queue %0d of %0d",
             env.sb.frames_out_tc[target][tc], sent_q.size(), lost, model_lost,
             env.sb.frames_out_tc[target][other_tc], ll_other);
    if (lost == 0) stf_status::soft_error("no frame lost to the cut");
    if (model_lost != lost)
      stf_status::soft_error($sformatf("model's queue held %0d cells, %0d never arrived", model_lost, lost));
    for (int i = 0; i < NUM_PORTS; i++)
    for (int g = 0; g < NUM_TC; g++)
    if (env.model.xoff[i][g] || env.port_vif.pfc_xoff[i][g] !== 1'b0)
      stf_status::soft_error($sformatf("PG %0d/%0d in XOFF after the cut (model %0d, o_pfc_xoff %0d)",
                                       i, g, env.model.xoff[i][g], env.port_vif.pfc_xoff[i][g]));
    read_reg('h008C, v);
    if (v != env.model.hr_used || v != 0)
      stf_status::soft_error($sformatf("HR_USED %0d after the cut, model %0d", v, env.model.hr_used));
    read_reg('h0098, v);
    if (v != lost) stf_status::soft_error($sformatf("LEAKED %0d, cells lost %0d", v, lost));
    read_reg('h0010, v);
    if (!v[6]) stf_status::soft_error($sformatf("IRQ_STATUS 0x%02h: queue cut bit clear", v));
    run_traffic();
    env.print_drops();
    if (env.sb.frames_out_tc[target][other_tc] != ll_other)
      stf_status::soft_error($sformatf("other lossless queue delivered %0d of %0d frames",
                                       env.sb.frames_out_tc[target][other_tc], ll_other));
    env.final_checks();
  endtask
  // Double-bit flip in a NEXT (or, +CUT_MEM=2, INFO) word of a paused port's multicast
  // queue behind two copies: the queue is cut when read and its later copies are lost,
  // while the same packets' copies to another port are sent. Each packet with a lost copy
  // completes: SHARED, MC_USED and P released, its cells reclaimed or counted in LEAKED
  // (FREE_CELLS + LEAKED = cells once the walker is done)
  task mc_cut_complete();
    int port_x = 1;
    int port_y = PORTS_PER_PIPE + 2;
    int src = 3;
    int tc = 0;
    int qq = env.model.mc_queue(port_x, tc);
    port_map_t bm = (port_map_t'(1) << port_x) | (port_map_t'(1) << port_y);
    int mem = 1;
    stf_frame sent_q[$];
    int lost_cells = 0, lost_copies, model_lost, v, out_seen;
    int mc_used, shared_used, free_cells, leaked, p_cells;
    longint quiet_since;
    void'($value$plusargs("CUT_MEM=%d", mem));
    for (int g = 0; g < NUM_TC; g++) pause_tc_on(port_x, g);
    for (int n = 0; n < 6; n++) begin
      // the injector is armed after the first two are queued: the next word written is
      // the second copy's NEXT (or the third copy's INFO)
      if (n == 2) begin
        wait_sent(300);
        if (env.model.q[qq].size() != 2) stf_status::fail("the first two copies are not queued");
        env.csr_write('h0014, 32'h40);  // IRQ_ENABLE: queue cut
        env.csr_write('h00A0, 32'h8000_8100 | mem);  // code word bits 0 and 7
        env.wait_cycles(20);
      end
      sent_q.push_back(env.new_frame(src, tc, bm, urange(64, 256)));
      env.send(sent_q[n], src);
    end
    wait_sent(300);
    if (drops_other_than(DR_NONE) != 0 || env.model.cpy_drop != 0)
      stf_status::fail("frames or copies refused before the cut");
    if (env.model.q[qq].size() != 6) stf_status::fail("not every copy to the paused port is queued");
    for (int g = 0; g < NUM_TC; g++) env.pause.set(port_x, g, 0);
    for (int c = 0; c < 20000; c += 20) begin
      read_reg('h3360, v);
      if (v != 0) break;
      env.wait_cycles(20);
    end
    if (v != 1) stf_status::fail($sformatf("Q_CUT %0d after the queue was read", v));
    out_seen = env.sb.frames_out[port_x];
    quiet_since = env.sys.cycle;
    while (env.sys.cycle - quiet_since < 1500) begin
      if (env.sb.frames_out[port_x] != out_seen || env.monitors_busy()) begin
        out_seen = env.sb.frames_out[port_x];
        quiet_since = env.sys.cycle;
      end
      env.wait_cycles(10);
    end
    // copies leave in queue order: the ones after the last sent are lost
    lost_copies = sent_q.size() - env.sb.frames_out[port_x];
    for (int i = env.sb.frames_out[port_x]; i < sent_q.size(); i++) lost_cells += sent_q[i].cells_stored();
    if (env.sb.frames_out[port_y] != sent_q.size())
      stf_status::soft_error($sformatf("port %0d sent %0d of %0d copies", port_y, env.sb.frames_out[port_y],
                                       sent_q.size()));
    model_lost = env.model.cut_queue(qq);
    env.model.leaked -= model_lost;  // LEAKED is taken from the block below
    env.expect_uncorr[mem] = 1;
    env.audit_unchecked = 1;
    $display("MC_CUT_COMPLETE %0d of %0d copies to port %0d lost, their packets %0d cells (model queue held %0d)",
             lost_copies, sent_q.size(), port_x, lost_cells, model_lost);
    if (lost_copies == 0) stf_status::fail("no copy lost to the cut");
    if (model_lost != lost_cells)
      stf_status::soft_error($sformatf("model's queue held %0d cells, the lost copies' packets %0d",
                                       model_lost, lost_cells));
    run_traffic();
    // the walker's last frees long done; read twice: released once, and it stays so
    for (int k = 0; k < 2; k++) begin
      env.wait_cycles((k == 0) ? 5000 : 1000);
      read_reg('h0090, mc_used);
      read_reg('h0084, shared_used);
      read_reg('h9800 + 'h40 * src + 4 * tc, p_cells);
      read_reg('h0094, free_cells);
      read_reg('h0098, leaked);
      $display("MC_CUT_COMPLETE MC_USED %0d SHARED_USED %0d P %0d FREE_CELLS %0d LEAKED %0d", mc_used, shared_used,
               p_cells, free_cells, leaked);
      if (mc_used != env.model.mc_used || shared_used != env.model.shared_used)
        stf_status::soft_error($sformatf("SHARED_USED and MC_USED after the cut and the drain: %0d and %0d, model %0d and %0d",
                                         shared_used, mc_used, env.model.shared_used, env.model.mc_used));
      if (p_cells != env.model.pcnt[src][tc])
        stf_status::soft_error($sformatf("PG_CELLS[%0d][%0d] P after the cut and the drain: %0d, model %0d", src, tc,
                                         p_cells, env.model.pcnt[src][tc]));
      if (free_cells + leaked != NUM_CELLS)
        stf_status::soft_error($sformatf("FREE_CELLS %0d + LEAKED %0d after the walker, not %0d", free_cells, leaked,
                                         NUM_CELLS));
      if (leaked > lost_cells)
        stf_status::soft_error($sformatf("LEAKED %0d, more than the %0d cells of the lost copies' packets", leaked,
                                         lost_cells));
    end
    // their cells were reclaimed or leaked: the model takes LEAKED as the block reports it
    env.model.leaked = leaked;
    env.expect_leak = leaked;
    read_reg('h0010, v);
    if (!v[6]) stf_status::soft_error($sformatf("IRQ_STATUS 0x%02h: queue cut bit clear", v));
    read_reg('h334C, v);
    // a leak that LEAKED counts is not an audit mismatch (Error containment): at most one
    if (v > 1) stf_status::soft_error($sformatf("AUDIT_ERR %0d for one known leak (at most 1)", v));
    // Their packet entries (and the lost copies' nodes) are back: at alpha 2^-5 the entry
    // test holds 31 copies with every entry free (C < (1,024 - C - 1) / 32), 30 with two
    // or more missing; the reduced build's 1,024 copy nodes give the same test
    env.csr_write('h1000 + 'h10 * qq, 32'hB);
    env.csr_write('h1000 + 'h10 * env.model.mc_queue(port_y, tc), 32'h3);
    for (int g = 0; g < NUM_TC; g++) pause_tc_on(port_x, g);
    for (int n = 0; n < 40; n++) begin
      env.send(env.new_frame(src, tc, bm, 64), src);
      wait_sent(40);
    end
    wait_sent(300);
    read_reg('h2000 + 4 * qq, v);
    $display("MC_CUT_COMPLETE after the cut, alpha 2^-5: QDEPTH[%0d] %0d, model %0d", qq, v, env.model.u[qq]);
    if (v != env.model.u[qq] || env.model.u[qq] != 31)
      stf_status::soft_error($sformatf("packet entries and copy nodes after the cut: QDEPTH[%0d] %0d copies held at alpha 2^-5, model %0d, 31 with all free",
                                       qq, v, env.model.u[qq]));
    for (int g = 0; g < NUM_TC; g++) env.pause.set(port_x, g, 0);
    run_traffic();
    env.print_drops();
    env.final_checks();
  endtask
endclass
