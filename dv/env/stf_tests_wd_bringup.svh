// Top-level tests: PFC watchdog bring-up (storm on a paused lossless queue, drain with
// the port's credits held at zero, WATCHDOG drops, restore, normal service after; the
// port's lossy TC at line rate while a storm drains).

class stf_tests_wd_bringup extends stf_test_base;
  localparam int WD_TICK = 100;
  localparam int WD_DETECT = 10;
  localparam int WD_RESTORE = 20;

  function new(stf_env env);
    super.new(env);
  endfunction

  virtual task run_case(string test, output bit found);
    found = 1;
    case (test)
      "wd_bringup": wd_bringup();
      "wd_bringup_rate": wd_bringup_rate();
      default: found = 0;
    endcase
  endtask

  // The model follows the watchdog (interface specification, "PFC watchdog"): by now it
  // has drained or dropped the queue's frames itself, as the block has
  function void model_check(int qq, drop_e reason, int want, string what);
    if (env.model.q[qq].size() != 0)
      stf_status::soft_error($sformatf("model still holds %0d frames of queue %0d (%s)",
                                       env.model.q[qq].size(), qq, what));
    if (env.model.drop_cnt[reason] != want)
      stf_status::soft_error($sformatf("model counted %0d %s, the test sent %0d",
                                       env.model.drop_cnt[reason], what, want));
  endfunction

  task wait_irq(int limit, output longint at);
    at = -1;
    for (int c = 0; c < limit; c++) begin
      if (env.sys.irq === 1'b1) begin
        at = env.sys.cycle;
        return;
      end
      env.wait_cycles(1);
    end
  endtask

  task wd_bringup();
    int dst = 3;
    int src = PORTS_PER_PIPE + 1;
    int tc = 3;
    int qq = env.model.uc_queue(dst, tc);
    int word = qq / 32;
    int sent_q = 0;
    int sent_storm = 0;
    int sent_after = 0;
    int v;
    int span = WD_DETECT * WD_TICK;
    longint w_done, irq_at;
    bit [31:0] r;
    bit err;
    // XOFF follows the model, which keeps the stormed frames charged until the test
    // takes them out: checked here against the pin instead
    env.check_xoff = 0;
    env.csr_write('h0404, WD_TICK);
    env.csr_write('h0408, WD_DETECT);
    env.csr_write('h040C, WD_RESTORE);
    env.csr_write('h0014, 32'h100);  // storm entry
    // Lossy frames take the port's credits and stay behind the held MAC
    env.mac.hold_credits[dst] = 1;
    pause_tc_on(dst, tc);
    for (int n = 0; n < 3; n++) env.send(env.new_frame(src, 0, port_map_t'(1) << dst, 2000), src);
    // Over XOFF_TH cells of the paused lossless TC
    while (sent_q * 16 <= env.model.xoff_th[tc] + 16) begin
      env.send(env.new_frame(src, tc, port_map_t'(1) << dst, 2000), src);
      sent_q++;
    end
    wait_sent(200);
    env.wait_cycles(2000);
    if (env.port_vif.pfc_xoff[src][tc] !== 1'b1)
      stf_status::soft_error("XOFF not raised by the paused lossless queue");
    read_reg('h2000 + 4 * qq, v);
    $display("WD_BRINGUP queue %0d holds %0d cells in %0d frames before the watchdog", qq, v, sent_q);

    // Enable: the queue has been paused and nonempty since before the write
    env.csr_write('h0400, 1);
    w_done = env.sys.cycle;
    wait_irq(span + 100, irq_at);
    if (irq_at < 0) stf_status::fail("no storm entry interrupt");
    // Entry at tick DETECT: o_irq 5 cycles after it, the ticks counted from the write
    $display("WD_BRINGUP storm entry interrupt %0d cycles after the enabling write (DETECT x TICK = %0d)",
             irq_at - w_done, span);
    if (irq_at - w_done < span + 2 || irq_at - w_done > span + 6)
      stf_status::soft_error("storm entry outside DETECT x TICK + 2 ... 6 of the write");
    env.csr_read('h0410 + 4 * word, r, err);
    if (!r[qq%32]) stf_status::soft_error($sformatf("WD_STORM[%0d] 0x%08h: queue %0d not in storm", word, r, qq));
    env.check_reg('h0420, 1, "WD_ENTRIES");
    env.check_reg('h0010, 32'h100, "IRQ_STATUS after the entry", 32'h300);

    // The drain: credits stay held at zero, every frame queued is drained and released
    for (int c = 0; c < 200; c++) begin
      read_reg('h3200 + 4 * DR_DRAIN_WATCHDOG, v);
      if (v == sent_q) break;
      env.wait_cycles(100);
    end
    read_reg('h2000 + 4 * qq, v);
    if (v != 0) stf_status::soft_error($sformatf("QDEPTH of the stormed queue %0d after the drain", v));
    env.check_reg('h3200 + 4 * DR_DRAIN_WATCHDOG, sent_q, "DROP[DRAIN_WATCHDOG]");
    env.check_reg('h0088, 0, "LL_USED after the drain", 32'hFFFF);
    env.wait_cycles(20);
    if (env.port_vif.pfc_xoff[src][tc] !== 1'b0)
      stf_status::soft_error("XOFF still high after the stormed queue drained");
    model_check(qq, DR_DRAIN_WATCHDOG, sent_q, "drained frames");

    // Arrivals to the stormed queue drop at SOP; lossy ones to the port's TC 0 queue wait
    for (int n = 0; n < 6; n++) begin
      env.send(env.new_frame(src, (n % 2) ? tc : 0, port_map_t'(1) << dst, 300), src);
      if (n % 2) sent_storm++;
    end
    wait_sent(200);
    env.wait_cycles(200);
    env.check_reg('h3200 + 4 * DR_WATCHDOG, sent_storm, "DROP[WATCHDOG]");
    read_reg('h2000 + 4 * qq, v);
    if (v != 0) stf_status::soft_error($sformatf("QDEPTH of the stormed queue %0d after SOP drops", v));
    model_check(qq, DR_WATCHDOG, sent_storm, "storm arrivals dropped");
    if (env.mac.credits_returned[dst] != 0) stf_status::soft_error("credits returned while held");
    stf_status::checkpoint();

    // Restore: pause clear for RESTORE ticks; exit interrupt
    env.csr_write('h0010, 32'h100);
    env.csr_write('h0014, 32'h200);
    env.pause.set(dst, tc, 0);
    wait_irq(WD_RESTORE * WD_TICK + 100, irq_at);
    if (irq_at < 0) stf_status::fail("no storm exit interrupt");
    env.check_reg('h0424, 1, "WD_EXITS");
    env.csr_read('h0410 + 4 * word, r, err);
    if (r[qq%32]) stf_status::soft_error("queue still in storm after the restore");
    env.csr_write('h0010, 32'h200);

    // Normal service again, credits back
    env.mac.hold_credits[dst] = 0;
    for (int n = 0; n < 4; n++) begin
      env.send(env.new_frame(src, tc, port_map_t'(1) << dst, 1500), src);
      sent_after++;
    end
    run_traffic();
    env.print_drops();
    $display("WD_BRINGUP drained %0d, dropped at SOP %0d, delivered after the restore %0d of %0d",
             sent_q, sent_storm, env.sb.frames_out_tc[dst][tc], sent_after);
    if (env.sb.frames_out_tc[dst][tc] != sent_after)
      stf_status::soft_error("lossless frames after the restore not all delivered");
    env.check_reg('h0420, 1, "WD_ENTRIES at the end");
    env.final_checks();
  endtask

  // Wire rate of port p over its frames that ended in (t0, t1]
  function real port_rate(int p, longint t0, longint t1, output int frames);
    int first = -1, last = -1;
    longint bytes = 0;
    frames = 0;
    for (int i = 0; i < env.sb.frames_out[p]; i++) begin
      if (env.sb.end_cycle[p][i] <= t0) first = i;
      else if (env.sb.end_cycle[p][i] <= t1) last = i;
    end
    if (first < 0 || last <= first) return 0.0;
    for (int i = first + 1; i <= last; i++) bytes += env.sb.frame_wire[p][i];
    frames = last - first;
    return real'(bytes) * 8.0 / (real'(env.sb.end_cycle[p][last] - env.sb.end_cycle[p][first]) * 2.353);
  endfunction

  // A lossy backlog on TC 0 and a lossless one on TC 3 of the same port, both paused;
  // TC 0 released when TC 3 enters storm: TC 0 leaves at the MAC's rate while the storm
  // drains, as after the drain
  task wd_bringup_rate();
    int dst = 2;
    int tc = 3;
    int qq = env.model.uc_queue(dst, tc);
    int ll_srcs[3] = '{PORTS_PER_PIPE, PORTS_PER_PIPE + 1, PORTS_PER_PIPE + 3};
    int lossy_src = 5;
    int sent_ll = 0;
    int sent_lossy = 0;
    int v, n_during, n_after;
    longint irq_at, drained_at;
    real during, after;
    env.check_xoff = 0;
    env.csr_write('h0404, 50);
    env.csr_write('h0408, 4);
    env.csr_write('h040C, 4);
    env.csr_write('h0014, 32'h100);
    pause_tc_on(dst, tc);
    pause_tc_on(dst, 0);
    set_load(lossy_src, 100);
    for (int n = 0; n < 60; n++) begin
      env.send(env.new_frame(lossy_src, 0, port_map_t'(1) << dst, 1500), lossy_src);
      sent_lossy++;
    end
    foreach (ll_srcs[k]) begin
      set_load(ll_srcs[k], 100);
      for (int n = 0; n < 10; n++) begin
        env.send(env.new_frame(ll_srcs[k], tc, port_map_t'(1) << dst, 2000), ll_srcs[k]);
        sent_ll++;
      end
    end
    wait_sent(500);
    read_reg('h2000 + 4 * qq, v);
    $display("WD_RATE lossless queue %0d holds %0d cells, lossy queue %0d frames", qq, v, sent_lossy);
    env.csr_write('h0400, 1);
    wait_irq(4 * 50 + 100, irq_at);
    if (irq_at < 0) stf_status::fail("no storm entry interrupt");
    env.pause.set(dst, 0, 0);
    for (int c = 0; c < 40000; c++) begin
      read_reg('h3200 + 4 * DR_DRAIN_WATCHDOG, v);
      if (v == sent_ll) break;
      env.wait_cycles(20);
    end
    drained_at = env.sys.cycle;
    if (v != sent_ll) stf_status::fail($sformatf("DROP[DRAIN_WATCHDOG] %0d of %0d frames", v, sent_ll));
    model_check(qq, DR_DRAIN_WATCHDOG, sent_ll, "drained frames");
    // TC 0 still backlogged after the drain
    if (env.sb.frames_out_tc[dst][0] >= sent_lossy - 10)
      stf_status::fail("the lossy backlog ran out before the drain ended: no rate to compare");
    env.wait_cycles(drained_at - irq_at);
    during = port_rate(dst, irq_at + 300, drained_at, n_during);
    after = port_rate(dst, drained_at, env.sys.cycle, n_after);
    $display("WD_RATE storm drain of %0d frames took %0d cycles; port %0d TC 0: %6.2f Gb/s during (%0d frames), %6.2f Gb/s after (%0d frames)",
             sent_ll, drained_at - irq_at, dst, during, n_during, after, n_after);
    if (n_during < 4 || n_after < 4) stf_status::fail("too few frames to measure a rate");
    if (during < 0.97 * after)
      stf_status::soft_error("the storm drain slowed the port's lossy TC");
    env.pause.set(dst, tc, 0);
    run_traffic();
    env.print_drops();
    env.check_reg('h0424, 1, "WD_EXITS");
    env.final_checks();
  endtask
endclass
