// Top-level tests: Throughput, latency, bad input, backpressure and reset under traffic.

class stf_tests_traffic extends stf_test_base;

  function new(stf_env env);
    super.new(env);
  endfunction

  // Runs the named test if it belongs to this area
  virtual task run_case(string test, output bit found);
    found = 1;
    case (test)
      "smoke": smoke();
      "unicast_all": unicast(0, 30000);
      "unicast_64": unicast(64, 12000);
      "unicast_129": unicast(129, 12000);
      "unicast_9216": unicast(9216, 30000);
      "latency": latency();
      "bad_input": bad_input();
      "backpressure": backpressure();
      "reset_mid_traffic": reset_mid_traffic();
      "reset_one_cycle": reset_one_cycle();
      "bad_jumbo_b2b": bad_jumbo_b2b();
      default: found = 0;
    endcase
  endtask

  task smoke();
    unicast_traffic(0, 4000, 30);
    for (int k = 0; k < 6; k++) begin
      int src = urange(0, NUM_PORTS - 1);
      port_map_t bm = '0;
      while ($countones(bm) < 2) bm[urange(0, NUM_PORTS-1)] = 1'b1;
      env.send(env.new_frame(src, lossy_tc(), bm, urange(64, 2000)), src);
    end
    env.send(env.new_frame(0, 0, 1, 200, FK_ERR), 0);
    env.send(env.new_frame(1, 0, 1, 200, FK_RUNT), 1);
    run_traffic();
    env.print_drops();
    if (env.sb.frames_checked == 0) stf_status::soft_error("no frame reached egress");
    env.final_checks();
  endtask

  task unicast(int size, int cycles);
    string label = (size == 0) ? "uniform 64..9216" : $sformatf("%0d B", size);
    env.checks.line_rate_on();
    unicast_traffic(size, cycles, 100);
    run_traffic();
    env.sb.print_throughput(label);
    env.checks.report({"perm ", label});
    env.checks.print_ingress(label);
    env.print_drops();
    for (int r = 1; r < NUM_DROP_REASONS; r++)
      if (env.model.drop_cnt[r] > 0)
        stf_status::soft_error(
            $sformatf(
            "admissible traffic: model predicts %0d drops (%s)", env.model.drop_cnt[r], drop_e'(r)
            ));
    if (env.sb.frames_checked < NUM_PORTS) stf_status::soft_error("too few frames delivered");
    env.final_checks();
  endtask

  task latency();
    int sizes[4] = '{64, 129, 1500, 9216};
    int pairs[3][2] = '{'{0, 1}, '{PORTS_PER_PIPE, PORTS_PER_PIPE + 1}, '{0, PORTS_PER_PIPE}};
    env.sb.record_latency = 1;
    foreach (pairs[k]) begin
      foreach (sizes[s]) begin
        int lo = 1 << 30, hi = -(1 << 30), sum = 0;
        env.sb.latency.delete();
        for (int n = 0; n < 5; n++) begin
          env.send(env.new_frame(pairs[k][0], lossy_tc(), port_map_t'(1) << pairs[k][1], sizes[s]),
                   pairs[k][0]);
          run_traffic(20000);
          env.wait_cycles(50);
        end
        foreach (env.sb.latency[i]) begin
          lo = (env.sb.latency[i] < lo) ? env.sb.latency[i] : lo;
          hi = (env.sb.latency[i] > hi) ? env.sb.latency[i] : hi;
          sum += env.sb.latency[i];
        end
        if (env.sb.latency.size() != 5) begin
          stf_status::soft_error($sformatf(
                                 "latency: %0d of 5 frames measured", env.sb.latency.size()));
        end else begin
          $display("LATENCY port %0d -> %0d, %4d B: min %0d avg %0.1f max %0d cycles (target %0d)",
                   pairs[k][0], pairs[k][1], sizes[s], lo, real'(sum) / 5.0, hi,
                   stf_env_checks::LATENCY_BOUND);
          // every frame here is sent alone to an idle port: the idle target applies to each
          if (hi > stf_env_checks::LATENCY_BOUND)
            stf_status::soft_error($sformatf(
                                   "latency port %0d -> %0d, %0d B: %0d cycles, target %0d",
                                   pairs[k][0],
                                   pairs[k][1],
                                   sizes[s],
                                   hi,
                                   stf_env_checks::LATENCY_BOUND
                                   ));
        end
      end
    end
    env.final_checks();
  endtask

  task bad_input();
    unicast_traffic(0, 30000, 100, 10);
    // a few malformed tkeep and bad sideband frames as well
    for (int k = 0; k < 6; k++) begin
      int src = urange(0, NUM_PORTS - 1);
      frame_kind_e kind = (k < 2) ? FK_BAD_KEEP : (k < 4) ? FK_BAD_SRC : FK_NO_DEST;
      env.send(env.new_frame(
               src, lossy_tc(), port_map_t'(1) << urange(0, NUM_PORTS - 1), urange(64, 4000), kind),
               src);
    end
    run_traffic();
    env.print_drops();
    foreach (env.model.drop_cnt[r])
      if (r inside {DR_ERROR, DR_RUNT, DR_GIANT, DR_BAD_SIDEBAND} && env.model.drop_cnt[r] == 0)
        stf_status::soft_error($sformatf("traffic had no %s frame", drop_e'(r)));
    env.final_checks();
  endtask

  task backpressure();
    for (int p = 0; p < NUM_PIPES; p++) begin
      env.egmon[p].mode = TR_STALLS;
      env.egmon[p].ready_pct = 75;
      env.egmon[p].stall_min = 100;
      env.egmon[p].stall_max = 1000;
    end
    unicast_traffic(0, 30000, 30);
    run_traffic(400000);
    $display("egress tready high %0d / %0d cycles (pipe 0 / 1 counts %0d %0d)",
             env.egmon[0].ready_cycles + env.egmon[1].ready_cycles, 2 * env.sys.cycle,
             env.egmon[0].ready_cycles, env.egmon[1].ready_cycles);
    env.print_drops();
    env.final_checks();
  endtask

  task reset_mid_traffic();
    int seen;
    unicast_traffic(2048, 12000, 60);
    env.wait_cycles(3000 + urange(0, 1500));
    $display("reset at cycle %0d with %0d frames queued in the model", env.sys.cycle,
             env.model.queued_frames);
    env.reset_dut(urange(1, 20));
    env.sb.reset();
    env.wait_cycles(1000);
    // ingress enable of pipe 1 off, then on: no new frame starts while it is off
    env.csr_write('h0008, 32'h1);
    env.wait_cycles(300);  // the frame in progress is taken whole
    seen = env.igmon[1].frames_seen;
    env.wait_cycles(1500);
    if (env.igmon[1].frames_seen != seen)
      stf_status::soft_error(
          $sformatf("pipe 1 took %0d frames with CTRL.IG_EN clear", env.igmon[1].frames_seen - seen
          ));
    env.csr_write('h0008, 32'h3);
    run_traffic();
    env.print_drops();
    env.final_checks();
  endtask

  task bad_jumbo_b2b();
    frame_kind_e kinds[6] = '{FK_GIANT, FK_ERR, FK_TRUNC, FK_BAD_KEEP, FK_GOOD, FK_GIANT};
    int perm[NUM_PORTS];
    foreach (perm[i]) perm[i] = i;
    shuffle(perm);
    for (int src = 0; src < NUM_PORTS; src++) begin
      set_load(src, 100);
      foreach (kinds[k]) begin
        int len = (kinds[k] == FK_TRUNC) ? urange(8000, 9216) : 9216;
        env.send(env.new_frame(src, lossy_tc(), port_map_t'(1) << perm[src], len, kinds[k]), src);
      end
    end
    run_traffic();
    env.print_drops();
    if (env.model.drop_cnt[DR_GIANT] != 2 * NUM_PORTS)
      stf_status::soft_error(
          $sformatf("model counts %0d giants, sent %0d", env.model.drop_cnt[DR_GIANT], 2 * NUM_PORTS
          ));
    env.final_checks();
  endtask
  // i_rst_n low at exactly one clock edge, 30 times at varied cycles, under unicast and
  // multicast on both pipes (dequeues in most cycles); after each the drivers restart at
  // a frame boundary (Reset and initialization). A design assertion ends the run (the
  // runner fails it). After the last reset a fully checked run.
  task reset_one_cycle();
    int pulses = 30;
    void'($value$plusargs("RESET_PULSES=%d", pulses));
    for (int r = 0; r <= pulses; r++) begin
      // the frames not started are dropped; the one in progress ends whole
      foreach (env.igdrv[p]) foreach (env.igdrv[p].pending[i]) env.igdrv[p].pending[i].delete();
      for (int src = 0; src < NUM_PORTS; src++) begin
        set_load(src, (r < pulses) ? 60 : 25);
        for (int n = 0; n < ((r < pulses) ? 40 : 60); n++) begin
          int dst;
          port_map_t bm = '0;
          do dst = urange(0, NUM_PORTS - 1); while (dst == src);
          if (urange(0, 1)) begin
            env.send(env.new_frame(src, lossy_tc(), port_map_t'(1) << dst, urange(64, 256)), src);
            continue;
          end
          while ($countones(bm) < 2) begin
            do dst = urange(0, NUM_PORTS - 1); while (dst == src);
            bm[dst] = 1'b1;
          end
          env.send(env.new_frame(src, lossy_tc(), bm, urange(64, 256)), src);
        end
      end
      if (r == pulses) break;
      // short frames: a dequeue in most cycles once the queues have filled
      env.wait_cycles(urange(100, 600) + (r % 7));
      $display("RESET_ONE_CYCLE pulse %0d at cycle %0d: %0d frames queued, %0d delivered", r, env.sys.cycle + 1,
               env.model.queued_frames, env.sb.frames_checked);
      env.reset_dut(1);
      env.sb.reset();
    end
    run_traffic();
    env.print_drops();
    if (env.sb.frames_checked == 0) stf_status::soft_error("no frame delivered after the last reset");
    env.final_checks();
  endtask
endclass
