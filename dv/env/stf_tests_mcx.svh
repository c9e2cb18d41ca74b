// Top-level tests: multicast at its thresholds (copy checks, MC_FULL, multicast DT_LIMIT,
// copy ECN, packet release) and full-rate replication.

class stf_tests_mcx extends stf_test_base;

  function new(stf_env env);
    super.new(env);
  endfunction

  virtual task run_case(string test, output bit found);
    found = 1;
    case (test)
      "mc_overload": mc_overload();
      "mc_full_rate": mc_full_rate();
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
    void'($value$plusargs("MC_BURST=%d", wide_jobs));
    // SHFREE from reset cut to 600 cells by a larger HR_POOL (no lossless traffic here)
    env.csr_write('h0034, env.model.hr_pool + (env.model.reset_shfree() - base));
    env.csr_write('h0028, 32'h0);  // ALPHA_MC 1
    foreach (dests[k]) begin
      for (int g = 0; g < 2; g++) begin
        int uq = env.model.uc_queue(dests[k], g == 0 ? 0 : 7);
        int mq = env.model.mc_queue(dests[k], g == 0 ? 0 : 7);
        // ECN on every second queue; multicast queues at alpha 1/4 (pipe 0), 1/16 (pipe 1)
        env.csr_write('h1000 + 'h10 * uq, (k % 2 == 0) ? 32'h20 : 32'h0);
        env.csr_write('h100C + 'h10 * uq, 24);
        env.csr_write('h1000 + 'h10 * mq, ((k % 2 == 1) ? 32'h20 : 32'h0) | ((k >= 2) ? 32'hC : 32'hE));
        env.csr_write('h100C + 'h10 * mq, 40);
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
    // every 1,500 cycles a burst of wide one-cell jobs from every source at once, ahead of
    // its queued frames: 16-port jobs take 8 cycles each, the job FIFO fills (MC_FULL)
    fork
      while (env.drivers_busy()) begin
        env.wait_cycles(1500);
        for (int src = 0; src < NUM_PORTS; src++) begin
          int lport = src % PORTS_PER_PIPE;
          if (env.igdrv[pipe_of(src)].pending[lport].size() == 0) continue;
          for (int b = 0; b < wide_jobs; b++) begin
            stf_frame f = env.new_frame(src, 0, '1, 64);
            f.pipe = pipe_of(src);
            env.igdrv[pipe_of(src)].pending[lport].push_front(f);
            burst++;
          end
        end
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
endclass
