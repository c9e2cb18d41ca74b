// Top-level tests: PFC watchdog (storm entry and exit, WATCHDOG drops, drain, restore).
// Entry and exit are timed from o_irq (IRQ bits 8 and 9 rise in E + 3 and X + 3).

class stf_tests_wd extends stf_test_base;
  localparam int IRQ_ENTRY = 8;
  localparam int IRQ_EXIT = 9;

  function new(stf_env env);
    super.new(env);
  endfunction

  virtual task run_case(string test, output bit found);
    found = 1;
    case (test)
      "watchdog_storm": watchdog_storm();
      "watchdog_restore": watchdog_restore();
      "watchdog_zero_credit": watchdog_zero_credit();
      "watchdog_incast": watchdog_incast();
      "env_wd_model": env_wd_model();
      default: found = 0;
    endcase
  endtask

  // ------------------------------------------------------------------ helpers

  task wd_config(int tick, int detect, int restore);
    env.csr_write('h0404, tick);
    env.csr_write('h0408, detect);
    env.csr_write('h040C, restore);
    env.csr_write('h0014, (32'h1 << IRQ_ENTRY) | (32'h1 << IRQ_EXIT));
  endtask

  task wd_enable();
    env.csr_write('h0400, 1);
  endtask

  // Cycle in which o_irq is first seen high (the output after edge N is the value of
  // cycle N + 1); -1 on time-out
  task wait_irq(int timeout, output longint rise);
    rise = -1;
    for (int c = 0; c < timeout; c++) begin
      if (env.sys.irq === 1'b1) begin
        rise = env.sys.cycle + 1;
        return;
      end
      env.wait_cycles(1);
    end
  endtask

  task clear_irq(int bit_no);
    env.csr_write('h0010, 32'h1 << bit_no);
    env.wait_cycles(2);
    if (env.sys.irq === 1'b1)
      stf_status::soft_error($sformatf("o_irq still high after IRQ_STATUS bit %0d cleared", bit_no));
  endtask

  // Storm entry of queue qq timed from the pin against the model (either lane when the
  // head's arrival leaves it open by a tick)
  task expect_entry(int qq, int timeout, string when);
    longint rise;
    longint e0, e1;
    wait_irq(timeout, rise);
    e0 = env.model.wd.entry_at[qq][0];
    e1 = env.model.wd.entry_at[qq][1];
    if (rise < 0) begin
      stf_status::fail($sformatf("%s: no storm entry interrupt within %0d cycles (model E %0d)", when,
                                 timeout, e0));
      return;
    end
    // the late lane enters at most a tick later
    for (int c = 0; c < 2 * env.model.wd.tick_cycles + 10 && !env.model.wd.lanes_agree(qq); c++)
      env.wait_cycles(1);
    e1 = env.model.wd.entry_at[qq][1];
    $display("WD %s: queue %0d storm entry from o_irq E = %0d, model E %0d (late head %0d)", when, qq,
             rise - 3, e0, e1);
    if (rise - 3 != e0 && rise - 3 != e1)
      stf_status::soft_error($sformatf("%s: storm entry E = %0d (o_irq at %0d), model %0d", when,
                                       rise - 3, rise, e0));
    clear_irq(IRQ_ENTRY);
  endtask

  task expect_exit(int qq, int timeout, string when);
    longint rise;
    wait_irq(timeout, rise);
    if (rise < 0) begin
      stf_status::fail($sformatf("%s: no storm exit interrupt within %0d cycles", when, timeout));
      return;
    end
    env.wait_cycles(2);
    $display("WD %s: queue %0d storm exit from o_irq X = %0d, model X %0d", when, qq, rise - 3,
             env.model.wd.exit_at[qq][0]);
    if (rise - 3 != env.model.wd.exit_at[qq][0])
      stf_status::soft_error($sformatf("%s: storm exit X = %0d (o_irq at %0d), model %0d", when,
                                       rise - 3, rise, env.model.wd.exit_at[qq][0]));
    clear_irq(IRQ_EXIT);
  endtask

  // WD_STORM, WD_ENTRIES and WD_EXITS against the model
  task check_wd_regs(string when);
    for (int k = 0; k < 4; k++)
      env.check_reg('h0410 + 4 * k, env.model.wd.storm_word(k), $sformatf("%s: WD_STORM[%0d]", when, k));
    env.check_reg('h0420, env.model.wd.entries[0], $sformatf("%s: WD_ENTRIES", when));
    env.check_reg('h0424, env.model.wd.exits[0], $sformatf("%s: WD_EXITS", when));
  endtask

  task read_drop(drop_e r, output int value);
    bit [31:0] v;
    bit err;
    env.csr_read('h3200 + 4 * r, v, err);
    value = v;
  endtask

  // Frames of queue qq the model still holds
  function int model_depth(int qq);
    return env.model.q[qq].size();
  endfunction

  // TC3 frames from src to port at load_pct, n of them, 64 .. max_len bytes
  function int send_tc(int src, int port, int tc, int n, int max_len);
    for (int k = 0; k < n; k++)
      env.send(env.new_frame(src, tc, port_map_t'(1) << port, urange(64, max_len)), src);
    return n;
  endfunction

  // Lossy TCs whose queues differ from each other and from the lossless TCs' in every
  // build (TC_QMAP from reset): TC 0 and TC 6
  localparam int LOSSY_A = 0;
  localparam int LOSSY_B = 6;

  // ------------------------------------------------------------------ env_wd_model

  // The watchdog model alone against cycles worked from the specification: ENABLE
  // written in cycle 100, TICK 10, DETECT 3, RESTORE 2, one lossless frame queued (head
  // seen from cycle 8); ticks at 111, 121, ...
  //   pause high to 199: W from 101, E = 132 (window 123 .. 132)
  //   pause low from 200: X = 212 (window 212 .. 221)
  //   high 300 .. 319, low in 320, high from 321: no entry at 321, E = 352 (window 343 .. 352)
  //   low 400 .. 409 (one tick of R), high 410 .. 449, toggling every 3 cycles to 549: no exit
  //   low from 550: X = 562
  task env_wd_model();
    stf_ref_model m = new();
    stf_frame f = make_frame(1, 0, 3, port_map_t'(1) << 1, 500);
    int qq = m.uc_queue(1, 3);
    bit entered[NUM_UC_QUEUES];
    logic [NUM_PORTS-1:0][NUM_TC-1:0] pause = '0;
    f.lossless = 1;
    f.eop_cycle = 0;
    m.enqueue(f, 1, qq, 0, 0);
    m.wd.apply(1, 10, 3, 2, 1, 100);
    for (longint c = 1; c < 700; c++) begin
      pause[1][3] = (c < 200) || (c >= 300 && c < 320) || (c >= 321 && c < 400) ||
          (c >= 410 && c < 450) || (c >= 450 && c < 550 && ((c / 3) % 2 == 0));
      m.wd.advance(c, entered);
      m.wd.evaluate(c, m.q, '1, pause);
      if (c == 140 && m.wd.entry_at[qq][0] != 132)
        stf_status::soft_error($sformatf("model E %0d, worked 132", m.wd.entry_at[qq][0]));
      if (c == 230 && m.wd.exit_at[qq][0] != 212)
        stf_status::soft_error($sformatf("model X %0d, worked 212", m.wd.exit_at[qq][0]));
      if (c == 345 && m.wd.entries[0] != 1)
        stf_status::soft_error("model entered storm though W was cut in cycle 320");
      if (c == 360 && m.wd.entry_at[qq][0] != 352)
        stf_status::soft_error($sformatf("model second E %0d, worked 352", m.wd.entry_at[qq][0]));
      if (c == 555 && m.wd.exits[0] != 1)
        stf_status::soft_error("model left storm though R was cut short of RESTORE");
      if (c == 600 && (m.wd.exit_at[qq][0] != 562 || m.wd.exits[0] != 2))
        stf_status::soft_error($sformatf("model second X %0d, worked 562", m.wd.exit_at[qq][0]));
    end
    if (m.wd.predict(101, 3) != 132 || m.wd.predict(200, 2) != 212 || m.wd.predict(550, 2) != 562)
      stf_status::soft_error("model predict() differs from the worked cycles");
    $display("ENV_WD_MODEL entries %0d (last E %0d), exits %0d (last X %0d)", m.wd.entries[0],
             m.wd.entry_at[qq][0], m.wd.exits[0], m.wd.exit_at[qq][0]);
    stf_status::checkpoint();
  endtask

  // ------------------------------------------------------------------ watchdog_storm

  // A lossless queue paused forever, frames queued and more arriving from two ports; two
  // lossy TCs of the same port backlogged. Entry at the model's E (from o_irq), arrivals
  // WATCHDOG, the queue drained (DRAIN_WATCHDOG as the model), the feeding PGs out of
  // XOFF, all cells free after the drain, the lossy TCs at line rate in equal shares.
  task watchdog_storm();
    int port = 3;
    int tc = 3;
    int qq = env.model.uc_queue(port, tc);
    int qa = env.model.uc_queue(port, LOSSY_A);
    int qb = env.model.uc_queue(port, LOSSY_B);
    int ll_srcs[2] = '{1, PORTS_PER_PIPE + 1};
    int lossy_srcs[2] = '{2, PORTS_PER_PIPE + 2};
    int tick = 200, detect = 25, restore = 10;
    longint e_model, drained_at, win_from, win_to;
    int v, wd_drops, drain_drops, depth_at_e;
    int xoff_seen = 0;
    longint bytes_a, bytes_b, wire_bytes, line;
    bit backlogged = 1;
    wd_config(tick, detect, restore);
    pause_tc_on(port, tc);
    // lossy: 150 % of line rate into the port for about 40,000 cycles
    foreach (lossy_srcs[k]) begin
      longint budget = (40000 * LINE_TOKENS * 75) / (100 * BYTE_COST);
      longint bytes = 0;
      set_load(lossy_srcs[k], 75);
      while (bytes < budget) begin
        stf_frame f = env.new_frame(
            lossy_srcs[k], k ? LOSSY_B : LOSSY_A, port_map_t'(1) << port, urange(64, 1500));
        env.send(f, lossy_srcs[k]);
        bytes += f.length() + WIRE_OVERHEAD;
      end
    end
    // lossless: line rate from each feeding port, far more than the PGs take before XOFF
    foreach (ll_srcs[k]) begin
      set_load(ll_srcs[k], 100);
      void'(send_tc(ll_srcs[k], port, tc, 120, 2000));
    end
    for (int c = 0; c < 5000 && model_depth(qq) < 4; c++) env.wait_cycles(1);
    if (model_depth(qq) < 4) stf_status::fail("lossless frames not queued behind the pause");
    wd_enable();
    e_model = env.model.wd.predict(env.model.wd.enable_cycle + 1, detect);
    $display("WD storm: enabled at %0d, TICK %0d DETECT %0d: E predicted %0d", env.model.wd.enable_cycle,
             tick, detect, e_model);
    // before E: no WATCHDOG drop, the feeding PGs reach XOFF
    while (env.sys.cycle + 40 < e_model) begin
      foreach (ll_srcs[k]) if (env.port_vif.pfc_xoff[ll_srcs[k]][tc] === 1'b1) xoff_seen |= 1 << k;
      env.wait_cycles(10);
    end
    read_drop(DR_WATCHDOG, v);
    if (v != 0) stf_status::soft_error($sformatf("%0d WATCHDOG drops before the storm entry", v));
    depth_at_e = model_depth(qq);
    expect_entry(qq, 3 * tick, "storm");
    check_wd_regs("after entry");
    // drain: the block's QDEPTH of the queue back to 0
    drained_at = -1;
    for (int c = 0; c < 40000; c += 20) begin
      read_reg('h2000 + 4 * qq, v);
      if (v == 0) begin
        drained_at = env.sys.cycle;
        break;
      end
      env.wait_cycles(20);
    end
    if (drained_at < 0) stf_status::fail("stormed queue not drained within 40,000 cycles");
    $display("WD storm: %0d frames queued at E, QDEPTH 0 after %0d cycles; XOFF seen on PGs %0b",
             depth_at_e, drained_at - e_model, xoff_seen);
    if (xoff_seen != 3) stf_status::soft_error("the feeding PGs never reached XOFF");
    // the feeding PGs leave XOFF as the drain releases them
    env.wait_cycles(200);
    foreach (ll_srcs[k])
    if (env.port_vif.pfc_xoff[ll_srcs[k]][tc] !== 1'b0)
      stf_status::soft_error($sformatf("o_pfc_xoff[%0d][%0d] still high after the drain", ll_srcs[k], tc));
    // lossy shares over [E, E + 12,000): both queues backlogged throughout
    win_from = e_model;
    win_to = e_model + 12000;
    while (env.sys.cycle < win_to + 200) begin
      if (env.sys.cycle >= win_from && env.sys.cycle < win_to &&
          (model_depth(qa) == 0 || model_depth(qb) == 0))
        backlogged = 0;
      env.wait_cycles(10);
    end
    bytes_a = env.sb.meter.queue_bytes(qa, win_from, win_to);
    bytes_b = env.sb.meter.queue_bytes(qb, win_from, win_to);
    wire_bytes = bytes_a + bytes_b + WIRE_OVERHEAD * (env.sb.meter.queue_frames(qa, win_from, win_to) +
                                                env.sb.meter.queue_frames(qb, win_from, win_to));
    line = ((win_to - win_from) * LINE_TOKENS) / BYTE_COST;
    $display("WD storm: port %0d over %0d cycles from E: TC %0d %0d B (%0.2f Gb/s), TC %0d %0d B (%0.2f Gb/s); wire %0d B of line %0d B (%0.1f %%)",
             port, win_to - win_from, LOSSY_A, bytes_a, stf_eg_meter::gbps(bytes_a, win_to - win_from),
             LOSSY_B, bytes_b, stf_eg_meter::gbps(bytes_b, win_to - win_from), wire_bytes, line,
             100.0 * real'(wire_bytes) / real'(line));
    if (!backlogged) stf_status::soft_error("lossy queues not backlogged through the window");
    // line rate within a frame of each queue and the MAC FIFO (credits)
    if (wire_bytes < line - 2 * (1500 + WIRE_OVERHEAD) - CELL_BYTES * env.model.credit_init[port])
      stf_status::soft_error($sformatf("port %0d sent %0d wire bytes in the window, line rate %0d",
                                       port, wire_bytes, line));
    if (bytes_a - bytes_b > MAX_FRAME_BYTES || bytes_b - bytes_a > MAX_FRAME_BYTES)
      stf_status::soft_error($sformatf("lossy shares %0d / %0d differ by more than 9,216", bytes_a, bytes_b));
    // the rest of the arrivals: dropped WATCHDOG; all cells free after the drain
    run_traffic();
    env.print_drops();
    wd_drops = env.model.drop_cnt[DR_WATCHDOG];
    drain_drops = env.model.drop_cnt[DR_DRAIN_WATCHDOG];
    $display("WD storm: WATCHDOG %0d, DRAIN_WATCHDOG %0d (model)", wd_drops, drain_drops);
    if (wd_drops < 5) stf_status::soft_error("fewer than 5 arrivals dropped WATCHDOG in storm");
    if (drain_drops < depth_at_e)
      stf_status::soft_error($sformatf("model drained %0d frames, %0d were queued at E", drain_drops,
                                       depth_at_e));
    if (drops_other_than(DR_WATCHDOG) - drain_drops != env.model.drop_cnt[DR_DT_LIMIT])
      stf_status::soft_error("drops other than WATCHDOG, DRAIN_WATCHDOG and lossy DT_LIMIT");
    check_wd_regs("end");
    env.final_checks();
  endtask

  // ------------------------------------------------------------------ watchdog_restore

  // Pause cleared for less than RESTORE then set again (storm holds); cleared for RESTORE
  // (exit, new frames whole and in order); pause held just short of DETECT and of RESTORE,
  // and toggling every 3 cycles, in both states.
  task watchdog_restore();
    int port = PORTS_PER_PIPE + 2;
    int tc = 4;
    int qq = env.model.uc_queue(port, tc);
    int src = 1;
    int tick = 100, detect = 20, restore = 15;
    longint x_pred;
    int sent_after, out_before;
    int v;
    wd_config(tick, detect, restore);
    set_load(src, 100);
    pause_tc_on(port, tc);
    void'(send_tc(src, port, tc, 6, 1500));
    for (int c = 0; c < 5000 && model_depth(qq) < 6; c++) env.wait_cycles(1);
    wd_enable();
    // held (DETECT - 1) ticks, cleared 1 cycle, twice: no entry (frames keep coming so
    // the queue never runs empty)
    for (int r = 0; r < 2; r++) begin
      void'(send_tc(src, port, tc, 3, 1500));
      env.wait_cycles((detect - 1) * tick - 5);
      env.pause.set(port, tc, 0);
      env.wait_cycles(1);
      env.pause.set(port, tc, 1);
    end
    // toggling every 3 cycles for 20 ticks: W never holds a whole tick
    env.pause.toggle(port, tc, 3);
    env.wait_cycles(20 * tick);
    if (env.model.wd.entries[0] != 0 || env.sys.irq === 1'b1)
      stf_status::soft_error("storm entered while W was cut short of DETECT");
    check_wd_regs("short of DETECT");
    // empty the queue before the pause holds: a frame dequeued in a low phase but not yet
    // offered would be its head in the model and not in the block
    env.pause.set(port, tc, 0);
    for (int c = 0; c < 20000 && model_depth(qq) > 0; c++) env.wait_cycles(1);
    env.wait_cycles(100);
    env.pause.set(port, tc, 1);
    env.wait_cycles(10);
    void'(send_tc(src, port, tc, 3, 1500));
    expect_entry(qq, detect * tick + 3 * tick, "restore test");
    // in storm: clear for (RESTORE - 1) ticks, set 1 cycle, twice; then toggling
    for (int r = 0; r < 2; r++) begin
      env.pause.set(port, tc, 0);
      void'(send_tc(src, port, tc, 2, 1500));  // dropped WATCHDOG
      env.wait_cycles((restore - 1) * tick - 5);
      env.pause.set(port, tc, 1);
      env.wait_cycles(1);
    end
    env.pause.toggle(port, tc, 3);
    env.wait_cycles(20 * tick);
    env.pause.set(port, tc, 1);
    env.wait_cycles(tick);
    if (env.model.wd.exits[0] != 0 || env.sys.irq === 1'b1)
      stf_status::soft_error("storm exit while R was cut short of RESTORE");
    check_wd_regs("short of RESTORE");
    // clear for good: exit at the model's X; no arrival near X
    env.pause.set(port, tc, 0);
    x_pred = env.model.wd.predict(env.sys.cycle + 1, restore);
    $display("WD restore: pause cleared at %0d, X predicted %0d", env.sys.cycle + 1, x_pred);
    while (env.sys.cycle + 5 * tick < x_pred) begin
      if (!env.drivers_busy()) void'(send_tc(src, port, tc, 1, 1500));
      env.wait_cycles(50);
    end
    wait_sent(0);
    expect_exit(qq, int'(x_pred - env.sys.cycle) + 3 * tick, "restore test");
    check_wd_regs("after exit");
    env.wait_cycles(2 * tick);
    // drained, nothing queued: the pools and the feeding PG's XOFF as the model
    check_quiet_pool("after exit");
    env.check_reg('h0088, env.model.ll_used, "after exit: LL_USED", 32'hFFFF);
    env.check_reg('h008C, env.model.hr_used, "after exit: HR_USED", 32'hFFFF);
    stf_status::checkpoint();
    out_before = env.sb.frames_out_tc[port][tc];
    sent_after = send_tc(src, port, tc, 20, 9216);
    run_traffic();
    env.print_drops();
    if (env.sb.frames_out_tc[port][tc] - out_before != sent_after)
      stf_status::soft_error($sformatf("%0d frames sent after the exit, %0d delivered", sent_after,
                                       env.sb.frames_out_tc[port][tc] - out_before));
    if (env.model.drop_cnt[DR_WATCHDOG] < 4)
      stf_status::soft_error("arrivals in storm not dropped WATCHDOG");
    check_wd_regs("end");
    env.final_checks();
  endtask

  // ------------------------------------------------------------------ watchdog_zero_credit

  // The port's MAC stops returning credits in the middle of a lossy jumbo, with lossless
  // frames queued behind a pause: the storm's drain completes without a credit.
  task watchdog_zero_credit();
    int port = 5;
    int tc = 3;
    int qq = env.model.uc_queue(port, tc);
    int lp = port % PORTS_PER_PIPE;
    int pipe = pipe_of(port);
    int src_lossy = PORTS_PER_PIPE + 2;
    int src_ll = 1;
    int tick = 100, detect = 20, restore = 10;
    int returned, v, queued_ll;
    longint done_at = -1;
    wd_config(tick, detect, restore);
    pause_tc_on(port, tc);
    set_load(src_lossy, 100);
    for (int n = 0; n < 4; n++) env.send(env.new_frame(src_lossy, 0, port_map_t'(1) << port, 9216), src_lossy);
    void'(send_tc(src_ll, port, tc, 10, 1500));  // below XOFF_TH: all queued
    for (int c = 0; c < 20000; c++) begin
      if (env.egmon[pipe].cur[lp] != null && env.egmon[pipe].cur[lp].data.size() >= 12) break;
      env.wait_cycles(1);
    end
    env.mac.hold_credits[port] = 1;
    returned = env.mac.credits_returned[port];
    wait_sent(500);
    queued_ll = model_depth(qq);
    if (env.egmon[pipe].cur[lp] == null) stf_status::fail("no lossy frame in progress with credits held");
    if (queued_ll < 5) stf_status::fail("fewer than 5 lossless frames queued");
    wd_enable();
    expect_entry(qq, detect * tick + 3 * tick, "zero credit");
    for (int c = 0; c < 40000; c += 20) begin
      read_reg('h2000 + 4 * qq, v);
      if (v == 0) begin
        read_drop(DR_DRAIN_WATCHDOG, v);
        if (v == env.model.drop_cnt[DR_DRAIN_WATCHDOG]) begin
          done_at = env.sys.cycle;
          break;
        end
      end
      env.wait_cycles(20);
    end
    read_drop(DR_DRAIN_WATCHDOG, v);
    $display("WD zero credit: %0d lossless frames drained with no credit (DROP[12] %0d, model %0d), done %0d cycles after E; credits seen %0d",
             queued_ll, v, env.model.drop_cnt[DR_DRAIN_WATCHDOG], done_at - env.model.wd.entry_at[qq][0],
             env.credit_view[port]);
    if (done_at < 0) stf_status::soft_error("drain not complete within 40,000 cycles with credits held");
    if (v != env.model.drop_cnt[DR_DRAIN_WATCHDOG])
      stf_status::soft_error($sformatf("DROP[DRAIN_WATCHDOG] %0d, model %0d", v, env.model.drop_cnt[DR_DRAIN_WATCHDOG]));
    if (env.port_vif.pfc_xoff[src_ll][tc] !== 1'b0)
      stf_status::soft_error("feeding PG still in XOFF after the drain");
    if (env.mac.credits_returned[port] != returned) stf_status::soft_error("credits returned while held");
    read_reg('h334C, v);
    if (v != 0) stf_status::soft_error($sformatf("AUDIT_ERR %0d after the drain", v));
    check_wd_regs("drained");
    stf_status::checkpoint();
    env.mac.hold_credits[port] = 0;
    run_traffic();
    env.print_drops();
    if (env.sb.frames_out_tc[port][0] != 4)
      stf_status::soft_error($sformatf("%0d of 4 lossy jumbos delivered", env.sb.frames_out_tc[port][0]));
    env.final_checks();
  endtask

  // ------------------------------------------------------------------ watchdog_incast

  // 15-to-1 incast on lossless TC 3, the target paused by its peer forever. Before E no
  // drop and headroom within 193 per port and PG; after E only WATCHDOG drops (and the
  // drained frames); after the restore new frames delivered and every counter as the model.
  task watchdog_incast();
    int target = 0;
    int tc = 3;
    int qq = env.model.uc_queue(target, tc);
    int tick = 500, detect = 30, restore = 10;
    int ll_sent = 0, late_sent = 0, after_sent = 0;
    int peak = 0, peak_port = 0;
    int drops_before;
    int v, out_before;
    longint e_pred, x_pred;
    wd_config(tick, detect, restore);
    pause_tc_on(target, tc);
    for (int src = 0; src < NUM_PORTS; src++) begin
      int cells = 0;
      if (src == target) continue;
      set_load(src, 100);
      while (cells < 200) begin
        stf_frame f = env.new_frame(src, tc, port_map_t'(1) << target, urange(1000, 9216));
        env.send(f, src);
        cells += f.nbeats();
        ll_sent++;
      end
    end
    for (int c = 0; c < 5000 && model_depth(qq) < 2; c++) env.wait_cycles(1);
    wd_enable();
    e_pred = env.model.wd.predict(env.model.wd.enable_cycle + 1, detect);
    while (env.sys.cycle + 100 < e_pred) env.wait_cycles(20);  // read before the drain at E
    drops_before = drops_other_than(DR_NONE);
    for (int i = 0; i < NUM_PORTS; i++)
    if (env.model.peak_hr[i][tc] > peak) begin
      peak = env.model.peak_hr[i][tc];
      peak_port = i;
    end
    read_reg('h008C, v);
    $display("WD incast: %0d frames sent, %0d queued before E; peak headroom %0d cells (port %0d), HR_USED %0d (model %0d); drops before E %0d",
             ll_sent, model_depth(qq), peak, peak_port, v, env.model.hr_used, drops_before);
    if (drops_before != 0) stf_status::soft_error($sformatf("%0d drops before DETECT", drops_before));
    if (peak > HR_LIMIT_CELLS)
      stf_status::soft_error($sformatf("headroom of port %0d peaked at %0d cells (limit 193)", peak_port, peak));
    if (peak == 0) stf_status::soft_error("incast never used headroom");
    if (v != env.model.hr_used) stf_status::soft_error($sformatf("HR_USED %0d, model %0d", v, env.model.hr_used));
    expect_entry(qq, 3 * tick, "incast");
    // more arrivals while in storm: dropped WATCHDOG
    for (int src = 1; src < NUM_PORTS; src += 3) begin
      late_sent += send_tc(src, target, tc, 5, 3000);
    end
    wait_sent(2000);
    for (int c = 0; c < 60000 && env.model.queued_frames > 0; c += 100) env.wait_cycles(100);
    for (int c = 0; c < 600; c++) begin
      read_drop(DR_DRAIN_WATCHDOG, v);
      if (v == env.model.drop_cnt[DR_DRAIN_WATCHDOG]) break;
      env.wait_cycles(100);
    end
    env.print_drops();
    $display("WD incast: in storm WATCHDOG %0d, DRAIN_WATCHDOG %0d (register %0d)",
             env.model.drop_cnt[DR_WATCHDOG], env.model.drop_cnt[DR_DRAIN_WATCHDOG], v);
    if (drops_other_than(DR_WATCHDOG) != env.model.drop_cnt[DR_DRAIN_WATCHDOG])
      stf_status::soft_error("drops in storm other than WATCHDOG and the drained frames");
    if (env.model.drop_cnt[DR_WATCHDOG] < late_sent)
      stf_status::soft_error("arrivals in storm not all dropped WATCHDOG");
    check_quiet_pool("in storm, drained");
    check_wd_regs("in storm");
    // restore: pause cleared for RESTORE ticks; frames after the exit delivered
    env.pause.set(target, tc, 0);
    x_pred = env.model.wd.predict(env.sys.cycle + 1, restore);
    expect_exit(qq, restore * tick + 3 * tick, "incast");
    env.wait_cycles(2 * tick);
    out_before = env.sb.frames_out_tc[target][tc];
    for (int src = 1; src < NUM_PORTS; src += 2) after_sent += send_tc(src, target, tc, 4, 9216);
    env.mac.rate_tokens[target] = 3 * LINE_TOKENS;
    run_traffic();
    env.print_drops();
    $display("WD incast: after the exit (predicted %0d) %0d sent, %0d delivered", x_pred, after_sent,
             env.sb.frames_out_tc[target][tc] - out_before);
    if (env.sb.frames_out_tc[target][tc] - out_before != after_sent)
      stf_status::soft_error("frames after the restore not all delivered");
    check_wd_regs("end");
    env.final_checks();
  endtask
endclass
