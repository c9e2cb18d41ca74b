// Top-level tests: Scheduling and PFC: pause, DWRR shares, ECN, XOFF toggling, map changes.

class stf_tests_sched extends stf_test_base;

  function new(stf_env env);
    super.new(env);
  endfunction

  // Runs the named test if it belongs to this area
  virtual task run_case(string test, output bit found);
    found = 1;
    case (test)
      "pause_tc": pause_tc();
      "dwrr_shares": dwrr_shares();
      "ecn_mark": ecn_mark();
      "xoff_toggle": xoff_toggle();
      "map_change_pause": map_change_pause();
      "sp_head_load": sp_head_load();
      default: found = 0;
    endcase
  endtask

  task pause_tc();
    int port_x = 0;
    int port_y = PORTS_PER_PIPE;
    int srcs[4] = '{1, 2, PORTS_PER_PIPE + 1, PORTS_PER_PIPE + 2};
    int held = 0;
    // Fast MACs on the paused ports keep credits coming back, so the checker's view of
    // "the port holds two or more credits" stays close to the block's
    env.mac.rate_tokens[port_x] = 4 * LINE_TOKENS;
    env.mac.rate_tokens[port_y] = 4 * LINE_TOKENS;
    foreach (srcs[k]) begin
      set_load(srcs[k], 40);
      for (int n = 0; n < 60; n++)
      env.send(env.new_frame(
               srcs[k],
               urange(
                   0, NUM_TC - 1
               ),
               port_map_t'(1) << ((k % 2) ? port_y : port_x),
               urange(
                   64, 2500)
               ), srcs[k]);
    end
    // The environment's DWRR check stays on, but pauses toggled every few cycles cut its
    // backlogged stretches short: it checks little on port_y here
    env.pause.toggle(port_x, 1, 1500);
    env.pause.toggle(port_y, 5, 700);
    env.pause.toggle(port_y, 0, 3);  // toggling every few cycles
    for (int c = 0; c < 12000; c += 10) begin
      if (c == 2000) env.pause.set(port_x, 3, 1);
      if (c == 6000) env.pause.set(port_x, 3, 0);
      if (c == 3000) for (int g = 1; g < NUM_TC; g++) if (g != 5) env.pause.set(port_y, g, 1);
      if (c == 3500) for (int g = 1; g < NUM_TC; g++) if (g != 5) env.pause.set(port_y, g, 0);
      for (int g = 0; g < NUM_TC; g++) begin
        if (env.pause.level[port_x][g] && env.model.q[env.model.uc_queue(port_x, g)].size() > 0)
          held++;
        if (env.pause.level[port_y][g] && env.model.q[env.model.uc_queue(port_y, g)].size() > 0)
          held++;
      end
      env.wait_cycles(10);
    end
    env.pause.reset();
    run_traffic();
    $display(
        "PAUSE %0d frames started while their TC was paused, worst %0d counted cycles (bound %0d); %0d samples with paused frames queued",
        env.pause_starts, env.pause_worst, env.PAUSE_BOUND, held);
    if (held == 0) stf_status::soft_error("no frame was ever queued behind a pause");
    env.final_checks();
  endtask

  task dwrr_shares();
    int port_x = 1;
    int srcs[3] = '{2, PORTS_PER_PIPE, PORTS_PER_PIPE + 1};
    int quanta[3] = '{256, 512, 768};
    int qs[3];
    int bytes[3];
    int frames[3];
    int n, i0, i1;
    int  worst = 0;
    real qsum = 0;
    foreach (srcs[k]) begin
      qs[k] = env.model.uc_queue(port_x, k);
      env.csr_write('h1008 + 'h10 * qs[k], quanta[k]);
      qsum += quanta[k];
      set_load(srcs[k], 100);
      for (int m = 0; m < 150; m++)
      env.send(env.new_frame(srcs[k], k, port_map_t'(1) << port_x, urange(64, 512)), srcs[k]);
      env.sb.dwrr_queues.push_back(qs[k]);
    end
    env.sb.dwrr_port = port_x;
    run_traffic();
    env.print_drops();
    // Window: the frames that left while every queue stayed backlogged
    n  = env.sb.dwrr_len.size();
    i0 = -1;
    for (int i = 0; i < n; i++)
      if (env.sb.dwrr_backlogged[i]) begin
        i0 = i + 1;
        break;
      end
    i1 = i0;
    while (i0 >= 0 && i1 < n && env.sb.dwrr_backlogged[i1-1]) i1++;
    if (i0 < 0 || i1 - i0 < 60) begin
      stf_status::soft_error($sformatf("backlogged window too short: %0d frames", i1 - i0));
    end else begin
      // every window inside it: bytes of each queue against its quantum share
      for (int a = i0; a < i1; a++) begin
        bytes = '{0, 0, 0};
        for (int b = a; b < i1; b++) begin
          int total = 0;
          foreach (qs[k]) if (env.sb.dwrr_queue_of[b] == qs[k]) bytes[k] += env.sb.dwrr_len[b];
          foreach (bytes[k]) total += bytes[k];
          foreach (qs[k]) begin
            int dev = bytes[k] - int'(real'(total) * quanta[k] / qsum);
            if (dev < 0) dev = -dev;
            if (dev > worst) worst = dev;
          end
        end
      end
      bytes  = '{0, 0, 0};
      frames = '{0, 0, 0};
      for (int b = i0; b < i1; b++) begin
        foreach (qs[k]) begin
          if (env.sb.dwrr_queue_of[b] == qs[k]) begin
            bytes[k] += env.sb.dwrr_len[b];
            frames[k]++;
          end
        end
      end
      $display("DWRR frames per queue %0d/%0d/%0d", frames[0], frames[1], frames[2]);
      $display(
          "DWRR port %0d, %0d frames backlogged: bytes %0d/%0d/%0d for quanta %0d/%0d/%0d, worst window deviation %0d (bound 9216)",
          port_x, i1 - i0, bytes[0], bytes[1], bytes[2], quanta[0], quanta[1], quanta[2], worst);
      if (worst > MAX_FRAME_BYTES)
        stf_status::soft_error($sformatf("DWRR share off by %0d bytes (bound 9216)", worst));
    end
    env.final_checks();
  endtask

  // ECN: two ports at line rate into one port, so its queue builds past ECN_TH; each
  // frame's mark is the model's (U[q] at SOP, with the admission lags)
  task ecn_mark();
    int port_x = 1;
    int q = env.model.uc_queue(port_x, 0);
    int marked = 0;
    env.wred_profile(1, 40, 40, 32'h20);  // MIN = MAX: mark from 40 cells up, ECN_EN
    env.wred_queue(q, 1);
    foreach (env.igdrv[p]) begin
      int src = p * PORTS_PER_PIPE + 2;
      set_load(src, 100);
      for (int n = 0; n < 80; n++)
      env.send(env.new_frame(src, 0, port_map_t'(1) << port_x, urange(64, 1500)), src);
    end
    run_traffic();
    env.print_drops();
    for (int i = 0; i < env.sb.ecn_marks.size(); i++) marked += env.sb.ecn_marks[i];
    $display("ECN: %0d of %0d frames marked (ECN_TH 40 cells)", marked, env.sb.ecn_marks.size());
    if (marked == 0 || marked == env.sb.ecn_marks.size())
      stf_status::soft_error("ECN traffic did not see both marked and unmarked frames");
    env.final_checks();
  endtask

  // Received pause toggled every few cycles on busy ports: every frame intact and in
  // order, and the pause bound held
  task xoff_toggle();
    int dests[4] = '{1, 3, PORTS_PER_PIPE + 1, PORTS_PER_PIPE + 4};
    int srcs[4] = '{PORTS_PER_PIPE + 2, 2, 0, PORTS_PER_PIPE + 3};
    int sent = 0;
    foreach (dests[k]) begin
      env.mac.rate_tokens[dests[k]] = 4 * LINE_TOKENS;  // credits come back quickly
      set_load(srcs[k], 60);
      for (int n = 0; n < 70; n++) begin
        env.send(env.new_frame(
                 srcs[k], urange(0, NUM_TC - 1), port_map_t'(1) << dests[k], urange(64, 2500)),
                 srcs[k]);
        sent++;
      end
    end
    // pauses every 2..9 cycles: the environment's DWRR check sees only short stretches
    for (int g = 0; g < NUM_TC; g++) env.pause.toggle(dests[0], g, 2 + g);  // all TCs
    for (int g = 0; g < 4; g++) env.pause.toggle(dests[1], g, 3);
    env.pause.toggle(dests[2], 3, 2);  // lossless TC
    env.pause.toggle(dests[2], 5, 4);
    for (int g = 0; g < NUM_TC; g++) env.pause.toggle(dests[3], g, 5);  // whole port, in phase
    wait_sent(2000);
    env.pause.reset();
    run_traffic();
    env.print_drops();
    $display(
        "XOFF_TOGGLE %0d frames sent, %0d checked; %0d started while paused, worst %0d counted cycles (bound %0d)",
        sent, env.sb.frames_checked, env.pause_starts, env.pause_worst, env.PAUSE_BOUND);
    if (env.sb.frames_checked != sent)
      stf_status::soft_error($sformatf("%0d frames sent, %0d delivered", sent, env.sb.frames_checked
                             ));
    if (env.pause_starts == 0) stf_status::soft_error("no frame started while its TC was paused");
    env.final_checks();
  endtask

  // TC_QMAP changed while a TC is paused on a port with its frames queued: no frame of
  // the paused TC leaves while paused (the head frame's TC decides); all leave after
  task map_change_pause();
    int port_p = 2;
    int tc_p = 1;
    int tc_o = 2;
    int srcs[2] = '{4, PORTS_PER_PIPE + 1};
    int sent_p = 0, sent_o1 = 0, sent_o = 0;
    bit [31:0] qmap;
    env.pause.set(port_p, tc_p, 1);
    for (int phase = 0; phase < 2; phase++) begin
      foreach (srcs[k]) begin
        set_load(srcs[k], 40);
        for (int n = 0; n < 10; n++) begin
          // phase 1 starts with the paused TC: its frame heads the shared queue and holds it
          int tc = ((n + phase) % 2) ? tc_p : tc_o;
          env.send(env.new_frame(srcs[k], tc, port_map_t'(1) << port_p, urange(64, 2500)), srcs[k]);
          if (tc == tc_p) sent_p++;
          else sent_o++;
        end
        env.send(env.new_frame(srcs[k], 0, port_map_t'(1) << (port_p + 1), 500), srcs[k]);
      end
      wait_sent(1500);
      if (env.sb.frames_out_tc[port_p][tc_p] != 0)
        stf_status::soft_error($sformatf(
                               "phase %0d: %0d frames of paused TC %0d left port %0d",
                               phase,
                               env.sb.frames_out_tc[port_p][tc_p],
                               tc_p,
                               port_p
                               ));
      if (phase == 0) begin
        sent_o1 = sent_o;
        if (env.sb.frames_out_tc[port_p][tc_o] != sent_o1)
          stf_status::soft_error($sformatf(
                                 "TC %0d, not paused: %0d of %0d frames left",
                                 tc_o,
                                 env.sb.frames_out_tc[port_p][tc_o],
                                 sent_o1
                                 ));
        // TC_QMAP: the paused TC now maps to the other TC's queue
        qmap = env.model.reg_value('h0020);
        qmap[3*tc_p+:3] = 3'(env.model.tc_qmap[tc_o]);
        env.csr_write('h0020, qmap);
        env.wait_cycles(100);
      end
    end
    $display("MAP_CHANGE while paused: TC %0d %0d frames queued, none left; TC %0d %0d left", tc_p,
             sent_p, tc_o, env.sb.frames_out_tc[port_p][tc_o]);
    env.pause.reset();
    run_traffic();
    env.print_drops();
    if (env.sb.frames_out_tc[port_p][tc_p] != sent_p || env.sb.frames_out_tc[port_p][tc_o] != sent_o)
      stf_status::soft_error($sformatf(
                             "after the pause: TC %0d %0d of %0d, TC %0d %0d of %0d",
                             tc_p,
                             env.sb.frames_out_tc[port_p][tc_p],
                             sent_p,
                             tc_o,
                             env.sb.frames_out_tc[port_p][tc_o],
                             sent_o
                             ));
    if (drops_other_than(DR_NONE) != 0) stf_status::soft_error("frames dropped");
    env.final_checks();
  endtask
  // Two SP queues of one port loaded while every TC is paused: one-cell frames in the
  // higher queue, jumbos in the lower; all pauses cleared in one cycle. Every frame of
  // the higher queue leaves before any of the lower (Scheduling)
  task sp_head_load();
    int port_x = 1;
    int tc_hi = 6;
    int tc_lo = 1;
    int src_hi = 2;
    int src_lo = PORTS_PER_PIPE + 2;
    int q_hi = env.model.uc_queue(port_x, tc_hi);
    int q_lo = env.model.uc_queue(port_x, tc_lo);
    longint first_lo;
    int hi_after = 0;
    if (q_lo >= q_hi) stf_status::fail("the two TCs do not map to a lower and a higher queue");
    // SP, alpha 8: the jumbos fit the reduced build's shared pool
    env.csr_write('h1000 + 'h10 * q_hi, 32'h13);
    env.csr_write('h1000 + 'h10 * q_lo, 32'h13);
    for (int g = 0; g < NUM_TC; g++) pause_tc_on(port_x, g);
    for (int n = 0; n < 60; n++)
      env.send(env.new_frame(src_hi, tc_hi, port_map_t'(1) << port_x, urange(64, 128)), src_hi);
    for (int n = 0; n < 10; n++)
      env.send(env.new_frame(src_lo, tc_lo, port_map_t'(1) << port_x, 9216), src_lo);
    wait_sent(300);
    if (env.model.q[q_hi].size() != 60 || env.model.q[q_lo].size() != 10)
      stf_status::fail($sformatf("queues %0d and %0d hold %0d and %0d frames, not 60 and 10", q_hi, q_lo,
                                 env.model.q[q_hi].size(), env.model.q[q_lo].size()));
    for (int g = 0; g < NUM_TC; g++) env.pause.set(port_x, g, 0);
    run_traffic();
    first_lo = env.sb.meter.queue_first(q_lo, 0);
    foreach (env.sb.meter.by_queue[q_hi][i]) if (env.sb.meter.by_queue[q_hi][i].first_taken > first_lo) hi_after++;
    $display("SP_HEAD_LOAD port %0d: queue %0d first frame at %0d, queue %0d last frame at %0d; %0d of 60 after",
             port_x, q_lo, first_lo, q_hi, env.sb.meter.queue_last(q_hi), hi_after);
    if (env.sb.meter.by_queue[q_hi].size() != 60 || env.sb.meter.by_queue[q_lo].size() != 10)
      stf_status::soft_error("not every frame of the two queues was sent");
    if (hi_after > 0)
      stf_status::soft_error($sformatf("port %0d: %0d frames of SP queue %0d left after the first frame of the lower SP queue %0d",
                                       port_x, hi_after, q_hi, q_lo));
    env.final_checks();
  endtask
endclass
