// Top-level tests: PFC watchdog (storm entry and exit, WATCHDOG drops, drain, restore, and
// a port disable, ENABLE cleared, a map change and a queue cut in storm).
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
      "watchdog_port_disable": watchdog_port_disable();
      "watchdog_enable_clear": watchdog_enable_clear();
      "watchdog_map_change": watchdog_map_change();
      "watchdog_set_change": watchdog_set_change();
      "watchdog_cut": watchdog_cut();
      "watchdog_xoff_exit": watchdog_xoff_exit();
      "watchdog_exit_edge": watchdog_exit_edge();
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

  // The block's drain of queue qq done: QDEPTH 0 and DROP[DRAIN_WATCHDOG] at the model's
  // count. Returns the cycle, -1 on time-out.
  task wait_drained(int qq, int timeout, output longint done_at);
    int v;
    done_at = -1;
    for (int c = 0; c < timeout; c += 20) begin
      read_reg('h2000 + 4 * qq, v);
      if (v == 0) begin
        read_drop(DR_DRAIN_WATCHDOG, v);
        if (v == env.model.drop_cnt[DR_DRAIN_WATCHDOG]) begin
          done_at = env.sys.cycle;
          return;
        end
      end
      env.wait_cycles(20);
    end
  endtask

  // Frames of fs the model dropped with reason r
  function int dropped_with(stf_frame fs[$], drop_e r);
    int n = 0;
    foreach (fs[i]) if (env.model.dropped.exists(fs[i].id) && env.model.dropped[fs[i].id].reason == r) n++;
    return n;
  endfunction

  // n frames of tc from src to port, 64 .. max_len bytes, kept in fs
  function void send_list(int src, int port, int tc, int n, int max_len, ref stf_frame fs[$]);
    for (int k = 0; k < n; k++) begin
      stf_frame f = env.new_frame(src, tc, port_map_t'(1) << port, urange(64, max_len));
      env.send(f, src);
      fs.push_back(f);
    end
  endfunction

  // A counter register against the model after the counters' lag (16 cycles)
  task check_drop(drop_e r, string when);
    env.wait_cycles(20);
    env.check_reg('h3200 + 4 * r, env.model.drop_cnt[r], $sformatf("%s: DROP[%s]", when, r.name()));
  endtask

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
  // seen from cycle 7); ticks at 111, 121, ...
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
  // o_pfc_xoff through storm exits, three rounds: a lossless queue paused with two ports
  // feeding it at line rate (its PGs in XOFF), storm, drain, pause cleared, exit at the
  // model's X, then the same two ports at line rate again behind a pause shorter than
  // DETECT, cleared: the feeding PGs must reach XOFF again after each exit, and
  // o_pfc_xoff is checked against the model throughout (environment check)
  task watchdog_xoff_exit();
    int port = 2;
    int tc = 3;
    int qq = env.model.uc_queue(port, tc);
    int srcs[2] = '{1, PORTS_PER_PIPE + 1};
    int tick = 100, detect = 20, restore = 10;
    int v;
    longint x_pred;
    env.csr_write('h0040 + 4 * tc, 32);  // XOFF_TH, XON_TH: XOFF within a short pause
    env.csr_write('h0060 + 4 * tc, 16);
    wd_config(tick, detect, restore);
    for (int r = 0; r < 3; r++) begin
      int xoff_after = 0;
      string when = $sformatf("xoff exit round %0d", r);
      pause_tc_on(port, tc);
      foreach (srcs[k]) begin
        set_load(srcs[k], 100);
        void'(send_tc(srcs[k], port, tc, 40, 1500));
      end
      for (int c = 0; c < 5000 && model_depth(qq) < 4; c++) env.wait_cycles(1);
      if (model_depth(qq) < 4) stf_status::fail("lossless frames not queued behind the pause");
      if (r == 0) wd_enable();
      expect_entry(qq, (detect + 4) * tick, when);
      for (int c = 0; c < 40000; c += 20) begin
        read_reg('h2000 + 4 * qq, v);
        if (v == 0) break;
        env.wait_cycles(20);
      end
      if (v != 0) stf_status::fail($sformatf("%s: stormed queue not drained", when));
      wait_sent(0);  // no arrival near X (the model's limit)
      env.wait_cycles(200);
      env.pause.set(port, tc, 0);
      x_pred = env.model.wd.predict(env.sys.cycle + 1, restore);
      expect_exit(qq, int'(x_pred - env.sys.cycle) + 3 * tick, when);
      check_wd_regs(when);
      // traffic again, paused for half of DETECT: the PGs go back into XOFF
      env.pause.set(port, tc, 1);
      foreach (srcs[k]) void'(send_tc(srcs[k], port, tc, 30, 1500));
      for (int c = 0; c < (detect / 2) * tick; c++) begin
        foreach (srcs[k]) if (env.model.xoff[srcs[k]][tc]) xoff_after |= 1 << k;
        env.wait_cycles(1);
      end
      env.pause.set(port, tc, 0);
      wait_sent(0);
      for (int c = 0; c < 20000 && model_depth(qq) > 0; c++) env.wait_cycles(1);
      $display("WD %s: X %0d, feeding PGs in XOFF after the exit %0b", when, x_pred, xoff_after);
      if (xoff_after != 3) stf_status::soft_error($sformatf("%s: the feeding PGs did not reach XOFF after the exit", when));
      env.wait_cycles(500);
    end
    run_traffic();
    env.print_drops();
    env.final_checks();
  endtask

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

  // ------------------------------------------------------------------ watchdog_exit_edge

  // The storm exit at its edges, one storm a round on a lossless queue fed by one PG
  // (port 1, TC 4; the PG is in XOFF at the entry), o_pfc_xoff checked against the model
  // every cycle (environment check):
  //   edge rounds: a jumbo of the PG whose first beat is accepted at t = X - 5 ... X + 1;
  //     WATCHDOG while the queue is in storm at t + 2 (t <= X - 3), else admitted, and
  //     then its 72 cells take the PG into XOFF
  //   drain rounds: a jumbo alone in the queue at E, the pause cleared at E, so X falls
  //     while the drain context still reads it (released after X); frames of the PG to
  //     the queue and to a second port from X - 2
  // The upstream peer ignores XOFF here, so that the PG's frames start when sent.
  // Each edge frame's fate is also checked against X taken from o_irq (the spec's rule).
  task watchdog_exit_edge();
    int port = 2;
    int port_b = 3;
    int tc = 4;
    int src = 1;
    int qq = env.model.uc_queue(port, tc);
    int tick = 40, detect = 20, restore = 3;
    int offsets[$] = '{-5, -4, -3, -2, -1, 0, 1, -3, -2};
    int lead = 2;  // cycles from send to first beat accepted, learnt round by round
    int seen_drop = 0, seen_admit = 0, wd_drops = 0;
    int v;
    env.csr_write('h0040 + 4 * tc, 32);  // XOFF_TH, XON_TH as in the reduced build
    env.csr_write('h0060 + 4 * tc, 16);
    wd_config(tick, detect, restore);
    set_load(src, 100);
    env.peer.enabled = 0;  // the PG's frames start at chosen cycles, XOFF or not
    for (int r = 0; r < offsets.size() + 2; r++) begin
      bit drain_round = r >= offsets.size();
      string when = $sformatf("exit edge round %0d", r);
      longint x_pred, x_pin, sop = -1, rise = -1;
      stf_frame edge_f;
      pause_tc_on(port, tc);
      // three 1,500-byte frames (36 cells) or one jumbo (72), all queued within DETECT:
      // the PG in XOFF before E
      if (r == 0) wd_enable();
      for (int k = 0; k < (drain_round ? 1 : 3); k++)
        env.send(env.new_frame(src, tc, port_map_t'(1) << port, drain_round ? 9216 : 1500), src);
      for (int c = 0; c < 5000 && model_depth(qq) < (drain_round ? 1 : 3); c++) env.wait_cycles(1);
      if (model_depth(qq) < (drain_round ? 1 : 3) || env.model.wd.entries[0] != r)
        stf_status::fail($sformatf("%s: frames not queued behind the pause before E", when));
      env.wait_cycles(8);
      if (env.port_vif.pfc_xoff[src][tc] !== 1'b1)
        stf_status::soft_error($sformatf("%s: PG not in XOFF before E", when));
      expect_entry(qq, (detect + 3) * tick, when);
      if (!drain_round) begin
        longint done_at;
        wait_drained(qq, 20000, done_at);
        if (done_at < 0) stf_status::fail($sformatf("%s: stormed queue not drained", when));
      end
      // clear the pause mid-tick, so that X is the predicted one
      while ((env.sys.cycle - env.model.wd.enable_cycle) % tick != tick / 2) env.wait_cycles(1);
      env.pause.set(port, tc, 0);
      x_pred = env.model.wd.predict(env.sys.cycle + 1, restore);
      $display("WD %s: pause cleared at %0d, X predicted %0d", when, env.sys.cycle + 1, x_pred);
      if (!drain_round) begin
        // the edge jumbo, timed for its first beat at X + offset
        longint send_at = x_pred + offsets[r] - lead;
        while (env.sys.cycle < send_at) env.wait_cycles(1);
        edge_f = env.new_frame(src, tc, port_map_t'(1) << port, 9216);
        env.send(edge_f, src);
      end else begin
        while (env.sys.cycle < x_pred - 2 - lead) env.wait_cycles(1);
        for (int k = 0; k < 4; k++) begin
          env.send(env.new_frame(src, tc, port_map_t'(1) << port, urange(64, 1500)), src);
          env.send(env.new_frame(src, tc, port_map_t'(1) << port_b, urange(1500, 9216)), src);
        end
      end
      // the exit from o_irq (bit 9 in X + 3) and the edge frame's first beat
      for (int c = 0; c < 4 * restore * tick && (rise < 0 || (!drain_round && sop < 0)); c++) begin
        stf_frame cur = env.igmon[pipe_of(src)].cur;
        if (!drain_round && sop < 0 && cur != null && cur.id == edge_f.id) sop = cur.sop_cycle;
        if (rise < 0 && env.sys.irq === 1'b1) rise = env.sys.cycle + 1;
        env.wait_cycles(1);
      end
      if (rise < 0) begin
        stf_status::fail($sformatf("%s: no storm exit interrupt", when));
        return;
      end
      x_pin = rise - 3;
      if (x_pin != env.model.wd.exit_at[qq][0])
        stf_status::soft_error($sformatf("%s: storm exit X = %0d (o_irq at %0d), model %0d", when, x_pin,
                                         rise, env.model.wd.exit_at[qq][0]));
      clear_irq(IRQ_EXIT);
      if (drain_round) begin
        // the window reached: the jumbo's drain not yet counted (counter lag 16) after X
        read_drop(DR_DRAIN_WATCHDOG, v);
        $display("WD %s: X %0d, DROP[DRAIN_WATCHDOG] %0d at %0d, model %0d", when, x_pin, v,
                 env.sys.cycle, env.model.drop_cnt[DR_DRAIN_WATCHDOG]);
        if (v >= env.model.drop_cnt[DR_DRAIN_WATCHDOG])
          stf_status::soft_error($sformatf("%s: the drain ended before X (window not reached)", when));
      end else begin
        bit dropped;
        bit want_drop;
        if (sop < 0) stf_status::fail($sformatf("%s: edge frame not seen at ingress", when));
        env.wait_cycles(4);
        dropped = env.model.dropped.exists(edge_f.id) && env.model.dropped[edge_f.id].reason == DR_WATCHDOG;
        want_drop = sop + 2 < x_pin;  // in storm in cycle t + 2
        $display("WD %s: X %0d, edge first beat at X %0d: %s", when, x_pin, sop - x_pin,
                 dropped ? "WATCHDOG" : "admitted");
        if (dropped != want_drop)
          stf_status::soft_error($sformatf("%s: frame with first beat at X %0d %s by the model", when,
                                           sop - x_pin, dropped ? "dropped" : "admitted"));
        if (sop - x_pin >= -8 && sop - x_pin < 8) begin
          if (dropped) seen_drop |= 1 << (sop - x_pin + 8);
          else seen_admit |= 1 << (sop - x_pin + 8);
          lead += int'(sop - x_pin) - offsets[r];
        end
        wd_drops += dropped;
      end
      check_wd_regs(when);
      wait_sent(0);
      for (int c = 0; c < 40000 && (model_depth(qq) > 0 || env.model.queued_frames > 0); c++)
        env.wait_cycles(1);
      env.wait_cycles(2000);  // the PG out of XOFF before the next round
    end
    // both sides of the edge reached: X - 3 dropped, X - 2 admitted
    if (!seen_drop[5] || !seen_admit[6])
      stf_status::soft_error($sformatf("edge not covered: dropped at %b, admitted at %b (bit 8 is X)",
                                       seen_drop, seen_admit));
    read_drop(DR_WATCHDOG, v);
    if (v != wd_drops || env.model.drop_cnt[DR_WATCHDOG] != wd_drops)
      stf_status::soft_error($sformatf("DROP[WATCHDOG] %0d, model %0d, edge frames dropped %0d", v,
                                       env.model.drop_cnt[DR_WATCHDOG], wd_drops));
    run_traffic();
    env.print_drops();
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

  // ------------------------------------------------------------------ watchdog_port_disable

  // Port disabled while its lossless queue is in storm and its drain is in progress, a
  // lossy queue of the port held by a pause: the stormed queue stays in storm and its
  // frames drain as DRAIN_WATCHDOG, the lossy frames as DRAIN_DISABLED, arrivals drop
  // PORT_DISABLED; the exit comes at the model's X with the port still disabled; after the
  // port is enabled again its frames are delivered.
  task watchdog_port_disable();
    int port = 3;
    int tc = 3;
    int qq = env.model.uc_queue(port, tc);
    int ql = env.model.uc_queue(port, LOSSY_A);
    int ll_srcs[4] = '{1, 2, PORTS_PER_PIPE + 1, PORTS_PER_PIPE + 2};
    int src_lossy = 0;
    int tick = 100, detect = 10, restore = 10;
    int depth_e, depth_dis, lossy_queued, ll_queued, v;
    int late_sent = 0, after_sent = 0, out_before;
    int dis_before;
    longint done_at;
    wd_config(tick, detect, restore);
    pause_tc_on(port, tc);
    pause_tc_on(port, LOSSY_A);
    foreach (ll_srcs[k]) begin
      int cells = 0;
      set_load(ll_srcs[k], 100);
      while (cells < 120) begin
        stf_frame f = env.new_frame(ll_srcs[k], tc, port_map_t'(1) << port, urange(1000, 3000));
        env.send(f, ll_srcs[k]);
        cells += f.nbeats();
      end
    end
    set_load(src_lossy, 50);
    for (int n = 0; n < 6; n++)
      env.send(env.new_frame(src_lossy, LOSSY_A, port_map_t'(1) << port, urange(64, 1500)), src_lossy);
    env.wait_cycles(3000);
    ll_queued = model_depth(qq);
    lossy_queued = model_depth(ql);
    if (ll_queued < 8 || lossy_queued != 6)
      stf_status::fail($sformatf("%0d lossless and %0d lossy frames queued behind the pauses (want 8+ and 6)",
                                 ll_queued, lossy_queued));
    wd_enable();
    expect_entry(qq, detect * tick + 3 * tick, "port disable");
    read_reg('h2000 + 4 * qq, depth_e);
    dis_before = env.model.drop_cnt[DR_DRAIN_DISABLED];
    env.csr_write('h0018, ~(32'h1 << port) & ((32'h1 << NUM_PORTS) - 1));
    read_reg('h2000 + 4 * qq, depth_dis);
    $display("WD port disable: %0d lossless frames in storm (QDEPTH %0d after E, %0d after the disable), %0d lossy frames queued",
             ll_queued, depth_e, depth_dis, lossy_queued);
    if (depth_dis == 0) stf_status::fail("the storm drain was over before the port was disabled: case not reached");
    if (env.model.drop_cnt[DR_DRAIN_DISABLED] - dis_before != lossy_queued)
      stf_status::soft_error($sformatf("model drained %0d frames DRAIN_DISABLED, %0d lossy frames were queued",
                                       env.model.drop_cnt[DR_DRAIN_DISABLED] - dis_before, lossy_queued));
    check_wd_regs("port disabled in storm");
    // arrivals while disabled: PORT_DISABLED, lossless and lossy alike
    set_load(PORTS_PER_PIPE + 3, 100);
    late_sent += send_tc(PORTS_PER_PIPE + 3, port, tc, 4, 1500);
    late_sent += send_tc(PORTS_PER_PIPE + 3, port, LOSSY_A, 4, 1500);
    wait_drained(qq, 40000, done_at);
    if (done_at < 0) stf_status::fail("stormed queue of the disabled port not drained within 40,000 cycles");
    for (int c = 0; c < 200; c += 20) begin
      read_reg('h2000 + 4 * ql, v);
      if (v == 0) break;
      env.wait_cycles(20);
    end
    if (v != 0) stf_status::soft_error($sformatf("lossy queue of the disabled port: QDEPTH %0d after the drain", v));
    $display("WD port disable: drained %0d cycles after E; DRAIN_WATCHDOG %0d, DRAIN_DISABLED %0d, PORT_DISABLED %0d (model)",
             done_at - env.model.wd.entry_at[qq][0], env.model.drop_cnt[DR_DRAIN_WATCHDOG],
             env.model.drop_cnt[DR_DRAIN_DISABLED], env.model.drop_cnt[DR_PORT_DISABLED]);
    check_drop(DR_DRAIN_WATCHDOG, "drained");
    check_drop(DR_DRAIN_DISABLED, "drained");
    if (env.model.drop_cnt[DR_PORT_DISABLED] < late_sent)
      stf_status::soft_error($sformatf("%0d arrivals to the disabled port, %0d dropped PORT_DISABLED",
                                       late_sent, env.model.drop_cnt[DR_PORT_DISABLED]));
    if (env.model.drop_cnt[DR_DRAIN_WATCHDOG] < ll_queued)
      stf_status::soft_error($sformatf("model drained %0d frames DRAIN_WATCHDOG, %0d were queued before the enable",
                                       env.model.drop_cnt[DR_DRAIN_WATCHDOG], ll_queued));
    foreach (ll_srcs[k])
    if (env.port_vif.pfc_xoff[ll_srcs[k]][tc] !== 1'b0)
      stf_status::soft_error($sformatf("o_pfc_xoff[%0d][%0d] still high after the drain", ll_srcs[k], tc));
    // still in storm with the pause high: no exit while disabled
    env.wait_cycles(3 * tick);
    check_wd_regs("disabled, drained, pause high");
    stf_status::checkpoint();
    // the pause clears: exit after RESTORE, the port still disabled
    env.pause.set(port, tc, 0);
    env.pause.set(port, LOSSY_A, 0);
    expect_exit(qq, restore * tick + 3 * tick, "port disable");
    check_wd_regs("exit while disabled");
    wait_sent(200);
    check_quiet_pool("port disabled, after the exit");
    // enabled again: frames to the port delivered
    env.csr_write('h0018, (32'h1 << NUM_PORTS) - 1);
    env.sb.disable_cut_port.delete();
    env.wait_cycles(20);
    out_before = env.sb.frames_out[port];
    after_sent += send_tc(1, port, tc, 6, 3000);
    after_sent += send_tc(src_lossy, port, LOSSY_A, 6, 1500);
    run_traffic();
    env.print_drops();
    $display("WD port disable: after the re-enable %0d sent, %0d delivered", after_sent,
             env.sb.frames_out[port] - out_before);
    if (env.sb.frames_out[port] - out_before != after_sent)
      stf_status::soft_error("frames after the re-enable not all delivered");
    check_wd_regs("end");
    env.final_checks();
  endtask

  // ------------------------------------------------------------------ watchdog_enable_clear

  // ENABLE cleared while one queue is in storm and a second (TC 4 of the same port) is
  // counting toward DETECT, with 64-byte TC 3 frames arriving at line rate across the
  // write: from w + 2 no storm (WD_STORM 0, no exit counted, no exit interrupt), arrivals
  // admitted from the model's cycle on; with ENABLE set again both queues count from 0 and
  // enter at one tick (two entries counted); both exit at one tick after the pauses clear.
  task watchdog_enable_clear();
    int port = 3;
    int tc_a = 3;
    int tc_b = 4;
    int qa = env.model.uc_queue(port, tc_a);
    int qb = env.model.uc_queue(port, tc_b);
    int src_a = 1, src_b = PORTS_PER_PIPE + 1, src_s = 2;
    int tick = 100, detect = 10, restore = 10;
    int wd_before, admitted, v, timer_b;
    longint done_at, w_clear, rise, e2;
    wd_config(tick, detect, restore);
    pause_tc_on(port, tc_a);
    set_load(src_a, 100);
    void'(send_tc(src_a, port, tc_a, 8, 1500));
    for (int c = 0; c < 5000 && model_depth(qa) < 8; c++) env.wait_cycles(1);
    wd_enable();
    expect_entry(qa, detect * tick + 3 * tick, "enable clear, first");
    wait_drained(qa, 20000, done_at);
    if (done_at < 0) stf_status::fail("first stormed queue not drained within 20,000 cycles");
    // the second queue paused with frames: W from its head, timer below DETECT at the clear
    pause_tc_on(port, tc_b);
    set_load(src_b, 100);
    void'(send_tc(src_b, port, tc_b, 4, 1500));
    for (int c = 0; c < 20000 && env.model.wd.timer[qb][0] < detect - 5; c++) env.wait_cycles(1);
    // 64-byte lossless frames at line rate across the write: WATCHDOG before, kept after
    set_load(src_s, 100);
    void'(send_tc(src_s, port, tc_a, 100, 64));
    env.wait_cycles(2 * tick);
    timer_b = env.model.wd.timer[qb][0];
    if (timer_b < detect - 4 || env.model.wd.storm_next(qb, 0) || !env.model.wd.lanes_agree(qb))
      stf_status::fail($sformatf("second queue's model timer %0d ticks (storm %0d) at the clear, not %0d",
                                 timer_b, env.model.wd.storm_next(qb, 0), detect - 3));
    wd_before = env.model.drop_cnt[DR_WATCHDOG];
    if (wd_before == 0) stf_status::fail("no arrival dropped WATCHDOG before the clear");
    env.csr_write('h0400, 0);
    env.wait_cycles(4);
    w_clear = env.model.wd.exit_at[qa][0] - 2;  // the model's storms end at w + 2
    check_wd_regs("ENABLE cleared");
    read_reg('h0010, v);
    if (v[IRQ_EXIT]) stf_status::soft_error($sformatf("IRQ_STATUS 0x%03h: exit bit set by clearing ENABLE", v));
    wait_sent(200);
    admitted = model_depth(qa);
    $display("WD enable clear: ENABLE cleared at %0d; arrivals in storm WATCHDOG %0d, after the clear %0d queued (model); second queue's timer was %0d",
             w_clear, env.model.drop_cnt[DR_WATCHDOG], admitted, timer_b);
    if (admitted == 0) stf_status::soft_error("the line-rate arrivals did not straddle the clear");
    // ENABLE clear: both queues paused with frames, no entry for more than DETECT ticks
    env.wait_cycles((detect + 3) * tick);
    read_reg('h0010, v);
    if (env.sys.irq === 1'b1 || v[IRQ_ENTRY] || v[IRQ_EXIT])
      stf_status::soft_error($sformatf("ENABLE clear, pauses held: o_irq %0b, IRQ_STATUS 0x%03h", env.sys.irq, v));
    if (env.model.wd.entries[0] != 1) stf_status::soft_error("model entered storm with ENABLE clear");
    check_wd_regs("ENABLE clear, pauses held");
    stf_status::checkpoint();
    // set again: timers from 0, both queues enter at the same tick
    wd_enable();
    e2 = env.model.wd.predict(env.model.wd.enable_cycle + 1, detect);
    wait_irq(detect * tick + 3 * tick, rise);
    for (int c = 0; c < 2 * tick && !(env.model.wd.lanes_agree(qa) && env.model.wd.lanes_agree(qb)); c++)
      env.wait_cycles(1);
    $display("WD enable clear: set again at %0d, E from o_irq %0d, predicted %0d, model E %0d / %0d",
             env.model.wd.enable_cycle, rise - 3, e2, env.model.wd.entry_at[qa][0], env.model.wd.entry_at[qb][0]);
    if (rise < 0) stf_status::fail("no storm entry after ENABLE was set again");
    if (rise - 3 != env.model.wd.entry_at[qa][0] || rise - 3 != env.model.wd.entry_at[qb][0] ||
        env.model.wd.entry_at[qa][0] != e2)
      stf_status::soft_error($sformatf("entries after the re-enable: E = %0d from o_irq, model %0d and %0d, predicted %0d",
                                       rise - 3, env.model.wd.entry_at[qa][0], env.model.wd.entry_at[qb][0], e2));
    clear_irq(IRQ_ENTRY);
    check_wd_regs("both in storm");
    wait_drained(qa, 40000, done_at);
    if (done_at >= 0) wait_drained(qb, 40000, done_at);
    if (done_at < 0) stf_status::fail("queues not drained within 40,000 cycles after the second entry");
    // both pauses clear in one cycle: both exit at one tick
    env.pause.set(port, tc_a, 0);
    env.pause.set(port, tc_b, 0);
    wait_irq(restore * tick + 3 * tick, rise);
    env.wait_cycles(2);
    $display("WD enable clear: X from o_irq %0d, model X %0d / %0d", rise - 3, env.model.wd.exit_at[qa][0],
             env.model.wd.exit_at[qb][0]);
    if (rise < 0) stf_status::fail("no storm exit after the pauses cleared");
    if (rise - 3 != env.model.wd.exit_at[qa][0] || rise - 3 != env.model.wd.exit_at[qb][0])
      stf_status::soft_error("exits not at the model's X");
    clear_irq(IRQ_EXIT);
    check_wd_regs("after the exits");
    run_traffic();
    env.print_drops();
    check_wd_regs("end");
    env.final_checks();
  endtask

  // ------------------------------------------------------------------ watchdog_map_change

  // TC_QMAP changed while a queue is in storm: a lossy TC mapped onto the stormed queue
  // drops WATCHDOG (the write is not refused: no lossless TC moves) and the storm stays;
  // after the drain the storm TC mapped away (accepted: LL_USED and HR_USED 0) changes
  // the lossless queues, so the watchdog restarts: the storm ends at a + 2, no exit
  // counted, no interrupt, and the lossy TC's arrivals queue again.
  task watchdog_map_change();
    int port = 3;
    int tc = 3;
    int qq = env.model.uc_queue(port, tc);
    int q_new = env.model.uc_queue(port, LOSSY_B);  // the storm TC's queue after the change
    int local_qq = env.model.tc_qmap[tc];
    int ll_srcs[2] = '{1, PORTS_PER_PIPE + 1};
    int src_lossy = PORTS_PER_PIPE + 2;
    int tick = 100, detect = 10, restore = 10;
    int v, out_tc, out_lossy, sent_tc, sent_lossy;
    stf_frame lossy_in_storm[$], lossy_late[$];
    bit [31:0] qmap;
    longint done_at;
    wd_config(tick, detect, restore);
    pause_tc_on(port, tc);
    foreach (ll_srcs[k]) begin
      set_load(ll_srcs[k], 100);
      void'(send_tc(ll_srcs[k], port, tc, 8, 3000));
    end
    for (int c = 0; c < 5000 && model_depth(qq) < 8; c++) env.wait_cycles(1);
    wd_enable();
    expect_entry(qq, detect * tick + 3 * tick, "map change");
    // the lossy TC onto the stormed queue, while its drain may still run
    qmap = env.model.reg_value('h0020);
    qmap[3*LOSSY_A+:3] = 3'(local_qq);
    env.csr_write('h0020, qmap);
    if (env.last_write_err) stf_status::soft_error("TC_QMAP write moving only a lossy TC refused in storm");
    if (env.model.uc_queue(port, LOSSY_A) != qq) stf_status::fail("model map not changed");
    set_load(src_lossy, 100);
    send_list(src_lossy, port, LOSSY_A, 6, 1500, lossy_in_storm);
    wait_sent(100);
    $display("WD map change: TC %0d mapped to stormed queue %0d; %0d of its %0d frames dropped WATCHDOG (model)",
             LOSSY_A, qq, dropped_with(lossy_in_storm, DR_WATCHDOG), lossy_in_storm.size());
    if (dropped_with(lossy_in_storm, DR_WATCHDOG) != lossy_in_storm.size())
      stf_status::soft_error("lossy arrivals mapped to the stormed queue not all dropped WATCHDOG");
    check_drop(DR_WATCHDOG, "lossy TC mapped to the stormed queue");
    wait_drained(qq, 40000, done_at);
    if (done_at < 0) stf_status::fail("stormed queue not drained within 40,000 cycles");
    read_reg('h0088, v);
    if (v != 0) stf_status::fail($sformatf("LL_USED %0d after the drain", v));
    read_reg('h008C, v);
    if (v != 0) stf_status::fail($sformatf("HR_USED %0d after the drain", v));
    // the storm TC mapped away from its queue: the watchdog restarts
    qmap = env.model.reg_value('h0020);
    qmap[3*tc+:3] = 3'(env.model.tc_qmap[LOSSY_B]);
    env.csr_write('h0020, qmap);
    if (env.last_write_err) stf_status::soft_error("TC_QMAP write moving the storm TC refused with LL_USED and HR_USED 0");
    if (env.model.uc_queue(port, tc) != q_new) stf_status::fail("model map not changed");
    env.wait_cycles(4);
    if (env.model.wd.storm[qq][0]) stf_status::fail("model keeps the storm after the lossless queues changed");
    $display("WD map change: storm of queue %0d ended at %0d by the lossless-queue change (model)", qq,
             env.model.wd.exit_at[qq][0]);
    check_wd_regs("storm TC mapped away");
    // the TC now on the queue paused, the old storm TC's pause still high: no storm again
    // (the queue has no lossless head), no exit counted
    pause_tc_on(port, LOSSY_A);
    env.wait_cycles((restore + 3) * tick);
    if (env.model.wd.exits[0] != 0 || env.sys.irq === 1'b1)
      stf_status::soft_error("the restart was counted as an exit or raised the interrupt");
    check_wd_regs("after the restart");
    // arrivals of the lossy TC queue behind its pause
    out_lossy = env.sb.frames_out_tc[port][LOSSY_A];
    send_list(src_lossy, port, LOSSY_A, 4, 1500, lossy_late);
    wait_sent(100);
    if (dropped_with(lossy_late, DR_WATCHDOG) != 0)
      stf_status::soft_error("lossy arrivals dropped WATCHDOG after the restart");
    check_drop(DR_WATCHDOG, "after the restart");
    if (model_depth(qq) == 0) stf_status::soft_error("lossy frames not queued in the old storm queue after the restart");
    stf_status::checkpoint();
    // both delivered once the pauses clear: the lossy TC in the old storm queue, the
    // storm TC in its new queue
    env.pause.set(port, tc, 0);
    out_tc = env.sb.frames_out_tc[port][tc];
    sent_lossy = lossy_late.size() + send_tc(src_lossy, port, LOSSY_A, 6, 1500);
    sent_tc = send_tc(ll_srcs[0], port, tc, 6, 3000);
    wait_sent(300);
    env.pause.set(port, LOSSY_A, 0);
    run_traffic();
    env.print_drops();
    $display("WD map change: after the restart TC %0d %0d of %0d delivered (queue %0d), TC %0d %0d of %0d (queue %0d)",
             tc, env.sb.frames_out_tc[port][tc] - out_tc, sent_tc, q_new, LOSSY_A,
             env.sb.frames_out_tc[port][LOSSY_A] - out_lossy, sent_lossy, qq);
    if (env.sb.frames_out_tc[port][tc] - out_tc != sent_tc ||
        env.sb.frames_out_tc[port][LOSSY_A] - out_lossy != sent_lossy)
      stf_status::soft_error("frames after the restart not all delivered");
    check_wd_regs("end");
    env.final_checks();
  endtask

  // ------------------------------------------------------------------ watchdog_set_change

  // Both lossless queues of a port in storm under a peer that never releases its pause;
  // after the drain LOSSLESS_TC moves to two other TCs (accepted: LL_USED and HR_USED 0):
  // the watchdog restarts (storms end at a + 2, not counted), and a new lossless TC paused
  // by the same peer enters storm at the model's E.
  task watchdog_set_change();
    int port = 2;
    int tc_a = 3, tc_b = 4, tc_n = 5;
    int qa = env.model.uc_queue(port, tc_a);
    int qb = env.model.uc_queue(port, tc_b);
    int src_a = 1, src_b = PORTS_PER_PIPE + 1;
    int tick = 100, detect = 10, restore = 10;
    int v, qn, sent_n;
    longint done_at;
    wd_config(tick, detect, restore);
    pause_tc_on(port, tc_a);
    pause_tc_on(port, tc_b);
    set_load(src_a, 100);
    set_load(src_b, 100);
    void'(send_tc(src_a, port, tc_a, 6, 1500));
    void'(send_tc(src_b, port, tc_b, 6, 1500));
    for (int c = 0; c < 5000 && (model_depth(qa) < 6 || model_depth(qb) < 6); c++) env.wait_cycles(1);
    wd_enable();
    for (int c = 0; c < (detect + 4) * tick && !(env.model.wd.storm[qa][0] && env.model.wd.storm[qb][0]);
         c++)
      env.wait_cycles(1);
    if (!env.model.wd.storm[qa][0] || !env.model.wd.storm[qb][0])
      stf_status::fail("model: the two lossless queues not both in storm");
    env.wait_cycles(10);
    check_wd_regs("both in storm");
    wait_drained(qa, 40000, done_at);
    if (done_at < 0) stf_status::fail("first stormed queue not drained within 40,000 cycles");
    wait_drained(qb, 40000, done_at);
    if (done_at < 0) stf_status::fail("second stormed queue not drained within 40,000 cycles");
    read_reg('h0088, v);
    if (v != 0) stf_status::fail($sformatf("LL_USED %0d after the drain", v));
    read_reg('h008C, v);
    if (v != 0) stf_status::fail($sformatf("HR_USED %0d after the drain", v));
    // the lossless set moves to TC 5 and 6: the watchdog restarts
    env.csr_write('h001C, (32'h1 << tc_n) | (32'h1 << (tc_n + 1)));
    if (env.last_write_err) stf_status::fail("LOSSLESS_TC write refused with LL_USED and HR_USED 0");
    env.wait_cycles(4);
    if (env.model.wd.storm[qa][0] || env.model.wd.storm[qb][0])
      stf_status::fail("model keeps a storm after the lossless set changed");
    check_wd_regs("lossless set changed");
    read_reg('h0010, v);
    if (v[IRQ_EXIT]) stf_status::soft_error($sformatf("IRQ_STATUS 0x%03h: exit bit set by the restart", v));
    clear_irq(IRQ_ENTRY);
    // the peer pauses the new lossless TC too: its queue enters storm
    qn = env.model.uc_queue(port, tc_n);
    pause_tc_on(port, tc_n);
    sent_n = send_tc(src_a, port, tc_n, 6, 1500);
    for (int c = 0; c < 5000 && model_depth(qn) < 6; c++) env.wait_cycles(1);
    expect_entry(qn, (detect + 3) * tick, "set change, new lossless TC");
    check_wd_regs("new lossless TC in storm");
    $display("WD set change: queues %0d and %0d restarted, queue %0d (TC %0d, %0d frames) in storm",
             qa, qb, qn, tc_n, sent_n);
    stf_status::checkpoint();
    env.pause.set(port, tc_a, 0);
    env.pause.set(port, tc_b, 0);
    env.pause.set(port, tc_n, 0);
    run_traffic();
    env.print_drops();
    check_wd_regs("end");
    env.final_checks();
  endtask

  // ------------------------------------------------------------------ watchdog_cut

  // A double-bit error in the NEXT (or, +CUT_MEM=2, INFO) word that the first frame
  // enqueued after arming the injector writes, in a paused lossless queue that then
  // enters storm: the drain takes the frames before it (DRAIN_WATCHDOG), the cut the rest
  // (lost, LEAKED, Q_CUT, IRQ bit 6), and the queue stays in storm until its pause clears.
  task watchdog_cut();
    int port = 1;
    int tc = 3;
    int qq = env.model.uc_queue(port, tc);
    int srcs[3] = '{2, PORTS_PER_PIPE + 1, PORTS_PER_PIPE + 2};
    int mem = 1;
    int tick = 100, detect = 10, restore = 10;
    stf_frame ahead[$], cut_off[$];  // frames sent before and after the arm
    int lost_cells, lost_model, late_sent, sent_after, out_before, v;
    bit tail_lost = 0;
    stf_frame tail_at_arm;
    void'($value$plusargs("CUT_MEM=%d", mem));
    wd_config(tick, detect, restore);
    pause_tc_on(port, tc);
    // below XOFF_TH from each source in every build: nothing held back by the peer
    for (int k = 0; k < 2; k++) begin
      set_load(srcs[k], 100);
      for (int n = 0; n < 3; n++) begin
        stf_frame f = env.new_frame(srcs[k], tc, port_map_t'(1) << port, urange(200, 1000));
        env.send(f, srcs[k]);
        ahead.push_back(f);
      end
    end
    wait_sent(300);
    // the queue's tail in enqueue order (the model's queue)
    foreach (ahead[i]) if (ahead[i].id == env.model.q[qq][$].frame.id) tail_at_arm = ahead[i];
    if (tail_at_arm == null) stf_status::fail("the queue's tail is not a frame sent before the arm");
    // the next NEXT (INFO) write is the enqueue of the first frame below
    env.csr_write('h00A0, 32'h8000_0300 | mem);
    env.wait_cycles(20);
    set_load(srcs[2], 100);
    for (int n = 0; n < 4; n++) begin
      stf_frame f = env.new_frame(srcs[2], tc, port_map_t'(1) << port, urange(200, 1000));
      env.send(f, srcs[2]);
      cut_off.push_back(f);
    end
    wait_sent(300);
    if (drops_other_than(DR_NONE) != 0) stf_status::fail("frames dropped before the storm");
    if (model_depth(qq) != ahead.size() + cut_off.size())
      stf_status::fail($sformatf("%0d frames queued, %0d sent", model_depth(qq), ahead.size() + cut_off.size()));
    wd_enable();
    expect_entry(qq, detect * tick + 3 * tick, "cut");
    for (int c = 0; c < 40000; c += 20) begin
      read_reg('h3360, v);
      if (v != 0) break;
      env.wait_cycles(20);
    end
    if (v != 1) stf_status::fail($sformatf("Q_CUT %0d after the storm drain", v));
    for (int c = 0; c < 20000; c += 20) begin
      read_reg('h2000 + 4 * qq, v);
      if (v == 0) break;
      env.wait_cycles(20);
    end
    if (v != 0) stf_status::fail($sformatf("QDEPTH %0d after the cut", v));
    // The model drained every frame at E. The cut takes the frames enqueued after the arm;
    // the frame at the queue's tail then, whose NEXT word the first of them writes (INFO:
    // the frame before the bad one), is drained or lost: the interface specification does
    // not say which, so both are accepted, told apart by DROP[DRAIN_WATCHDOG], and every
    // other count is checked against the one taken.
    env.wait_cycles(20);
    read_drop(DR_DRAIN_WATCHDOG, v);
    if (v == ahead.size() - 1) begin
      tail_lost = 1;
      cut_off.push_front(tail_at_arm);
    end else if (v != ahead.size()) begin
      stf_status::soft_error($sformatf("DROP[DRAIN_WATCHDOG] %0d after the cut: %0d frames were ahead of the bad word",
                                       v, ahead.size()));
    end
    lost_cells = 0;
    foreach (cut_off[i]) lost_cells += cut_off[i].cells_stored();
    lost_model = env.model.wd_cut(port, cut_off);
    env.expect_leak = env.model.leaked;
    env.expect_uncorr[mem] = 1;
    env.audit_unchecked = 1;
    begin
      string tail_fate = tail_lost ? "lost" : "drained";
      $display("WD cut: %0d frames ahead of the bad word, the tail one %s; %0d frames (%0d cells, model %0d) lost to the cut",
               ahead.size(), tail_fate, cut_off.size(), lost_cells, lost_model);
    end
    if (lost_model != lost_cells)
      stf_status::soft_error($sformatf("model released %0d cells of the cut frames, %0d stored", lost_model, lost_cells));
    check_drop(DR_DRAIN_WATCHDOG, "cut in storm");
    read_reg('h0098, v);
    if (v != lost_cells) stf_status::soft_error($sformatf("LEAKED %0d, cells lost to the cut %0d", v, lost_cells));
    read_reg('h0010, v);
    if (!v[6]) stf_status::soft_error($sformatf("IRQ_STATUS 0x%03h: queue cut bit clear", v));
    env.csr_write('h0010, 32'h40);
    check_quiet_pool("cut in storm");
    for (int i = 0; i < NUM_PORTS; i++)
    if (env.port_vif.pfc_xoff[i][tc] !== 1'b0)
      stf_status::soft_error($sformatf("o_pfc_xoff[%0d][%0d] high after the cut", i, tc));
    // the storm state is kept: arrivals drop WATCHDOG
    check_wd_regs("after the cut");
    late_sent = send_tc(srcs[0], port, tc, 3, 1500);
    wait_sent(100);
    if (env.model.drop_cnt[DR_WATCHDOG] != late_sent)
      stf_status::soft_error("arrivals after the cut not dropped WATCHDOG");
    check_drop(DR_WATCHDOG, "after the cut");
    stf_status::checkpoint();
    env.pause.set(port, tc, 0);
    expect_exit(qq, restore * tick + 3 * tick, "cut");
    env.wait_cycles(2 * tick);
    out_before = env.sb.frames_out_tc[port][tc];
    sent_after = send_tc(srcs[1], port, tc, 6, 3000);
    run_traffic();
    env.print_drops();
    $display("WD cut: after the exit %0d sent, %0d delivered", sent_after,
             env.sb.frames_out_tc[port][tc] - out_before);
    if (env.sb.frames_out_tc[port][tc] - out_before != sent_after)
      stf_status::soft_error("frames after the exit not all delivered");
    check_wd_regs("end");
    env.final_checks();
  endtask
endclass
