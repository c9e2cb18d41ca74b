// Top-level environment: builds the drivers, monitors, BFMs, model and scoreboard, runs
// them in one fixed order each cycle, and offers the steps tests are made of.

class stf_env;
  localparam int PAUSE_BOUND = 50;

  virtual stf_sys_if sys;
  virtual stf_ig_if ig_vif[NUM_PIPES];
  virtual stf_eg_if eg_vif[NUM_PIPES];
  virtual stf_port_if port_vif;
  virtual stf_apb_if apb_vif;

  stf_ref_model model;
  stf_scoreboard sb;
  stf_pfc_peer peer;
  stf_ig_driver igdrv[NUM_PIPES];
  stf_ig_monitor igmon[NUM_PIPES];
  stf_eg_monitor egmon[NUM_PIPES];
  stf_mac_bfm mac;
  stf_pause_driver pause;
  stf_apb_driver apb;
  stf_env_checks checks;  // work conservation, lag, DWRR shares, free cells (stf_env_checks.svh)
  bit apb_busy;  // a transfer in progress (tests and the free-cell check share the APB)
  longint apb_last;  // cycle the last transfer ended
  int apb_want;  // test accesses waiting for the APB (the drain poll gives way)

  longint max_cycles = 400000;  // hang watchdog
  int unsigned next_id = 1;
  int reset_left;
  bit in_reset;
  bit loopback;

  // Credits as seen from the ports, and the pause-bound count per port and TC
  int credit_view[NUM_PORTS];
  logic [NUM_PORTS-1:0][NUM_TC-1:0] pause_seen;
  int pause_count[NUM_PORTS][NUM_TC];
  int pause_worst;
  int pause_starts;  // frames that started while their TC was paused
  bit check_xoff = 1;
  logic [NUM_PORTS-1:0][NUM_TC-1:0] xoff_pin_prev;
  bit xoff_model_prev[NUM_PORTS][NUM_TC];
  longint xoff_open_until[NUM_PORTS][NUM_TC];  // XOFF rises counted from the pin until then
  int expect_credit_ovf;
  // memory-error tests: cells leaked by a cut frame, uncorrectable errors per memory, and
  // audit mismatches not predicted
  int expect_leak;
  int expect_uncorr[4];
  bit audit_unchecked;
  // kept credit: the most cells of normal traffic (not a cut frame's last beat) one port
  // had outstanding, as the credits seen at the ports count them
  int credit_track_port = -1;
  int peak_outstanding;
  // Statistics: every 64-bit counter against the model after the drain; a test that
  // cannot predict a group of counters names it with its reason (printed when skipped)
  bit stats_on = 1;
  string stats_skip[string];
  int stats_checked;
  bit last_write_err;  // PSLVERR of the last csr_write

  function new(virtual stf_sys_if sys, virtual stf_ig_if ig0, virtual stf_ig_if ig1,
               virtual stf_eg_if eg0, virtual stf_eg_if eg1, virtual stf_port_if port_vif,
               virtual stf_apb_if apb_vif);
    this.sys = sys;
    ig_vif[0] = ig0;
    ig_vif[1] = ig1;
    eg_vif[0] = eg0;
    eg_vif[1] = eg1;
    this.port_vif = port_vif;
    this.apb_vif = apb_vif;
    model = new();
    sb = new(model);
    peer = new();
    for (int p = 0; p < NUM_PIPES; p++) begin
      igdrv[p] = new(ig_vif[p], p, peer);
      igmon[p] = new(ig_vif[p], p, model);
      egmon[p] = new(eg_vif[p], p);
    end
    mac   = new(port_vif);
    pause = new(port_vif);
    apb   = new(apb_vif);
    apb.idle();
    checks = new(this);
    reset_components();
  endfunction

  function void reset_components();
    for (int p = 0; p < NUM_PIPES; p++) begin
      igdrv[p].abort();
      igmon[p].reset();
      egmon[p].reset();
      eg_vif[p].tready = 0;
    end
    mac.reset();
    pause.reset();
    peer.reset();
    model.reset();
    checks.reset();
    foreach (credit_view[i]) credit_view[i] = model.credit_init[i];
    pause_seen = '0;
    xoff_pin_prev = '0;
    foreach (xoff_model_prev[i, g]) begin
      xoff_model_prev[i][g] = 0;
      xoff_open_until[i][g] = -1;
    end
  endfunction

  // ------------------------------------------------------------------ the cycle loop

  task run();
    forever begin
      @(negedge sys.clk);
      tick();
    end
  endtask

  function void tick();
    longint edge_cycle = sys.cycle + 1;  // the clock edge this half cycle leads to
    // Drive phase
    if (reset_left > 0) begin
      sys.rst_n = 0;
      reset_left--;
      in_reset = 1;
      reset_components();
      return;
    end
    sys.rst_n = 1;
    in_reset  = 0;
    for (int p = 0; p < NUM_PIPES; p++) begin
      igdrv[p].now = edge_cycle;
      igdrv[p].drive();
      egmon[p].drive();
    end
    mac.drive();
    pause.drive();
  endfunction

  // Sample phase, 1 ps after the drive phase so that combinational paths have settled
  task run_sample();
    forever begin
      @(negedge sys.clk);
      #1;
      if (!in_reset) sample (sys.cycle + 1);
    end
  endtask

  function void sample (longint edge_cycle);
    int gport, bytes;
    bit last;
    for (int p = 0; p < NUM_PIPES; p++) begin
      igmon[p].sample(edge_cycle);
      igdrv[p].sample();
    end
    // Model first: frames whose last beat was taken at an earlier edge are queued before
    // the egress frames of this edge are matched; releases of this edge apply at the next
    model.wd_pause = port_vif.pfc_pause;  // as driven this cycle
    model.step(edge_cycle);
    for (int i = 0; i < NUM_PORTS; i++)
    if (port_vif.eg_credit[i] && credit_view[i] < model.credit_init[i]) credit_view[i]++;
    count_pause(edge_cycle);
    for (int p = 0; p < NUM_PIPES; p++) begin
      int new_offer = -1;
      if (eg_vif[p].tvalid && egmon[p].cur[eg_vif[p].tdest] == null && !egmon[p].offered[eg_vif[p].tdest])
        new_offer = p * PORTS_PER_PIPE + int'(eg_vif[p].tdest);
      if (new_offer >= 0) check_pause_start(new_offer, eg_vif[p].tuser.tc);
      if (new_offer >= 0) model.wd_started(new_offer, eg_vif[p].tdata[31:0]);
      if (egmon[p].sample(edge_cycle, gport, bytes, last)) begin
        mac.push_cell(gport, bytes, last);
        credit_view[gport]--;
        if (gport == credit_track_port && !(last && eg_vif[p].tuser.err === 1'b1) &&
            model.credit_init[gport] - credit_view[gport] > peak_outstanding)
          peak_outstanding = model.credit_init[gport] - credit_view[gport];
      end
      while (egmon[p].done.size() > 0) begin
        stf_eg_frame ef = egmon[p].done.pop_front();
        if (!loopback) checks.frame_out(ef);
        sb.egress_frame(ef);
      end
    end
    if (!loopback) checks.sample(edge_cycle);
    peer.sample(edge_cycle, port_vif.pfc_xoff);
    if (check_xoff && !loopback) check_xoff_state(edge_cycle);
    if (model.errors.size() > 0) stf_status::error(model.errors.pop_front());
    if (mac.violations > 0) begin
      mac.violations = 0;
      stf_status::error(mac.first_violation);
    end
    if (sys.assert_errors + ig_vif[0].assert_errors + ig_vif[1].assert_errors +
        eg_vif[0].assert_errors + eg_vif[1].assert_errors + port_vif.assert_errors +
        apb_vif.assert_errors > 0)
      stf_status::error("protocol assertion failed (see ASSERT line above)");
    if (edge_cycle > max_cycles)
      stf_status::fail($sformatf(
                       "watchdog: %0d cycles; %0d frames still queued in the model",
                       edge_cycle,
                       model.queued_frames
                       ));
  endfunction

  // A frame first offered on port p: its TC must not have been paused for longer than
  // the bound (counting cycles with tready high and a credit held beyond the kept one)
  function void check_pause_start(int port, int tc);
    if (port_vif.pfc_pause[port][tc] !== 1'b1) return;
    pause_starts++;
    if (pause_count[port][tc] > pause_worst) pause_worst = pause_count[port][tc];
    if (pause_count[port][tc] > PAUSE_BOUND)
      stf_status::error($sformatf(
                        "port %0d: frame of TC %0d started %0d counted cycles after its pause rose (bound %0d)",
                        port,
                        tc,
                        pause_count[port][tc],
                        PAUSE_BOUND
                        ));
  endfunction

  // Rises are taken from i_pfc_pause as driven this cycle, not from the driver's level,
  // which a test may change again before the sample (a one-cycle pulse)
  function void count_pause(longint edge_cycle);
    logic [NUM_PORTS-1:0][NUM_TC-1:0] pause_in = port_vif.pfc_pause;
    for (int i = 0; i < NUM_PORTS; i++) begin
      // The last credit is kept for ending a frame on a disabled port: no frame starts on it
      bit ready = eg_vif[pipe_of(i)].tready && credit_view[i] >= 2;
      for (int g = 0; g < NUM_TC; g++) begin
        if (pause_in[i][g] && !pause_seen[i][g]) begin
          pause_count[i][g] = 0;
          model.pause_rise(i, g);
        end
        else if (pause_in[i][g] && ready) pause_count[i][g]++;
      end
    end
    pause_seen = pause_in;
  endfunction

  // o_pfc_xoff follows the model's XOFF within 4 cycles of the charge (one of slack). While
  // a port drain holds charges of a PG, between the model's relay (held charges in) and
  // the lower one (held charges out); not at all while a frame's bucket is open (counted),
  // nor while a watchdog drain may still hold charges the model released (its hold).
  // XOFF rises in such a window (and 8 cycles after) are the pin's: XOFF_CNT counts them.
  function void check_xoff_state(longint edge_cycle);
    bit wd_hold[NUM_PORTS][NUM_TC];
    for (int i = 0; i < NUM_PORTS; i++)
    for (int g = 0; g < NUM_TC; g++) begin
      bit pin_rise = port_vif.pfc_xoff[i][g] === 1'b1 && xoff_pin_prev[i][g] !== 1'b1;
      bit model_rise = model.xoff[i][g] && !xoff_model_prev[i][g];
      wd_hold[i][g] = model.wd_xoff_open(i, g, edge_cycle);
      if (model.drain_check[i][g] != model.DC_EXACT || wd_hold[i][g])
        xoff_open_until[i][g] = edge_cycle + 8;
      if (edge_cycle <= xoff_open_until[i][g]) model.xoff_cnt[i][g] += int'(pin_rise) - int'(model_rise);
      xoff_pin_prev[i][g] = port_vif.pfc_xoff[i][g];
      xoff_model_prev[i][g] = model.xoff[i][g];
    end
    for (int i = 0; i < NUM_PORTS; i++)
    for (int g = 0; g < NUM_TC; g++)
    if (model.drain_check[i][g] == model.DC_ANY) begin
      model.drain_any_cycles++;
    end else if (model.drain_check[i][g] == model.DC_BOUNDS) begin
      longint since = model.xoff_changed[i][g];
      if (model.xoff_lo_changed[i][g] > since) since = model.xoff_lo_changed[i][g];
      if (model.xoff_hi2_changed[i][g] > since) since = model.xoff_hi2_changed[i][g];
      model.drain_bound_cycles++;
      if (edge_cycle - since > 5 && port_vif.pfc_xoff[i][g] !== model.xoff[i][g] &&
          port_vif.pfc_xoff[i][g] !== model.xoff_lo[i][g] &&
          port_vif.pfc_xoff[i][g] !== model.xoff_hi2[i][g])
        stf_status::error($sformatf(
                          "o_pfc_xoff[%0d][%0d] = %0d during a port drain, model XOFF %0d with the held charges, %0d without, since cycle %0d",
                          i, g, port_vif.pfc_xoff[i][g], model.xoff[i][g], model.xoff_lo[i][g], since));
    end else if (!wd_hold[i][g] && edge_cycle - model.xoff_changed[i][g] > 5 &&
                 edge_cycle - model.xoff_lo_changed[i][g] > 5 && edge_cycle - model.xoff_hi2_changed[i][g] > 5 &&
                 port_vif.pfc_xoff[i][g] !== model.xoff[i][g])
      stf_status::error($sformatf(
                        "o_pfc_xoff[%0d][%0d] = %0d, model XOFF %0d since cycle %0d",
                        i,
                        g,
                        port_vif.pfc_xoff[i][g],
                        model.xoff[i][g],
                        model.xoff_changed[i][g]
                        ));
  endfunction

  // ------------------------------------------------------------------ test steps

  task start();
    fork
      run();
      run_sample();
      checks.free_poll();
      drain_poll();
      open_probe();
      reclaim_poll();
      pool_trace();
    join_none
  endtask

  // +POOL_TRACE=<from>:<to>: LL_USED and HR_USED read every 16 cycles in that window and
  // printed beside the model's (a debug aid: the reads move the other polls)
  task pool_trace();
    longint from, to;
    string arg;
    if (!$value$plusargs("POOL_TRACE=%s", arg)) return;
    if ($sscanf(arg, "%d:%d", from, to) != 2) return;
    forever begin
      bit [31:0] ll, hr;
      bit err;
      longint at;
      int ll_was, hr_was;
      wait_cycles(16);
      if (sys.cycle < from || in_reset || sys.init_done !== 1'b1) continue;
      if (sys.cycle > to) return;
      at = model.adm_cycle;
      ll_was = model.ll_used;
      hr_was = model.hr_used;
      csr_read('h0088, ll, err);
      csr_read('h008C, hr, err);
      $display("POOL %0d..%0d LL_USED %0d HR_USED %0d, model %0d %0d before the reads, %0d %0d after",
               at, model.adm_cycle, ll[15:0], hr[15:0], ll_was, hr_was, model.ll_used, model.hr_used);
    end
  endtask

  // While RECLAIM may be above RECLAIM_ALLOW, read it every few cycles: the walker's frees
  // are not seen at the ports, and the read bounds the excess SHFREE takes (rc_observe).
  // Every 16th read is followed by a gap, so that the free-cell check gets the APB.
  task reclaim_poll();
    int reads = 0;
    forever begin
      bit [31:0] v;
      bit err, ok;
      longint from;
      wait_cycles(4);
      if (in_reset || reset_left > 0 || loopback || stf_status::dev_run || sys.init_done !== 1'b1 ||
          !model.rc_poll_due())
        continue;
      while (apb_busy || apb_want > 0) @(negedge sys.clk);  // the test's accesses first
      if (!model.rc_poll_due()) continue;
      apb_busy = 1;
      from = model.adm_cycle - 4;  // the read pipeline: RECLAIM of a cycle or two before
      apb.transfer(0, 16'h009C, 0, 0, v, err, ok);
      apb_busy = 0;
      apb_last = sys.cycle;
      if (in_reset || reset_left > 0) continue;
      if (!ok || err) stf_status::error("reclaim poll: RECLAIM read failed");
      model.rc_observe(int'(v[15:0]), from, model.adm_cycle + 1);
      if (++reads % 16 == 0) wait_cycles(24);
    end
  endtask

  // A port drain holds charges in the model: QDEPTH of each held queue, read every few
  // cycles, tells the model which frames the block's drain has released (drain_observe)
  task drain_poll();
    forever begin
      wait_cycles(4);
      if (in_reset || reset_left > 0 || loopback || stf_status::dev_run || sys.init_done !== 1'b1)
        continue;
      for (int qq = 0; qq < NUM_QUEUES; qq++) begin
        bit [31:0] d;
        bit err, ok;
        int u_before;
        if (!model.drain_poll_due(qq)) continue;
        while (apb_busy || apb_want > 0) @(negedge sys.clk);  // the test's accesses first
        if (!model.drain_poll_due(qq)) continue;
        u_before = model.u[qq];
        apb_busy = 1;
        apb.transfer(0, 16'('h2000 + 4 * qq), 0, 0, d, err, ok);
        apb_busy = 0;
        apb_last = sys.cycle;
        if (in_reset || reset_left > 0) break;
        if (!ok || err) stf_status::error($sformatf("drain poll: QDEPTH[%0d] read failed", qq));
        model.drain_observe(qq, int'(d[15:0]), u_before);
        @(negedge sys.clk);  // the APB free for the test between reads
      end
    end
  endtask

  // A SHFREE test a port drain left open, taken as admitted: QDEPTH of its queue tells
  // whether the block took its cells (model snapshots 3 cycles before the read and after
  // it; dr_probe_resolve)
  task open_probe();
    forever begin
      wait_cycles(1);
      if (in_reset || reset_left > 0 || loopback || stf_status::dev_run || sys.init_done !== 1'b1)
        continue;
      for (int qq = 0; qq < NUM_QUEUES; qq++) begin
        bit [31:0] d;
        bit err, ok;
        int v0[$], v1[$], dec0, dec1;
        stf_frame fs0[$], fs1[$];
        if (!model.dr_probe_due(qq)) continue;
        while (apb_busy || apb_want > 0) @(negedge sys.clk);
        if (!model.dr_probe_due(qq)) continue;
        apb_busy = 1;
        model.dr_probe_snap(qq, v0, fs0, dec0);
        wait_cycles(3);
        apb.transfer(0, 16'('h2000 + 4 * qq), 0, 0, d, err, ok);
        @(negedge sys.clk);
        model.dr_probe_snap(qq, v1, fs1, dec1);
        apb_busy = 0;
        apb_last = sys.cycle;
        if (in_reset || reset_left > 0) break;
        if (!ok || err) stf_status::error($sformatf("open probe: QDEPTH[%0d] read failed", qq));
        if (fs0 == fs1 && dec0 == dec1) model.dr_probe_resolve(qq, int'(d[15:0]), v0, v1, fs0);
      end
      // an open drain admission dropped at EOP: DT_LIMIT at SOP or not, from DROP[DT_LIMIT]
      if (model.dr_reason_due()) begin
        bit [31:0] d;
        bit err, ok;
        longint from;
        while (apb_busy || apb_want > 0) @(negedge sys.clk);
        if (model.dr_reason_due()) begin
          apb_busy = 1;
          from = model.adm_cycle;
          apb.transfer(0, 16'h3214, 0, 0, d, err, ok);
          apb_busy = 0;
          apb_last = sys.cycle;
          if (!ok || err) stf_status::error("open probe: DROP[5] read failed");
          else if (!in_reset && reset_left == 0 && model.dt_changed_at < from) model.dr_reason_resolve(int'(d));
        end
      end
      // a drained lossless frame's HEADROOM share, an open bucket: HR of the PG from PG_CELLS
      begin
        int src, tc, v0[$], v1[$], dec0, dec1;
        stf_frame fs0[$], fs1[$];
        bit [31:0] d;
        bit err, ok;
        if (!model.pg_probe_due(src, tc)) continue;
        while (apb_busy || apb_want > 0) @(negedge sys.clk);
        if (!model.pg_probe_due(src, tc)) continue;
        apb_busy = 1;
        model.pg_probe_snap(src, tc, v0, fs0, dec0);
        wait_cycles(3);
        apb.transfer(0, 16'('h9800 + 'h40 * src + 4 * tc), 0, 0, d, err, ok);
        @(negedge sys.clk);
        model.pg_probe_snap(src, tc, v1, fs1, dec1);
        apb_busy = 0;
        apb_last = sys.cycle;
        if (in_reset || reset_left > 0) continue;
        if (!ok || err) stf_status::error($sformatf("open probe: PG_CELLS[%0d][%0d] read failed", src, tc));
        if (dec0 == dec1 && fs0 == fs1 && v0.size() == v1.size())
          model.pg_probe_resolve(src, tc, int'(d[31:16]), v0, v1, fs0);
      end
    end
  endtask

  task wait_cycles(int n);
    repeat (n) @(negedge sys.clk);
  endtask

  // Reset the block for n cycles, then wait for o_init_done
  task reset_dut(int n = 8, bit wait_init = 1);
    int limit = NUM_CELLS / NUM_BANKS + 2000;
    while (apb_busy) @(negedge sys.clk);  // the free-cell check's read ends first
    reset_left = n;
    while (reset_left > 0 || in_reset) @(negedge sys.clk);
    if (!wait_init || stf_status::dev_run) return;
    for (int c = 0; c < limit && sys.init_done !== 1'b1; c++) @(negedge sys.clk);
    if (sys.init_done !== 1'b1)
      stf_status::fail($sformatf("o_init_done not high %0d cycles after reset", limit));
    for (int c = 0; c < 100 && (ig_vif[0].tready !== 1'b1 || ig_vif[1].tready !== 1'b1); c++)
      @(negedge sys.clk);
  endtask

  // WRED and ECN: profile p (0 ... 7) and the profile a queue uses
  task wred_profile(int p, int wmin, int wmax, bit [31:0] ctl);
    csr_write('h5000 + 'h10 * p, wmin);
    csr_write('h5004 + 'h10 * p, wmax);
    csr_write('h5008 + 'h10 * p, ctl);
  endtask

  task wred_queue(int qq, int p);
    csr_write('h5800 + 4 * qq, p);
  endtask

  task csr_write(int addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    bit [31:0] rdata;
    bit err, ok, refuse, ll_reg;
    int decided;
    if (stf_status::dev_run) begin
      model.reg_write(addr, data, strb);
      return;
    end
    apb_want++;
    while (apb_busy) @(negedge sys.clk);
    apb_want--;
    apb_busy = 1;
    // LOSSLESS_TC and TC_QMAP: the rule is taken in the first access cycle (the setup
    // phase is the cycle after the next negative edge) and the model decides in that cycle
    ll_reg = (addr & 'hFFFC) inside {'h001C, 'h0020};
    if (ll_reg) begin
      @(negedge sys.clk);
      decided = model.ll_wr_decided;
      model.ll_write_at(addr, data, strb, sys.cycle + 3);
    end else begin
      refuse = model.write_would_refuse(addr, data, strb);
    end
    apb.transfer(1, 16'(addr), data, strb, rdata, err, ok);
    apb_busy = 0;
    apb_last = sys.cycle;
    if (!ok) stf_status::fail($sformatf("APB write 0x%04h: no PREADY", addr));
    if (ll_reg) begin
      if (model.ll_wr_decided != decided + 1)
        stf_status::fail($sformatf("write 0x%04h: the model did not take it in its cycle", addr));
      refuse = model.ll_wr_refused;
    end
    if (refuse != err && (addr & 'hFFFC) inside {'h001C, 'h0020})
      stf_status::soft_error($sformatf(
                             "write 0x%08h to 0x%04h: PSLVERR %0d, LOSSLESS_TC rule says %0d (model LL_USED %0d HR_USED %0d)",
                             data,
                             addr,
                             err,
                             refuse,
                             model.ll_used,
                             model.hr_used
                             ));
    last_write_err = err;
    if (!ll_reg) model.reg_write(addr, data, strb);
    if (addr == 'h0200 || (addr > 'h0200 && addr < 'h0200 + 4 * NUM_PORTS)) begin
      foreach (credit_view[i])
      if (credit_view[i] > model.credit_init[i]) credit_view[i] = model.credit_init[i];
    end
  endtask

  task csr_read(int addr, output bit [31:0] data, output bit err);
    bit ok;
    longint from;
    if (stf_status::dev_run) begin
      data = 0;
      err  = 0;
      return;
    end
    apb_want++;
    while (apb_busy) @(negedge sys.clk);
    apb_want--;
    apb_busy = 1;
    from = model.adm_cycle - 4;
    apb.transfer(0, 16'(addr), 0, 0, data, err, ok);
    apb_busy = 0;
    apb_last = sys.cycle;
    if (!ok) stf_status::fail($sformatf("APB read 0x%04h: no PREADY", addr));
    // a test's RECLAIM read bounds the excess as the poll's does
    if ((addr & 'hFFFC) == 'h009C && ok && !err && !in_reset && reset_left == 0)
      model.rc_observe(int'(data[15:0]), from, model.adm_cycle + 1);
  endtask

  function stf_frame new_frame(int src, int tc, port_map_t bitmap, int len,
                               frame_kind_e kind = FK_GOOD);
    return make_frame(next_id++, src, tc, bitmap, len, kind);
  endfunction

  function void send(stf_frame f, int src_port);
    igdrv[pipe_of(src_port)].send(f, src_port % PORTS_PER_PIPE);
  endfunction

  function bit drivers_busy();
    return igdrv[0].busy() || igdrv[1].busy();
  endfunction

  function bit monitors_busy();
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (igmon[p].cur != null) return 1;
      foreach (egmon[p].cur[i]) if (egmon[p].cur[i] != null) return 1;
    end
    return 0;
  endfunction

  // Wait until every frame sent has been delivered or dropped and the model is idle.
  // No beat moving for stall_limit cycles while work is left is a hang.
  task drain(int timeout = 300000, int stall_limit = 30000);
    longint start = sys.cycle;
    longint last_move = sys.cycle;
    int beats = 0;
    while (drivers_busy() || monitors_busy() || model.queued_frames > 0 ||
           model.events_pending() || !mac.idle()) begin
      int now_beats;
      @(negedge sys.clk);
      now_beats = egmon[0].beats_taken + egmon[1].beats_taken + igmon[0].beats_seen +
                  igmon[1].beats_seen;
      if (now_beats != beats) begin
        beats = now_beats;
        last_move = sys.cycle;
      end
      if (sys.cycle - start > timeout || sys.cycle - last_move > stall_limit) begin
        string where = "";
        for (int qq = 0; qq < NUM_QUEUES; qq++)
        if (model.q[qq].size() > 0) begin
          where = $sformatf(
              "; queue %0d holds %0d, first id %0d to port %0d",
              qq,
              model.q[qq].size(),
              model.q[qq][0].frame.id,
              model.q[qq][0].port
          );
          break;
        end
        stf_status::fail($sformatf(
                         "hang: %0d cycles without a beat (%0d since drain start): %0d frames queued, driver backlog %0d/%0d%s",
                         sys.cycle - last_move,
                         sys.cycle - start,
                         model.queued_frames,
                         igdrv[0].backlog(),
                         igdrv[1].backlog(),
                         where
                         ));
      end
    end
  endtask

  task check_reg(int addr, bit [31:0] want, string name, bit [31:0] mask = '1);
    bit [31:0] got;
    bit err;
    csr_read(addr, got, err);
    if (err)
      stf_status::soft_error($sformatf("%s (0x%04h): PSLVERR on a mapped register", name, addr));
    else if ((got & mask) !== (want & mask))
      stf_status::soft_error($sformatf(
                             "%s (0x%04h) = %0d (0x%h), expected %0d (0x%h)",
                             name,
                             addr,
                             got & mask,
                             got & mask,
                             want & mask,
                             want & mask
                             ));
  endtask

  // After the drain: every cell free, every tally zero, every counter as the model has it
  task final_checks();
    bit [31:0] v;
    bit err;
    string m = model.idle_error();
    checks.report_env();
    $display("%s", model.drain_report());
    $display("%s", model.rc_report());
    if (m != "") stf_status::soft_error({"model not idle after drain: ", m});
    // multicast reclaim lags the last copy: wait for the free count to settle
    for (int c = 0; c < 100; c++) begin
      csr_read('h0094, v, err);
      if (v[15:0] == 16'(NUM_CELLS - expect_leak)) break;
      wait_cycles(100);
    end
    check_reg('h0094, NUM_CELLS - expect_leak, "FREE_CELLS", 32'hFFFF);
    check_reg('h0084, 0, "SHARED_USED", 32'hFFFF);
    check_reg('h0088, 0, "LL_USED", 32'hFFFF);
    check_reg('h008C, 0, "HR_USED", 32'hFFFF);
    check_reg('h0090, 0, "MC_USED", 32'hFFFF);
    check_reg('h0080, model.shfree(), "SHFREE", 32'hFFFF);
    check_reg('h0098, model.leaked, "LEAKED", 32'hFFFF);
    check_reg('h009C, 0, "RECLAIM", 32'hFFFF);
    for (int qq = 0; qq < NUM_QUEUES; qq++)
      check_reg('h2000 + 4 * qq, 0, $sformatf("QDEPTH[%0d]", qq), 32'hFFFF);
    check_counters();
    check_stats();
    check_reclaim_peak();
    stf_status::checkpoint();
  endtask

  // ------------------------------------------------------------------ statistics

  // A 64-bit counter: the low word latches the high word, read next
  task read64(int addr, output longint value, output bit err);
    bit [31:0] lo, hi;
    bit err_lo, err_hi;
    csr_read(addr, lo, err_lo);
    csr_read(addr + 4, hi, err_hi);
    value = {hi, lo};
    err = err_lo || err_hi;
  endtask

  task check64(int addr, longint want, string name, string group);
    longint got;
    bit err;
    if (stats_skip.exists(group)) return;
    read64(addr, got, err);
    stats_checked++;
    if (err) stf_status::soft_error($sformatf("%s (0x%04h): PSLVERR", name, addr));
    else if (got != want)
      stf_status::soft_error($sformatf(
                             "%s (0x%04h) = %0d, model %0d", name, addr, got, want));
  endtask

  function void skip_stats(string group, string reason);
    stats_skip[group] = reason;
  endfunction

  // Every per-queue and per-port counter, DROP64 and the error counters, XOFF_CNT and
  // PAUSE_CNT against the model (lag 16 cycles, 48 for the swept PFC counts)
  task check_stats();
    string names_q[7] = '{"ENQ_FRAMES", "ENQ_BYTES", "TX_FRAMES", "TX_BYTES", "DROP_FRAMES",
                          "DROP_BYTES", "ECN_FRAMES"};
    string names_p[6] = '{"RX_FRAMES", "RX_BYTES", "TX_FRAMES", "TX_BYTES", "DROP_FRAMES",
                          "DROP_BYTES"};
    longint errs[8];
    if (!stats_on) begin
      $display("STATS counter check off in this test");
      return;
    end
    if (!check_xoff && !stats_skip.exists("XOFF_CNT"))
      skip_stats("XOFF_CNT", "o_pfc_xoff not predicted (XOFF check off)");
    foreach (stats_skip[g]) $display("STATS %s not checked: %s", g, stats_skip[g]);
    stats_checked = 0;
    wait_cycles(60);
    for (int qq = 0; qq < NUM_QUEUES; qq++) begin
      for (int k = 0; k < 7; k++)
      check64('h6000 + 'h40 * qq + 8 * k, model.q_cnt[qq][k], $sformatf("Q_%s[%0d]", names_q[k], qq),
              (qq >= NUM_UC_QUEUES) ? "Q_CNT_MC" : "Q_CNT");
      check64('h6000 + 'h40 * qq + 'h38, 0, $sformatf("Q_CNT[%0d][7]", qq), "Q_CNT");
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int k = 0; k < 6; k++)
      check64('h9000 + 'h40 * i + 8 * k, model.p_cnt[i][k], $sformatf("P_%s[%0d]", names_p[k], i),
              "P_CNT");
      check64('h9000 + 'h40 * i + 'h30, 0, $sformatf("P_CNT[%0d][6]", i), "P_CNT");
      check64('h9000 + 'h40 * i + 'h38, 0, $sformatf("P_CNT[%0d][7]", i), "P_CNT");
    end
    for (int r = 0; r < NUM_DROP_REASONS; r++)
      check64('h9400 + 8 * r, model.drop_cnt[r], $sformatf("DROP64[%0d]", r), "DROP64");
    for (int mm = 0; mm < 4; mm++)
      check64('h94A0 + 8 * mm, expect_uncorr[mm], $sformatf("ECC_UNCORR64[%0d]", mm), "ERR64");
    errs = '{0, 0, 0, model.sup_src, model.sup_dis, model.cpy_drop, expect_credit_ovf,
             model.frames_cut};
    for (int k = 0; k < 8; k++)
      if (k != 2 || !audit_unchecked)
        check64('h94C0 + 8 * k, errs[k], $sformatf("error counter 0x%04h", 'h94C0 + 8 * k), "ERR64");
    check64('h9470, model.cpy_wred, "CPY_WRED64", "ERR64");
    wait_cycles(48);
    for (int i = 0; i < NUM_PORTS; i++)
    for (int g = 0; g < NUM_TC; g++) begin
      check64('hA000 + 'h80 * i + 8 * g, model.xoff_cnt[i][g], $sformatf("XOFF_CNT[%0d][%0d]", i, g),
              "XOFF_CNT");
      check64('hA040 + 'h80 * i + 8 * g, model.pause_cnt[i][g],
              $sformatf("PAUSE_CNT[%0d][%0d]", i, g), "PAUSE_CNT");
    end
    $display("STATS %0d 64-bit counters read against the model", stats_checked);
  endtask

  // RECLAIM's peak lies between the peaks of the model's bounds; an admission the bounds
  // left open and nothing resolved was not predicted
  task check_reclaim_peak();
    bit [31:0] v;
    bit err;
    csr_read('h009C, v, err);
    $display("RECLAIM peak %0d cells (RECLAIM_ALLOW %0d), model bounds' peaks %0d .. %0d", v[31:16],
             model.RECLAIM_ALLOW, model.rc_lo_peak, model.rc_hi_peak);
    if (int'(v[31:16]) > model.rc_hi_peak || int'(v[31:16]) < model.rc_lo_peak)
      stf_status::soft_error($sformatf("RECLAIM peak %0d outside the model's %0d .. %0d", v[31:16],
                                       model.rc_lo_peak, model.rc_hi_peak));
    if (model.rc_open_uc.size() + model.rc_open_cpy.size() > 0)
      stf_status::soft_error($sformatf("%0d admissions left open by the reclaim bounds not resolved",
                                       model.rc_open_uc.size() + model.rc_open_cpy.size()));
  endtask

  task check_counters();
    for (int i = 0; i < NUM_PORTS; i++) begin
      check_reg('h3000 + 'h10 * i, model.rx_frames[i], $sformatf("RX_FRAMES[%0d]", i));
      check_reg('h3004 + 'h10 * i, model.tx_frames[i], $sformatf("TX_FRAMES[%0d]", i));
      check_reg('h3008 + 'h10 * i, model.drop_frames[i], $sformatf("DROP_FRAMES[%0d]", i));
    end
    for (int r = 1; r < NUM_DROP_REASONS; r++)
      check_reg('h3200 + 4 * r, model.drop_cnt[r], $sformatf("DROP[%0d]", r));
    check_reg('h3350, model.sup_src, "SUP_SRC");
    check_reg('h3354, model.sup_dis, "SUP_DIS");
    check_reg('h3358, model.cpy_drop, "CPY_DROP");
    check_reg('h3364, model.cpy_wred, "CPY_WRED");
    check_reg('h335C, expect_credit_ovf, "CREDIT_OVF");
    check_reg('h3340, 0, "DBL_FREE");
    check_reg('h3344, 0, "DBL_ALLOC");
    if (!audit_unchecked) check_reg('h334C, 0, "AUDIT_ERR");
    for (int mm = 0; mm < 4; mm++)
      check_reg('h3304 + 8 * mm, expect_uncorr[mm], $sformatf("ECC_UNCORR[%0d]", mm));
    check_reg('h3360, model.frames_cut, "Q_CUT");
  endtask

  function void print_drops();
    string s = "";
    for (int r = 1; r < NUM_DROP_REASONS; r++)
    if (model.drop_cnt[r] > 0) s = {s, $sformatf(" %s=%0d", drop_e'(r), model.drop_cnt[r])};
    $display("MODEL frames kept %0d, copies %0d, drops:%s, SUP_SRC %0d SUP_DIS %0d CPY_DROP %0d",
             model.frames_kept, model.copies_planned, (s == "") ? " none" : s, model.sup_src,
             model.sup_dis, model.cpy_drop);
  endfunction
endclass
