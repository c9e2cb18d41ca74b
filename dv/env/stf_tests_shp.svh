// Top-level tests: token-bucket shapers per queue and port. Expected bytes are worked
// from RATE, BURST and the refresh-wheel bound of the interface specification; bytes are
// those charged (length + OVERHEAD) of frames whose first egress beat is in the window.

class stf_tests_shp extends stf_test_base;
  localparam int OVERHEAD = 20;  // SHP_OVERHEAD from reset
  // Dequeue to first egress beat (scheduler, read loop, ROB, egress register) and a frame
  // of another queue of the port in progress; both window edges
  localparam int EDGE_CYCLES = 64;

  function new(stf_env env);
    super.new(env);
  endfunction

  virtual task run_case(string test, output bit found);
    found = 1;
    case (test)
      "shaper_queue_rate": shaper_queue_rate();
      "shaper_port_rate": shaper_port_rate();
      "shaper_burst": shaper_burst();
      "shaper_sp_dwrr": shaper_sp_dwrr();
      "shaper_pause_drain": shaper_pause_drain();
      default: found = 0;
    endcase
  endtask

  // ------------------------------------------------------------------ helpers

  // Refresh period K: buckets per pipe PPP x (QPP + 3), rounded up to a power of two
  function int wheel_k();
    int buckets = PORTS_PER_PIPE * (QUEUES_PER_PORT + 3);
    int k = 1;
    while (k < buckets) k *= 2;
    return k;
  endfunction

  // RATE = round(R x 65,536 / 425,000,000), R in b/s; a rate that rounds to 0 is 1 (0 is
  // unlimited)
  function int rate_reg(real gbps);
    int r = $rtoi(gbps * 1.0e9 * 65536.0 / 425.0e6 + 0.5);
    return (r == 0) ? 1 : r;
  endfunction

  // Bytes a cycle of a RATE value
  function real rate_bytes(int rate);
    return real'(rate) / 524288.0;
  endfunction

  // BURST first; the RATE write waits K cycles, so that the unlimited bucket holds T at
  // the new BURST when it is given its rate (it starts full)
  task set_queue_shaper(int qq, real gbps, int burst = 16384);
    env.csr_write('h4004 + 'h10 * qq, burst);
    env.wait_cycles(wheel_k() + 2);
    env.csr_write('h4000 + 'h10 * qq, rate_reg(gbps));
  endtask

  task set_port_shaper(int port, real gbps, int burst = 16384);
    env.csr_write('h4C04 + 'h10 * port, burst);
    env.wait_cycles(wheel_k() + 2);
    env.csr_write('h4C00 + 'h10 * port, rate_reg(gbps));
  endtask

  task unshape_all();
    for (int qq = 0; qq < NUM_QUEUES; qq++)
      if (env.model.reg_value('h4000 + 'h10 * qq) != env.model.SHP_UNLIMITED)
        env.csr_write('h4000 + 'h10 * qq, env.model.SHP_UNLIMITED);
    for (int i = 0; i < NUM_PORTS; i++)
      if (env.model.reg_value('h4C00 + 'h10 * i) != env.model.SHP_UNLIMITED)
        env.csr_write('h4C00 + 'h10 * i, env.model.SHP_UNLIMITED);
  endtask

  // Frames from src to (port, tc) at load_pct of line rate for `cycles` of wire time
  function int feed(int src, int port, int tc, int load_pct, int cycles, int max_len = 1500);
    longint budget = (longint'(cycles) * LINE_TOKENS * load_pct) / (100 * BYTE_COST);
    longint bytes = 0;
    int n = 0;
    set_load(src, load_pct);
    while (bytes < budget) begin
      stf_frame f = env.new_frame(src, tc, port_map_t'(1) << port, urange(64, max_len));
      env.send(f, src);
      bytes += f.length() + WIRE_OVERHEAD;
      n++;
    end
    return n;
  endfunction

  // Wait until win_end, noting whether each queue of qs held a frame throughout [win_start, win_end)
  task watch_backlog(int qs[$], longint win_start, longint win_end, ref bit backlogged[$]);
    backlogged.delete();
    foreach (qs[k]) backlogged.push_back(1);
    while (env.sys.cycle < win_end) begin
      if (env.sys.cycle >= win_start)
        foreach (qs[k]) if (env.model.q[qs[k]].size() == 0) backlogged[k] = 0;
      env.wait_cycles(10);
    end
  endtask

  // Shaped bytes of a bucket over n cycles, backlogged and limited by that bucket alone:
  // R_B x n within the wheel lag (K x R_B), one overdrawn frame (lmax + OVERHEAD), and the
  // dequeue-to-egress spread at the edges (EDGE_CYCLES and a frame of another queue)
  function void check_rate(string what, longint bytes, int rate, longint n, int lmax, int other_lmax);
    real rb = rate_bytes(rate);
    real want = rb * real'(n);
    real edge_cycles = EDGE_CYCLES + real'(other_lmax + WIRE_OVERHEAD) * BYTE_COST / LINE_TOKENS;
    real tol = real'(wheel_k()) * rb + real'(lmax + OVERHEAD) + 2.0 * edge_cycles * rb;
    $display("SHAPER %s: %0d bytes in %0d cycles (%0.3f Gb/s), expected %0.0f +- %0.0f (%0.3f Gb/s)", what,
             bytes, n, stf_eg_meter::gbps(bytes, n), want, tol, stf_eg_meter::gbps(longint'(want), n));
    if (real'(bytes) > want + tol || real'(bytes) < want - tol)
      stf_status::soft_error($sformatf("%s: %0d bytes in %0d cycles, expected %0.0f +- %0.0f", what,
                                       bytes, n, want, tol));
  endfunction

  // ------------------------------------------------------------------ shaper_queue_rate

  // Three queues of one port shaped at 1, 5 and 12.5 Gb/s, each fed at about twice its
  // rate: each queue's bytes over the window at its rate within the bound
  task shaper_queue_rate();
    int port = 1;
    int tcs[3] = '{0, 2, 6};
    real gbps[3] = '{1.0, 5.0, 12.5};
    int loads[3] = '{10, 40, 100};  // percent of 25 Gb/s offered
    int srcs[3] = '{2, PORTS_PER_PIPE + 1, PORTS_PER_PIPE + 2};
    int qs[$];
    bit backlogged[$];
    longint win_start, win_end;
    bit [2:0] fed;
    // A shaped queue does not take its DWRR quantum share (Shapers): the environment's
    // share check is off here
    env.checks.dwrr_on = 0;
    // BURST 4,096 >= K x R_B + L for each: the lower bound holds, and the bursts are spent
    // (the port is no longer shared at line rate) well before the window
    foreach (tcs[k]) begin
      qs.push_back(env.model.uc_queue(port, tcs[k]));
      set_queue_shaper(qs[k], gbps[k], 4096);
    end
    // +SHP_QUEUES=<mask> feeds only those of the three (diagnosis); +SHP_TRACE prints
    // SHP_TOKENS of the three every 500 cycles
    if (!$value$plusargs("SHP_QUEUES=%d", fed)) fed = 7;
    foreach (tcs[k]) if (fed[k]) void'(feed(srcs[k], port, tcs[k], loads[k], 56000));
    win_start = env.sys.cycle + 12000;  // 1 Gb/s fed 2.5: its burst spent in 9,300 cycles
    win_end = win_start + 40000;
    if ($test$plusargs("SHP_TRACE"))
      for (int c = 0; c < 20; c++) begin
        bit [31:0] t[3];
        bit err;
        foreach (qs[k]) env.csr_read('h4008 + 'h10 * qs[k], t[k], err);
        $display("SHP_TRACE %0d: tokens %0d / %0d / %0d, depth %0d / %0d / %0d", env.sys.cycle,
                 int'(t[0]), int'(t[1]), int'(t[2]), env.model.q[qs[0]].size(),
                 env.model.q[qs[1]].size(), env.model.q[qs[2]].size());
        env.wait_cycles(500);
      end
    watch_backlog(qs, win_start, win_end + 200, backlogged);
    foreach (qs[k]) begin
      if (!fed[k]) continue;
      if (!backlogged[k]) stf_status::soft_error($sformatf("queue %0d not backlogged through the window", qs[k]));
      check_rate($sformatf("queue %0d (TC %0d) at %0.1f Gb/s", qs[k], tcs[k], gbps[k]),
                 env.sb.meter.queue_charged(qs[k], win_start, win_end, OVERHEAD), rate_reg(gbps[k]),
                 win_end - win_start, 1500, 1500);
    end
    unshape_all();
    run_traffic();
    env.print_drops();
    env.final_checks();
  endtask

  // ------------------------------------------------------------------ shaper_port_rate

  // A port shaped at 10 Gb/s: an SP queue offered 2.5 Gb/s gets all of it first, three
  // backlogged DWRR queues share the rest equally; the port's bytes at its rate
  task shaper_port_rate();
    int port = PORTS_PER_PIPE + 1;
    int sp_tc = 7;
    int tcs[3] = '{0, 1, 2};
    int srcs[3] = '{0, 2, PORTS_PER_PIPE};
    int sp_src = PORTS_PER_PIPE + 3;
    int sp_q = env.model.uc_queue(port, sp_tc);
    int qs[$];
    bit backlogged[$];
    longint win_start, win_end;
    longint port_bytes, sp_bytes, sp_offered, dwrr_total;
    longint share[3];
    int worst = 0;
    // A shaped queue does not take its DWRR quantum share (Shapers): the environment's
    // share check is off here
    env.checks.dwrr_on = 0;
    set_port_shaper(port, 10.0);
    env.csr_write('h1000 + 'h10 * sp_q, 32'h10);  // SP
    foreach (tcs[k]) qs.push_back(env.model.uc_queue(port, tcs[k]));
    foreach (tcs[k]) void'(feed(srcs[k], port, tcs[k], 40, 50000));
    void'(feed(sp_src, port, sp_tc, 10, 50000));
    win_start = env.sys.cycle + 8000;
    win_end = win_start + 40000;
    watch_backlog(qs, win_start, win_end + 200, backlogged);
    foreach (qs[k]) if (!backlogged[k]) stf_status::soft_error($sformatf("DWRR queue %0d not backlogged", qs[k]));
    port_bytes = env.sb.meter.port_charged(port, win_start, win_end, OVERHEAD);
    sp_bytes = env.sb.meter.queue_charged(sp_q, win_start, win_end, OVERHEAD);
    check_rate($sformatf("port %0d at 10 Gb/s", port), port_bytes, rate_reg(10.0), win_end - win_start, 1500, 0);
    // SP: every frame offered leaves at once (2.5 of 10 Gb/s): its bytes are its offer
    sp_offered = (longint'(win_end - win_start) * LINE_TOKENS * 10) / (100 * BYTE_COST);
    $display("SHAPER SP queue %0d: %0d bytes, offered about %0d", sp_q, sp_bytes, sp_offered);
    // the driver's bucket holds about 600 bytes of slack; a frame at each edge
    if (sp_bytes < sp_offered - 3 * (1500 + OVERHEAD) || sp_bytes > sp_offered + 3 * (1500 + OVERHEAD))
      stf_status::soft_error($sformatf("SP queue sent %0d bytes in the window, offered %0d", sp_bytes, sp_offered));
    if (env.model.q[sp_q].size() > 4)
      stf_status::soft_error($sformatf("SP queue holds %0d frames: not served first", env.model.q[sp_q].size()));
    // deficits count frame lengths (no OVERHEAD): shares in lengths, equal quanta
    dwrr_total = 0;
    foreach (qs[k]) begin
      share[k] = env.sb.meter.queue_bytes(qs[k], win_start, win_end);
      dwrr_total += share[k];
    end
    foreach (qs[k]) begin
      int dev = int'(share[k] - dwrr_total / 3);
      if (dev < 0) dev = -dev;
      if (dev > worst) worst = dev;
    end
    $display("SHAPER port %0d DWRR shares %0d / %0d / %0d of %0d, worst deviation %0d (bound 9,216)",
             port, share[0], share[1], share[2], dwrr_total, worst);
    if (worst > MAX_FRAME_BYTES)
      stf_status::soft_error($sformatf("DWRR shares inside the port rate off by %0d bytes", worst));
    unshape_all();
    run_traffic();
    env.print_drops();
    env.final_checks();
  endtask

  // ------------------------------------------------------------------ shaper_burst

  // After idle a queue sends at most BURST + one frame at line rate, then its rate
  task shaper_burst();
    int port = 2;
    int tc = 1;
    int qq = env.model.uc_queue(port, tc);
    int burst = 32768;
    real gbps = 2.0;
    int rate = rate_reg(gbps);
    real rb = rate_bytes(rate);
    int srcs[2] = '{3, PORTS_PER_PIPE + 3};
    longint t0, worst_excess = -1000000;
    longint early;
    stf_eg_rec recs[$];
    // A shaped queue does not take its DWRR quantum share (Shapers): the environment's
    // share check is off here
    env.checks.dwrr_on = 0;
    set_queue_shaper(qq, gbps, burst);  // from unlimited: the bucket starts full
    env.wait_cycles(2000);
    foreach (srcs[k]) void'(feed(srcs[k], port, tc, 100, 15000));
    for (int c = 0; c < 5000 && env.sb.meter.by_queue[qq].size() == 0; c++) env.wait_cycles(1);
    env.wait_cycles(40000);
    t0 = env.sb.meter.queue_first(qq, 0);
    recs = env.sb.meter.by_queue[qq];
    // every prefix [t0, t0 + n): bytes <= R_B (n + K) + BURST + L
    begin
      longint sum = 0;
      foreach (recs[i]) begin
        real bound;
        sum += recs[i].bytes + OVERHEAD;
        // dequeue-to-egress spread of the first frame against this one: EDGE_CYCLES
        bound = rb * real'(recs[i].first_taken - t0 + 1 + wheel_k() + EDGE_CYCLES) + burst + 1500 + OVERHEAD;
        if (longint'(real'(sum) - bound) > worst_excess) worst_excess = longint'(real'(sum) - bound);
      end
    end
    // the burst goes at line rate: BURST - one frame within its wire time and the edges
    early = env.sb.meter.queue_charged(qq, t0, t0 + (burst * BYTE_COST) / LINE_TOKENS + 2 * EDGE_CYCLES + 400, OVERHEAD);
    $display("SHAPER burst: queue %0d, BURST %0d at %0.1f Gb/s: %0d bytes within the burst's wire time; worst prefix %0d bytes against R_B (n + K) + BURST + L",
             qq, burst, gbps, early, worst_excess);
    if (worst_excess > 0)
      stf_status::soft_error($sformatf("queue sent %0d bytes more than R_B (n + K) + BURST + L", worst_excess));
    if (early < burst - 1500 - OVERHEAD)
      stf_status::soft_error($sformatf("only %0d bytes of the %0d burst at line rate", early, burst));
    // then its rate
    check_rate("burst queue after the burst", env.sb.meter.queue_charged(qq, t0 + 10000, t0 + 38000, OVERHEAD),
               rate, 28000, 1500, 0);
    unshape_all();
    run_traffic();
    env.print_drops();
    env.final_checks();
  endtask

  // ------------------------------------------------------------------ shaper_sp_dwrr

  // A shaped SP queue (5 Gb/s, backlogged) leaves the rest of the line to three DWRR
  // queues with quanta 1:1:2, whose shares stay within one maximum frame
  task shaper_sp_dwrr();
    int port = 3;
    int sp_tc = 7;
    int sp_q = env.model.uc_queue(port, sp_tc);
    int tcs[3] = '{0, 1, 2};
    int quanta[3] = '{1536, 1536, 3072};
    int srcs[3] = '{1, PORTS_PER_PIPE, PORTS_PER_PIPE + 2};
    int sp_src = 2;
    int qs[$];
    bit backlogged[$];
    longint win_start, win_end, sp_bytes, total, dwrr_total;
    longint share[3];
    int worst = 0;
    // A shaped queue does not take its DWRR quantum share (Shapers): the environment's
    // share check is off here
    env.checks.dwrr_on = 0;
    set_queue_shaper(sp_q, 5.0, 4096);  // burst spent in 2,800 cycles at 10 Gb/s offered
    env.csr_write('h1000 + 'h10 * sp_q, 32'h10);
    foreach (tcs[k]) begin
      qs.push_back(env.model.uc_queue(port, tcs[k]));
      env.csr_write('h1008 + 'h10 * qs[k], quanta[k]);
    end
    qs.push_back(sp_q);
    foreach (tcs[k]) void'(feed(srcs[k], port, tcs[k], 60, 50000));
    void'(feed(sp_src, port, sp_tc, 40, 50000));
    win_start = env.sys.cycle + 8000;
    win_end = win_start + 40000;
    watch_backlog(qs, win_start, win_end + 200, backlogged);
    foreach (qs[k]) if (!backlogged[k]) stf_status::soft_error($sformatf("queue %0d not backlogged", qs[k]));
    sp_bytes = env.sb.meter.queue_charged(sp_q, win_start, win_end, OVERHEAD);
    check_rate($sformatf("SP queue %0d at 5 Gb/s", sp_q), sp_bytes, rate_reg(5.0), win_end - win_start, 1500, 1500);
    total = env.sb.meter.port_charged(port, win_start, win_end, OVERHEAD);
    dwrr_total = 0;
    foreach (tcs[k]) begin
      share[k] = env.sb.meter.queue_bytes(qs[k], win_start, win_end);
      dwrr_total += share[k];
    end
    foreach (tcs[k]) begin
      int dev = int'(share[k] - (dwrr_total * quanta[k]) / 6144);
      if (dev < 0) dev = -dev;
      if (dev > worst) worst = dev;
    end
    $display("SHAPER SP/DWRR port %0d: %0d wire bytes of line %0d; DWRR bytes %0d / %0d / %0d (quanta 1:1:2), worst deviation %0d (bound 9,216)",
             port, total, (longint'(win_end - win_start) * LINE_TOKENS) / BYTE_COST, share[0], share[1], share[2], worst);
    if (total < (longint'(win_end - win_start) * LINE_TOKENS) / BYTE_COST - 4 * (1500 + OVERHEAD))
      stf_status::soft_error("the port left line rate unused while its DWRR queues were backlogged");
    if (worst > MAX_FRAME_BYTES)
      stf_status::soft_error($sformatf("DWRR shares beside a shaped SP queue off by %0d bytes", worst));
    unshape_all();
    run_traffic();
    env.print_drops();
    env.final_checks();
  endtask

  // ------------------------------------------------------------------ shaper_pause_drain

  // A shaped lossless queue paused long enough to fill its bucket sends at most BURST + L
  // at once after the pause, then its rate while backlogged; a disabled port drains its
  // shaped queue at drain speed, not at the shaped rate. The queue is fed at line rate (PFC
  // stops its source) so that it stays backlogged; the rate is checked over the longest
  // backlogged stretch of the window, at least 4,000 cycles.
  task shaper_pause_drain();
    int port = 1;
    int tc = 3;
    int qq = env.model.uc_queue(port, tc);
    int src = PORTS_PER_PIPE + 1;
    int burst = 16384;
    real gbps = 5.0;
    int rate = rate_reg(gbps);
    real rb = rate_bytes(rate);
    longint r0, excess = -1000000, sum = 0;
    longint win_from, win_to, run_from = -1, best_from = -1, best_to = -1;
    int port_d = PORTS_PER_PIPE + 2;
    int qd = env.model.uc_queue(port_d, 0);
    int src_d = 2;
    longint dis_at, freed_at = -1;
    int v, held_bytes = 0;
    stf_eg_rec recs[$];
    // A shaped queue does not take its DWRR quantum share (Shapers): the environment's
    // share check is off here
    env.checks.dwrr_on = 0;
    set_queue_shaper(qq, gbps, burst);
    void'(feed(src, port, tc, 100, 12000));  // about 88 KB: more than the queue sends here
    env.wait_cycles(8000);
    pause_tc_on(port, tc);
    env.wait_cycles(15000);  // BURST / R_B = 11,100 cycles: bucket full
    env.pause.set(port, tc, 0);
    r0 = env.sys.cycle + 1;
    // backlogged stretches of the queue (a frame held in the model's queue) within the
    // rate window [r0 + 5,000, r0 + 12,000)
    win_from = r0 + 5000;
    win_to = r0 + 12000;
    while (env.sys.cycle < win_to) begin
      longint c = env.sys.cycle;
      if (c >= win_from) begin
        if (env.model.q[qq].size() > 0) begin
          if (run_from < 0) run_from = c;
          if (c + 10 - run_from > best_to - best_from) begin
            best_from = run_from;
            best_to = (c + 10 < win_to) ? c + 10 : win_to;
          end
        end else begin
          run_from = -1;
        end
      end
      env.wait_cycles(10);
    end
    recs = env.sb.meter.by_queue[qq];
    foreach (recs[i]) begin
      real bound;
      if (recs[i].first_taken < r0) continue;
      sum += recs[i].bytes + OVERHEAD;
      bound = rb * real'(recs[i].first_taken - r0 + 1 + wheel_k() + EDGE_CYCLES) + burst + 1500 + OVERHEAD;
      if (longint'(real'(sum) - bound) > excess) excess = longint'(real'(sum) - bound);
    end
    $display("SHAPER pause: after the pause %0d bytes in 12,000 cycles; worst prefix %0d bytes against R_B (n + K) + BURST + L; first %0d cycles %0d bytes",
             sum, excess, 3000, env.sb.meter.queue_charged(qq, r0, r0 + 3000, OVERHEAD));
    if (excess > 0) stf_status::soft_error($sformatf("after the pause %0d bytes over R_B (n + K) + BURST + L", excess));
    if (env.sb.meter.queue_charged(qq, r0, r0 + 3000, OVERHEAD) < burst - 1500 - OVERHEAD)
      stf_status::soft_error("the bucket filled in the pause was not sent at once after it");
    $display("SHAPER pause: queue backlogged over [r0 + %0d, r0 + %0d) of the window [r0 + 5000, r0 + 12000)",
             best_from - r0, best_to - r0);
    if (best_to - best_from < 4000)
      stf_status::soft_error($sformatf("lossless queue backlogged for %0d cycles of the rate window, 4,000 needed",
                                       best_to - best_from));
    else
      check_rate("lossless queue after its burst, backlogged", env.sb.meter.queue_charged(qq, best_from, best_to, OVERHEAD),
                 rate, best_to - best_from, 1500, 0);
    // disabled port: 0.5 Gb/s queue with a backlog drains at drain speed
    set_queue_shaper(qd, 0.5);
    void'(feed(src_d, port_d, 0, 100, 6000));
    wait_sent(200);
    foreach (env.model.q[qd][i]) held_bytes += env.model.q[qd][i].frame.length() + OVERHEAD;
    env.csr_write('h0018, ~(32'h1 << port_d) & ((32'h1 << NUM_PORTS) - 1));
    dis_at = env.sys.cycle;
    for (int c = 0; c < 30000; c += 20) begin
      read_reg('h2000 + 4 * qd, v);
      if (v == 0) begin
        freed_at = env.sys.cycle;
        break;
      end
      env.wait_cycles(20);
    end
    $display("SHAPER drain: %0d bytes queued at 0.5 Gb/s (%0.0f cycles at that rate) drained in %0d cycles",
             held_bytes, real'(held_bytes) / rate_bytes(rate_reg(0.5)), freed_at - dis_at);
    if (freed_at < 0) stf_status::soft_error("disabled port's shaped queue not drained in 30,000 cycles");
    else if (real'(freed_at - dis_at) > 0.25 * real'(held_bytes) / rate_bytes(rate_reg(0.5)))
      stf_status::soft_error("disabled port drained at its shaped rate");
    env.csr_write('h0018, (32'h1 << NUM_PORTS) - 1);
    env.sb.disable_cut_port.delete();
    unshape_all();
    run_traffic();
    env.print_drops();
    env.final_checks();
  endtask
endclass
