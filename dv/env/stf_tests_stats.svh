// Top-level tests: Statistics (64-bit counters, watermarks, audit with known leaks,
// LOSSLESS_TC rules, lag of pool and threshold writes).

class stf_tests_stats extends stf_test_base;
  localparam int HIST = 256;
  longint rx_hist[HIST];  // counter_read_atomic: the model's RX_BYTES[0] by cycle
  longint target_bytes;

  function new(stf_env env);
    super.new(env);
  endfunction

  // Runs the named test if it belongs to this area
  virtual task run_case(string test, output bit found);
    found = 1;
    case (test)
      "counters_full_rate": counters_full_rate();
      "counter_read_atomic": counter_read_atomic();
      "counter_read_forward": counter_read_forward();
      "hr_watermark": hr_watermark();
      "audit_known_leak": audit_known_leak();
      "lossless_tc_limit": lossless_tc_limit();
      "lossless_tc_window": lossless_tc_window();
      "lossless_share_queue": lossless_share_queue();
      "reg_write_lag": reg_write_lag();
      "giant_len_sat": giant_len_sat();
      default: found = 0;
    endcase
  endtask

  task read64(int addr, output longint value);
    bit err;
    env.read64(addr, value, err);
    if (err) stf_status::soft_error($sformatf("PSLVERR reading the counter at 0x%04h", addr));
  endtask

  // 64-byte frames on all ports at line rate, 10 % bad, 20 % two-copy multicast: every
  // counter event at full rate. MACs drain at twice line rate so that no queue backs up
  // (copy checks stay far from their thresholds). Totals are checked against the
  // stimulus as well as the model.
  task counters_full_rate();
    int perm[NUM_PORTS];
    int sent = 0, bad = 0, mc = 0;
    longint sum_rx = 0, sum_drop = 0, sum_mc_enq = 0, v;
    foreach (perm[i]) perm[i] = i;
    shuffle(perm);
    for (int i = 0; i < NUM_PORTS; i++) env.mac.rate_tokens[i] = 2 * LINE_TOKENS;
    for (int src = 0; src < NUM_PORTS; src++) begin
      longint budget = (longint'(10000) * LINE_TOKENS) / BYTE_COST;
      longint bytes = 0;
      set_load(src, 100);
      while (bytes < budget) begin
        frame_kind_e kind = FK_GOOD;
        port_map_t bm = port_map_t'(1) << perm[src];
        int tc = urange(0, NUM_TC - 1);
        stf_frame f;
        if (urange(0, 99) < 10) begin
          case (urange(0, 3))
            0: kind = FK_ERR;
            1: kind = FK_RUNT;
            2: kind = FK_TRUNC;
            default: kind = FK_BAD_KEEP;
          endcase
          bad++;
        end else if (urange(0, 99) < 20) begin
          int a, b;
          do a = urange(0, NUM_PORTS - 1); while (a == src);
          do b = urange(0, NUM_PORTS - 1); while (b == src || b == a);
          bm = (port_map_t'(1) << a) | (port_map_t'(1) << b);
          tc = lossy_tc();  // lossless TCs take no multicast
          mc++;
        end
        f = env.new_frame(src, tc, bm, 64, kind);
        env.send(f, src);
        sent++;
        bytes += f.length() + WIRE_OVERHEAD;
      end
    end
    run_traffic();
    env.print_drops();
    env.wait_cycles(50);
    for (int i = 0; i < NUM_PORTS; i++) begin
      read64('h9000 + 'h40 * i, v);
      sum_rx += v;
      read64('h9000 + 'h40 * i + 'h20, v);
      sum_drop += v;
    end
    for (int qq = NUM_UC_QUEUES; qq < NUM_QUEUES; qq++) begin
      read64('h6000 + 'h40 * qq, v);
      sum_mc_enq += v;
    end
    $display("FULL_RATE %0d frames sent (%0d bad, %0d two-copy multicast): RX_FRAMES sum %0d, DROP_FRAMES sum %0d, multicast Q_ENQ_FRAMES sum %0d",
             sent, bad, mc, sum_rx, sum_drop, sum_mc_enq);
    if (sum_rx != sent)
      stf_status::soft_error($sformatf("RX_FRAMES sum %0d, frames sent %0d", sum_rx, sent));
    if (sum_drop != bad)
      stf_status::soft_error($sformatf("DROP_FRAMES sum %0d, bad frames sent %0d", sum_drop, bad));
    // no drop other than the bad frames, no copy refused: every multicast frame two copies
    if (sum_mc_enq != 2 * mc)
      stf_status::soft_error($sformatf("multicast Q_ENQ_FRAMES sum %0d, copies sent %0d",
                                       sum_mc_enq, 2 * mc));
    env.final_checks();
  endtask

  // RX_BYTES[0] and DROP_BYTES[0] cross 2^32 under traffic: both are preloaded 2,000,000
  // bytes below the carry (counter write, high word then low), then both pipes send
  // 9,216-byte frames back to back (128 B a cycle each) that are dropped at SOP with
  // BAD_SIDEBAND and all name src 0: pipe 0 with an empty bitmap, pipe 1 as a src of the
  // other pipe; about 8,000 cycles to the carry. Every 64-bit read (low, then high) lies
  // between the model's count 18 cycles before its setup phase and 8 after, so a read
  // torn at the carry (off by 2^32) fails. +ATOMIC_TARGET=<bytes> ends earlier (debug
  // only: a run that does not cross 2^32 fails).
  task counter_read_atomic();
    localparam longint CARRY = 64'h1_0000_0000;
    localparam longint PRELOAD = CARRY - 64'd2_000_000;
    stf_frame tmpl[NUM_PIPES];
    longint last_val[2] = '{0, 0};
    int reads = 0, carries_seen = 0;
    bit running = 1;
    string arg;
    target_bytes = CARRY + 64'd2_000_000;
    if ($value$plusargs("ATOMIC_TARGET=%s", arg)) target_bytes = arg.atoi();
    foreach (rx_hist[i]) rx_hist[i] = 0;
    env.max_cycles = 2_000_000;
    env.model.keep_dropped = 0;
    foreach (last_val[k]) begin
      int addr = (k == 0) ? 'h9008 : 'h9028;
      env.csr_write(addr + 4, PRELOAD[63:32]);
      env.csr_write(addr, PRELOAD[31:0]);
      read64(addr, last_val[k]);
      if (last_val[k] != PRELOAD)
        stf_status::error($sformatf("counter 0x%04h preloaded 0x%016h, reads 0x%016h", addr,
                                    PRELOAD, last_val[k]));
    end
    for (int p = 0; p < NUM_PIPES; p++) begin
      tmpl[p] = env.new_frame(p * PORTS_PER_PIPE, 0, '0, MAX_FRAME_BYTES,
                              (p == 0) ? FK_NO_DEST : FK_GOOD);
      tmpl[p].sb.src = '0;  // pipe 1: a src of pipe 0
      set_load(p * PORTS_PER_PIPE, 10000);
    end
    // stopped by their flag: disable fork would also stop the environment's cycle loops
    fork
      // model count history, one sample a cycle after the model's step
      while (running) begin
        @(negedge env.sys.clk);
        #2;
        rx_hist[env.sys.cycle%HIST] = env.model.p_cnt[0][env.model.PK_RX_BYTES];
      end
      // feed the drivers a few frames ahead
      while (running) begin
        for (int p = 0; p < NUM_PIPES; p++)
        while (env.igdrv[p].pending[0].size() < 4 && env.model.p_cnt[0][1] < target_bytes)
          env.send(tmpl[p], p * PORTS_PER_PIPE);
        env.wait_cycles(40);
      end
    join_none
    while (env.model.p_cnt[0][1] < target_bytes || env.drivers_busy()) begin
      for (int k = 0; k < 2; k++) begin
        longint t0 = env.sys.cycle;
        longint v, lo_bound, hi_bound;
        read64('h9000 + ((k == 0) ? 8 : 'h28), v);
        reads++;
        lo_bound = rx_hist[(t0+1-18)%HIST];
        env.wait_cycles(8);
        hi_bound = rx_hist[(t0+8)%HIST];
        if (v < lo_bound || v > hi_bound || v < last_val[k])
          stf_status::error($sformatf(
                            "%s read at cycle %0d = 0x%016h, model 0x%016h .. 0x%016h, last read 0x%016h",
                            (k == 0) ? "RX_BYTES[0]" : "DROP_BYTES[0]",
                            t0,
                            v,
                            lo_bound,
                            hi_bound,
                            last_val[k]
                            ));
        if (last_val[k] < CARRY && v >= CARRY) begin
          carries_seen++;
          $display("ATOMIC %s crossed 2^32 between reads: 0x%016h then 0x%016h (cycle %0d)",
                   (k == 0) ? "RX_BYTES[0]" : "DROP_BYTES[0]", last_val[k], v, t0);
        end
        last_val[k] = v;
      end
      if (reads % 20000 == 0)
        $display("ATOMIC cycle %0d: RX_BYTES[0] model %0d", env.sys.cycle, env.model.p_cnt[0][1]);
    end
    running = 0;
    run_traffic(100000);
    $display("ATOMIC %0d 64-bit reads under traffic, RX_BYTES[0] %0d (2^32 = %0d), %0d carries read across",
             reads, env.model.p_cnt[0][1], CARRY, carries_seen);
    if (carries_seen != 2)
      stf_status::soft_error($sformatf(
                             "%0d of 2 counters read across the 2^32 carry", carries_seen));
    env.final_checks();
  endtask

  // Q_ENQ_FRAMES of one queue read at random gaps while four sources of pipe 0 send it
  // 64-byte frames back to back (its egress port at line rate, no drop). The queue's fate
  // events come on consecutive cycles; a read takes its slot when the lane's skid drains,
  // the cycle after the skid's event to the same row, so it reads that word from the
  // counter RAM's forward path (c_stat_fwd_read). Each read lies between the model's
  // count LO_LAG cycles before the read (the Statistics lag, 16, and two for the sampling
  // offset) and its count HI_LAG cycles after the read ends (the model counts a fate at
  // its EOP decision); reads never go down and the counters end equal to the model's.
  task counter_read_forward();
    localparam int SOURCES = 4;
    localparam int FRAMES_PER_SOURCE = 400;
    localparam int LO_LAG = 18;
    localparam int HI_LAG = 2;
    int target = NUM_PORTS - 1;
    int tc = lossy_tc();
    int qq = env.model.uc_queue(target, tc);
    int addr = 'h6000 + 'h40 * qq + 8 * env.model.QK_ENQ_FRAMES;
    int reads = 0;
    int lo_margin = -1, hi_margin = -1;  // least slack seen to each bound, in cycles
    longint last_val = 0;
    longint hist[$];  // the model's count by cycle from start
    longint start;
    longint read_from[$], read_to[$], read_val[$];
    bit sampling = 1;
    start = env.sys.cycle;
    // stopped by its flag: disable fork would also stop the environment's cycle loops
    fork
      while (sampling) begin
        @(negedge env.sys.clk);
        #2;
        hist.push_back(env.model.q_cnt[qq][env.model.QK_ENQ_FRAMES]);
      end
    join_none
    env.wait_cycles(LO_LAG + 2);  // history before the first frame: every read has a low bound
    for (int src = 0; src < SOURCES; src++) begin
      set_load(src, 100 / SOURCES - 1);  // the sum just under the egress line rate
      for (int n = 0; n < FRAMES_PER_SOURCE; n++)
        env.send(env.new_frame(src, tc, port_map_t'(1) << target, 64), src);
    end
    while (env.drivers_busy()) begin
      longint t0 = env.sys.cycle;
      longint v;
      read64(addr, v);
      reads++;
      read_from.push_back(t0);
      read_to.push_back(env.sys.cycle);
      read_val.push_back(v);
      env.wait_cycles(urange(0, 7));  // reads meet the events at every phase
    end
    env.wait_cycles(HI_LAG + 2);
    sampling = 0;
    foreach (read_val[i]) begin
      int lo_at = int'(read_from[i] - start) - LO_LAG;
      int hi_at = int'(read_to[i] - start) + HI_LAG;
      int lo_slack = 0, hi_slack = 0;
      longint lo, hi;
      if (lo_at < 0 || hi_at >= hist.size()) begin
        stf_status::fail($sformatf("read at cycle %0d outside the model's history", read_from[i]));
        break;
      end
      lo = hist[lo_at];
      hi = hist[hi_at];
      if (read_val[i] < lo || read_val[i] > hi || read_val[i] < last_val)
        stf_status::error($sformatf(
                          "Q_ENQ_FRAMES[%0d] read at cycle %0d = %0d, model %0d .. %0d, last read %0d",
                          qq,
                          read_from[i],
                          read_val[i],
                          lo,
                          hi,
                          last_val
                          ));
      last_val = read_val[i];
      // Slack: cycles each bound could move toward the read and still hold
      while (lo_at + lo_slack + 1 < hist.size() && hist[lo_at+lo_slack+1] <= read_val[i])
        lo_slack++;
      while (hi_at - hi_slack - 1 >= 0 && hist[hi_at-hi_slack-1] >= read_val[i]) hi_slack++;
      if (lo_margin < 0 || lo_slack < lo_margin) lo_margin = lo_slack;
      if (hi_margin < 0 || hi_slack < hi_margin) hi_margin = hi_slack;
    end
    run_traffic();
    $display("FORWARD %0d reads of Q_ENQ_FRAMES[%0d] under traffic, last %0d, model %0d at the end; least slack %0d cycles to the low bound, %0d to the high",
             reads, qq, last_val, env.model.q_cnt[qq][env.model.QK_ENQ_FRAMES], lo_margin,
             hi_margin);
    if (reads < 100) stf_status::soft_error($sformatf("only %0d reads under traffic", reads));
    if (last_val == 0) stf_status::soft_error("no read saw a frame");
    env.print_drops();
    env.final_checks();
  endtask

  // PG_HR_WM and QDEPTH_WM: the model's peak after a lossless incast held by an egress
  // pause; a write sets the watermark to the current value (HR held still by the pause)
  task hr_watermark();
    int target = 0;
    int tc = 3;
    int qq = env.model.uc_queue(target, tc);
    int srcs[$];
    bit [31:0] v;
    bit err;
    int peak_src;
    env.csr_write('h9820 + 'h40 * 1 + 4 * tc, 0);  // a write at HR 0: still 0
    for (int src = 1; src < NUM_PORTS; src += 2) srcs.push_back(src);
    // phase 1: the incast builds headroom; egress paused until the PFC peers have stopped
    env.pause.set(target, tc, 1);
    foreach (srcs[k]) begin
      int cells = 0;
      set_load(srcs[k], 100);
      while (cells < 160) begin
        stf_frame f = env.new_frame(srcs[k], tc, port_map_t'(1) << target, urange(1000, 9216));
        env.send(f, srcs[k]);
        cells += f.nbeats();
      end
    end
    env.wait_cycles(4000);
    for (int c = 0; c < 20000 && (env.igmon[0].cur != null || env.igmon[1].cur != null); c++)
      env.wait_cycles(1);
    env.wait_cycles(50);
    peak_src = srcs[0];
    foreach (srcs[k])
      if (env.model.hr_wm[srcs[k]][tc] > env.model.hr_wm[peak_src][tc]) peak_src = srcs[k];
    $display("HR_WM after the incast: model peak HR %0d at port %0d, HR now %0d; QDEPTH_WM model %0d",
             env.model.hr_wm[peak_src][tc], peak_src, env.model.hr[peak_src][tc],
             env.model.qdepth_wm[qq]);
    if (env.model.hr_wm[peak_src][tc] == 0) stf_status::fail("the incast used no headroom");
    check_watermarks(srcs, tc, qq, "held");
    // phase 2: release some until a PG's HR is below its peak, hold again; the watermarks
    // keep the peak, a write takes HR now
    for (int slice = 0; slice < 40; slice++) begin
      bit lower = 0;
      foreach (srcs[k])
        if (env.model.hr[srcs[k]][tc] < env.model.hr_wm[srcs[k]][tc]) lower = 1;
      if (lower) break;
      env.pause.set(target, tc, 0);
      env.wait_cycles(200);
      env.pause.set(target, tc, 1);
      env.wait_cycles(100);
    end
    for (int c = 0; c < 20000 && (env.igmon[0].cur != null || env.igmon[1].cur != null); c++)
      env.wait_cycles(1);
    env.wait_cycles(50);
    foreach (srcs[k])
      if (env.model.hr_wm[srcs[k]][tc] - env.model.hr[srcs[k]][tc] >
          env.model.hr_wm[peak_src][tc] - env.model.hr[peak_src][tc])
        peak_src = srcs[k];
    if (env.model.hr[peak_src][tc] == env.model.hr_wm[peak_src][tc])
      stf_status::fail("no PG's headroom fell below its peak: the write would not show");
    check_watermarks(srcs, tc, qq, "after partial drain");
    $display("HR_WM write: model HR %0d at port %0d (peak %0d), U[%0d] %0d (peak %0d)",
             env.model.hr[peak_src][tc], peak_src, env.model.hr_wm[peak_src][tc], qq,
             env.model.u[qq], env.model.qdepth_wm[qq]);
    foreach (srcs[k]) env.csr_write('h9820 + 'h40 * srcs[k] + 4 * tc, 32'h1234);
    env.csr_write('h9C00 + 4 * qq, 0);
    check_watermarks(srcs, tc, qq, "after the write");
    // phase 3: everything leaves; the watermarks keep the values of the write
    env.pause.reset();
    run_traffic();
    check_watermarks(srcs, tc, qq, "after the drain");
    foreach (srcs[k]) env.csr_write('h9820 + 'h40 * srcs[k] + 4 * tc, 0);
    env.csr_write('h9C00 + 4 * qq, 0);
    check_watermarks(srcs, tc, qq, "cleared idle");
    env.final_checks();
  endtask

  task check_watermarks(int srcs[$], int tc, int qq, string when);
    foreach (srcs[k]) begin
      int i = srcs[k];
      bit [31:0] want = {env.model.xoff[i][tc], 15'd0, 16'(env.model.hr_wm[i][tc])};
      env.check_reg('h9820 + 'h40 * i + 4 * tc, want,
                    $sformatf("PG_HR_WM[%0d][%0d] %s", i, tc, when), 32'h8000_FFFF);
      env.check_reg('h9800 + 'h40 * i + 4 * tc,
                    {16'(env.model.hr[i][tc]), 16'(env.model.pcnt[i][tc])},
                    $sformatf("PG_CELLS[%0d][%0d] %s", i, tc, when));
    end
    env.check_reg('h9C00 + 4 * qq, env.model.qdepth_wm[qq], $sformatf("QDEPTH_WM[%0d] %s", qq, when),
                  32'hFFFF);
  endtask

  // An uncorrectable link word: LEAKED counts the frame's unread cells, the audit raises
  // at most one error for it; then a double-bit flip planted in a free-list word: its
  // cell is discarded and still found (ECC_UNCORR[3], LEAKED + 1, FREE_CELLS)
  task audit_known_leak();
    bit [31:0] v;
    bit err;
    int audit0, audit1, leaked_reg;
    int rounds = 0;
    env.csr_write('h0014, 32'h12);  // IRQ_ENABLE: uncorrectable, audit
    env.sb.cuts_allowed = 1;
    ecc_traffic(30);
    run_traffic();
    env.csr_write('h00A0, 32'h8000_0300);  // link memory, code word bits 0 and 1
    env.send(env.new_frame(0, lossy_tc(), port_map_t'(1) << 1, urange(8 * 128 + 1, 20 * 128)), 0);
    run_traffic();
    if (env.sb.cuts_seen != 1)
      stf_status::fail($sformatf("double-bit link flip: %0d frames cut, expected 1", env.sb.cuts_seen));
    env.expect_leak = env.sb.cut_nbeats - env.sb.cut_sent;
    env.model.leaked = env.expect_leak;
    env.expect_uncorr[0] = 1;
    env.wait_cycles(3000);  // several audit passes
    read_reg('h0098, leaked_reg);
    env.csr_read('h334C, v, err);
    audit0 = v;
    $display("AUDIT link cut: frame id %0d cut after %0d of %0d beats; LEAKED %0d (expected %0d), AUDIT_ERR %0d",
             env.sb.cut_id, env.sb.cut_sent, env.sb.cut_nbeats, leaked_reg, env.expect_leak, audit0);
    if (leaked_reg != env.expect_leak)
      stf_status::soft_error($sformatf("LEAKED %0d after the link cut, expected %0d", leaked_reg,
                                       env.expect_leak));
    if (audit0 > 1)
      stf_status::soft_error($sformatf("AUDIT_ERR %0d for one known leak (at most 1)", audit0));
    env.check_reg('h0094, NUM_CELLS - env.expect_leak, "FREE_CELLS after the link cut", 32'hFFFF);
    // traffic with no new fault: the audit stays quiet
    ecc_traffic(50);
    run_traffic();
    env.wait_cycles(3000);
    env.csr_read('h334C, v, err);
    audit1 = v;
    if (audit1 != audit0)
      stf_status::soft_error($sformatf("AUDIT_ERR went from %0d to %0d with no new fault", audit0,
                                       audit1));
    // free-list word: the flip goes into the next free-list write; the word is found when
    // its cell comes round for allocation
    env.csr_write('h00A0, 32'h8000_0303);
    v = 0;
    while (v == 0 && rounds < 12) begin
      ecc_traffic(100);
      run_traffic();
      env.csr_read('h3304 + 8 * 3, v, err);
      rounds++;
    end
    if (v != 1)
      stf_status::fail($sformatf("free-list double-bit flip: ECC_UNCORR[3] %0d after %0d rounds", v,
                                 rounds));
    env.expect_leak += 1;
    env.model.leaked = env.expect_leak;
    env.expect_uncorr[3] = 1;
    env.wait_cycles(3000);
    read_reg('h0098, leaked_reg);
    env.csr_read('h334C, v, err);
    $display("AUDIT free-list flip found after %0d rounds: LEAKED %0d (expected %0d), AUDIT_ERR %0d",
             rounds, leaked_reg, env.expect_leak, v);
    if (leaked_reg != env.expect_leak)
      stf_status::soft_error($sformatf("LEAKED %0d after the free-list flip, expected %0d",
                                       leaked_reg, env.expect_leak));
    if (int'(v) > audit1 + 1)
      stf_status::soft_error($sformatf("AUDIT_ERR %0d for one planted leak (was %0d)", v, audit1));
    env.csr_read('h0010, v, err);
    if (!v[1]) stf_status::soft_error($sformatf("IRQ_STATUS 0x%02h: uncorrectable bit clear", v));
    env.audit_unchecked = 1;  // checked above: at most one per leak
    env.final_checks();
  endtask

  // LOSSLESS_TC: more than two bits refused; a change of the lossless set or of a
  // lossless TC's queue refused while LL_USED is not 0. Each write's PSLVERR and the
  // value read back are written out here; csr_write also checks the model's rule.
  task lossless_tc_limit();
    int port = 2;
    bit [31:0] qmap0 = env.model.reg_value('h0020);
    bit [31:0] qmap;
    int ll_used;
    // idle
    expect_write('h001C, 32'h38, 4'hF, 1, 32'h18, "three TCs, idle");
    expect_write('h001C, 32'hFF, 4'hF, 1, 32'h18, "eight TCs, idle");
    expect_write('h001C, 32'h00_3800, 4'h2, 0, 32'h18, "PSTRB byte 1 only (no bit of the field)");
    expect_write('h001C, 32'h11, 4'hF, 0, 32'h11, "TC 0 and 4, idle");
    expect_write('h001C, 32'h01, 4'hF, 0, 32'h01, "TC 0 alone, idle");
    expect_write('h001C, 32'h00, 4'hF, 0, 32'h00, "none, idle");
    expect_write('h001C, 32'h18, 4'hF, 0, 32'h18, "TC 3 and 4 again");
    qmap = qmap0;
    qmap[3*3+:3] = 3'(env.model.tc_qmap[0]);
    expect_write('h0020, qmap, 4'hF, 0, qmap, "TC 3 onto TC 0's queue, idle");
    expect_write('h0020, qmap0, 4'hF, 0, qmap0, "map back, idle");
    // lossless cells held: TC 3 frames to a paused port
    env.pause.set(port, 3, 1);
    for (int n = 0; n < 4; n++)
      env.send(env.new_frame(n + 4, 3, port_map_t'(1) << port, 1500), n + 4);
    wait_sent(100);
    read_reg('h0088, ll_used);
    $display("LOSSLESS_TC with TC 3 held: LL_USED %0d (model %0d)", ll_used, env.model.ll_used);
    if (ll_used == 0 || env.model.ll_used == 0) stf_status::fail("no lossless cell held");
    expect_write('h001C, 32'h08, 4'hF, 1, 32'h18, "TC 3 alone, LL_USED > 0");
    expect_write('h001C, 32'h1C, 4'hF, 1, 32'h18, "three TCs, LL_USED > 0");
    expect_write('h001C, 32'h18, 4'hF, 0, 32'h18, "same set, LL_USED > 0");
    qmap = qmap0;
    qmap[3*3+:3] = 3'(env.model.tc_qmap[0]);
    expect_write('h0020, qmap, 4'hF, 1, qmap0, "TC 3 moved, LL_USED > 0");
    qmap = qmap0;
    qmap[3*4+:3] = 3'(env.model.tc_qmap[0]);  // off TC 3's queue: refused for LL_USED alone
    expect_write('h0020, qmap, 4'hF, 1, qmap0, "TC 4 moved, LL_USED > 0");
    qmap = qmap0;
    qmap[0+:3] = 3'(env.model.tc_qmap[1]);
    expect_write('h0020, qmap, 4'hF, 0, qmap, "lossy TC 0 moved, LL_USED > 0");
    expect_write('h0020, qmap0, 4'hF, 0, qmap0, "lossy TC 0 back, LL_USED > 0");
    // released: the set may change again
    env.pause.reset();
    run_traffic();
    env.wait_cycles(50);
    expect_write('h001C, 32'h10, 4'hF, 0, 32'h10, "TC 4 alone, drained");
    expect_write('h001C, 32'h18, 4'hF, 0, 32'h18, "TC 3 and 4, drained");
    $display("LOSSLESS_TC %0d writes refused by the model's rule", env.model.refused_writes);
    env.final_checks();
  endtask

  // LOSSLESS_TC and TC_QMAP writes, idle, that would put two lossless TCs on one queue:
  // refused with both registers kept, through either register and in either order of a
  // two-register change; the legal ones are taken. The maps use queues 0 ... 3 (every build).
  task lossless_share_queue();
    int reset_map[NUM_TC] = env.model.tc_qmap;
    int m1[NUM_TC] = '{0, 0, 3, 3, 1, 2, 1, 2};  // TC 0/1 and TC 2/3 share; TC 3 and 4 apart
    int m2[NUM_TC];
    int m[NUM_TC];
    int dst = 2;
    int srcs[2] = '{1, PORTS_PER_PIPE + 1};
    int sent = 0;
    int out0 = env.sb.frames_checked;
    n_share_built = 0;
    n_share_refused = 0;
    n_share_taken = 0;
    share_write('h0020, map_image(m1), 4'hF, 0, "map M1, set {3,4}");
    // LOSSLESS_TC under M1
    share_write('h001C, 32'h03, 4'hF, 1, "set {0,1}: both on queue 0");
    share_write('h001C, 32'h48, 4'hF, 0, "set {3,6}");
    share_write('h001C, 32'h50, 4'hF, 1, "set {4,6}: both on queue 1");
    share_write('h001C, 32'h0303, 4'h2, 0, "set {0,1} in byte 0, PSTRB byte 1 only");
    share_write('h001C, 32'h01, 4'hF, 0, "set {0}");
    share_write('h001C, 32'h03, 4'hF, 1, "set {0,1} from {0}");
    share_write('h001C, 32'h00, 4'hF, 0, "no lossless TC");
    share_write('h001C, 32'h18, 4'hF, 0, "set {3,4} again");
    // TC_QMAP with set {3,4}
    m = m1;
    m[4] = m1[3];
    share_write('h0020, map_image(m), 4'hF, 1, "TC 4 onto TC 3's queue");
    share_write('h0020, map_image(m), 4'h1, 0, "the same, PSTRB byte 0 only (TC 3 and 4 in byte 1)");
    share_write('h0020, map_image(m), 4'h2, 1, "the same, PSTRB byte 1 only");
    m = m1;
    m[3] = m1[4];
    share_write('h0020, map_image(m), 4'hF, 1, "TC 3 onto TC 4's queue");
    m = '{default: m1[3]};
    m[4] = m1[4];
    share_write('h0020, map_image(m), 4'hF, 0, "every lossy TC onto TC 3's queue");
    m = m1;
    m[3] = m1[4];
    m[4] = m1[3];
    share_write('h0020, map_image(m), 4'hF, 0, "TC 3 and 4 swap queues");
    share_write('h0020, map_image(m1), 4'hF, 0, "map M1 again");
    // Set {3,4} under M1 to set {2,3} under M2, LOSSLESS_TC first: refused until the map
    // moves TC 2 off TC 3's queue
    m2 = m1;
    m2[2] = 0;
    share_write('h001C, 32'h0C, 4'hF, 1, "set {2,3} under M1 (TC 2 and 3 on queue 3)");
    share_write('h0020, map_image(m2), 4'hF, 0, "map M2 (TC 2 on queue 0), set {3,4}");
    share_write('h001C, 32'h0C, 4'hF, 0, "set {2,3} under M2");
    // the new configuration carries traffic: lossless TC 2 and 3, lossy TC 0 on TC 2's queue
    foreach (srcs[k]) begin
      foreach (m2[tc]) begin
        if (tc != 0 && tc != 2 && tc != 3) continue;
        for (int n = 0; n < 4; n++) begin
          env.send(env.new_frame(srcs[k], tc, port_map_t'(1) << dst, urange(64, 1500)), srcs[k]);
          sent++;
        end
      end
    end
    run_traffic();
    env.wait_cycles(50);
    if (env.sb.frames_checked - out0 != sent)
      stf_status::soft_error($sformatf("%0d frames sent under set {2,3}, %0d delivered", sent,
                                       env.sb.frames_checked - out0));
    // and back, TC_QMAP first: refused until the set leaves TC 2
    share_write('h0020, map_image(m1), 4'hF, 1, "map M1 under set {2,3}");
    share_write('h001C, 32'h18, 4'hF, 0, "set {3,4} under M2");
    share_write('h0020, map_image(m1), 4'hF, 0, "map M1 under set {3,4}");
    // the reset map puts TC 2 and 3 on one queue when a port has 4 queues
    share_write('h0020, map_image(reset_map), 4'hF, 0, "reset map, set {3,4}");
    share_write('h001C, 32'h0C, 4'hF, reset_map[2] == reset_map[3],
                "set {2,3} under the reset map");
    share_write('h001C, 32'h18, 4'hF, 0, "reset set");
    $display("LL_SHARE %0d writes refused, %0d taken; %0d frames under set {2,3}",
             n_share_refused, n_share_taken, sent);
    if (n_share_refused != n_share_built)
      stf_status::fail($sformatf("%0d writes refused, %0d built to share a queue", n_share_refused,
                                 n_share_built));
    env.final_checks();
  endtask

  int n_share_built, n_share_refused, n_share_taken;

  function bit [31:0] map_image(int m[NUM_TC]);
    bit [31:0] v = '0;
    foreach (m[k]) v[3*k+:3] = 3'(m[k]);
    return v;
  endfunction

  // One LOSSLESS_TC or TC_QMAP write: PSLVERR as the model's rule says and as the case
  // was built (shares: two lossless TCs on one queue); both registers read back as the
  // model has them, and unchanged when refused
  task share_write(int addr, bit [31:0] data, bit [3:0] strb, bit shares, string what);
    bit [31:0] ll_before = env.model.reg_value('h001C);
    bit [31:0] map_before = env.model.reg_value('h0020);
    bit want_err = env.model.write_would_refuse(addr, data, strb);
    n_share_built += shares;
    if (want_err != shares)
      stf_status::soft_error($sformatf("%s: the model's rule says PSLVERR %0d, the case %s",
                                       what, want_err, shares ? "shares a queue" : "is legal"));
    env.csr_write(addr, data, strb);
    $display("LL_SHARE %s: write 0x%06h to 0x%04h PSTRB 0x%h: PSLVERR %0d (model %0d)", what,
             data, addr, strb, env.last_write_err, want_err);
    if (env.last_write_err != want_err)
      stf_status::soft_error($sformatf("%s: PSLVERR %0d, expected %0d", what, env.last_write_err,
                                       want_err));
    if (env.last_write_err) n_share_refused++;
    else n_share_taken++;
    if (want_err && (env.model.reg_value('h001C) != ll_before ||
                     env.model.reg_value('h0020) != map_before))
      stf_status::soft_error($sformatf("%s: refused, but the model's registers changed", what));
    env.check_reg('h001C, env.model.reg_value('h001C), {what, ": LOSSLESS_TC"}, '1);
    env.check_reg('h0020, env.model.reg_value('h0020), {what, ": TC_QMAP"}, '1);
  endtask

  // LOSSLESS_TC rule around one lossless SOP: a write that takes TC 3 out of the set, its
  // first access cycle d cycles after the SOP request of a TC 3 frame (the write started
  // from LEAD_MIN to LEAD_MAX cycles after the send, one frame in flight at a time, so the
  // model's last SOP is this frame's). PSLVERR as the model's rule says;
  // d in 0 ... 5 is the window before LL_USED holds the frame's first cell, so those must
  // be refused, and every d in -2 ... 7 must be reached.
  localparam int LEAD_MIN = -12;
  localparam int LEAD_MAX = 12;

  task lossless_tc_window();
    int src = 1, dst = 2;
    int hits[int];
    bit [31:0] v;
    bit err;
    for (int lead = LEAD_MIN; lead <= LEAD_MAX; lead++) begin
      stf_frame f = env.new_frame(src, 3, port_map_t'(1) << dst, 512);
      longint d;
      int decided = env.model.ll_wr_decided;
      longint sop_before = env.model.sop_last_at;
      fork
        begin
          if (lead < 0) env.wait_cycles(-lead);
          env.send(f, src);
        end
        begin
          if (lead > 0) env.wait_cycles(lead);
          env.csr_write('h001C, 32'h10);
        end
      join
      for (int c = 0; c < 200 && env.model.sop_last_at == sop_before; c++) env.wait_cycles(1);
      if (env.model.sop_last_at == sop_before || env.model.ll_wr_decided != decided + 1) begin
        stf_status::fail($sformatf("lead %0d: SOP or write not taken by the model", lead));
        continue;
      end
      d = env.model.ll_wr_last_at - env.model.sop_last_at;
      $display("lossless_tc_window: lead %0d, write %0d cycles after the SOP request: PSLVERR %0d",
               lead, d, env.last_write_err);
      if (d >= -2 && d <= 7) hits[int'(d)]++;
      if (env.last_write_err != env.model.ll_wr_refused)
        stf_status::fail($sformatf("d = %0d: PSLVERR %0d, the model's rule says %0d", d,
                                   env.last_write_err, env.model.ll_wr_refused));
      if (d >= 0 && d <= 5 && !env.model.ll_wr_refused)
        stf_status::fail($sformatf("d = %0d: the model takes a change in the SOP window", d));
      if (d < 0 && env.model.ll_wr_refused)
        stf_status::fail($sformatf("d = %0d: the model refuses a change before the SOP", d));
      run_traffic();
      env.wait_cycles(20);
      if (!env.last_write_err) expect_write('h001C, 32'h18, 4'hF, 0, 32'h18, "set restored, idle");
      else env.check_reg('h001C, 32'h18, "refused write kept", 32'hFF);
    end
    for (int d = -2; d <= 7; d++)
    if (!hits.exists(d)) stf_status::fail($sformatf("no write %0d cycles after the SOP request", d));
    env.final_checks();
  endtask

  task expect_write(int addr, bit [31:0] data, bit [3:0] strb, bit want_err, bit [31:0] want,
                    string what);
    bit [31:0] mask, rst;
    env.csr_write(addr, data, strb);
    if (env.last_write_err != want_err)
      stf_status::soft_error($sformatf("%s: write 0x%08h to 0x%04h PSLVERR %0d, expected %0d", what,
                                       data, addr, env.last_write_err, want_err));
    void'(env.model.reg_info(addr, mask, rst));
    env.check_reg(addr, want, what, mask);
  endtask

  // Write lag (Lags, pool or threshold write with access phase a): o_pfc_xoff follows
  // XOFF_TH, XON_TH, LL_FLOOR and LL_POOL from cycle a + 3 (LOSSLESS_TC from a + 2), i.e.
  // the value the block shows before edge a + 3 (stamp a + 3 in the test bench's convention);
  // SHFREE read a cycle after an LL_POOL or HR_POOL write (setup a + 3) has the new pool.
  // The SOP-decision side of the lag is not tested here. PG (1, 3) holds one 10-cell
  // frame: below XON_TH and XOFF_TH of every build.
  task reg_write_lag();
    int port = 6;
    int held;
    env.pause.set(port, 3, 1);
    env.send(env.new_frame(1, 3, port_map_t'(1) << port, 1280), 1);
    wait_sent(100);
    held = env.model.pcnt[1][3];
    $display("LAG port 1 TC 3 holds %0d cells (XOFF_TH %0d)", held, env.model.xoff_th[3]);
    if (held == 0 || env.model.xoff[1][3]) stf_status::fail("set-up: PG 1/3 empty or in XOFF");
    lag_write('h0040 + 4 * 3, held, 1, 3, 1, "XOFF_TH[3] down to P");
    lag_write('h0060 + 4 * 3, held, 1, 3, 1, "XON_TH[3] up to P (XOFF_TH still P: stays)");
    lag_write('h0040 + 4 * 3, env.model.reg_value('h0040), 1, 3, 0,
              "XOFF_TH[3] back (XON_TH = P: clears)");
    lag_write('h0060 + 4 * 3, env.model.reg_value('h0060), 1, 3, 0, "XON_TH[3] back");
    lag_write('h0038, env.model.ll_pool - env.model.ll_used + 1, 1, 3, 1, "LL_FLOOR above the free LOSSLESS pool");
    lag_write('h0038, NUM_CELLS / 64, 1, 3, 0, "LL_FLOOR back");
    lag_write('h0030, env.model.ll_used + env.model.ll_floor - 1, 1, 3, 1, "LL_POOL below LL_USED + LL_FLOOR");
    lag_write('h0030, NUM_CELLS / 8, 1, 3, 0, "LL_POOL back");
    env.csr_write('h0030, NUM_CELLS / 8 - 100);
    shfree_check("LL_POOL write");
    env.csr_write('h0030, NUM_CELLS / 8);
    shfree_check("LL_POOL back");
    env.csr_write('h0034, env.model.hr_pool - 100);
    shfree_check("HR_POOL write");
    env.csr_write('h0034, env.model.def_hr_pool());
    shfree_check("HR_POOL back");
    env.pause.reset();
    run_traffic();
    // idle: TC 5 with XOFF_TH 0 becomes lossless, every port's PG 5 sets XOFF (P = 0 >= 0)
    env.csr_write('h0040 + 4 * 5, 0);
    env.wait_cycles(20);
    lag_write('h001C, 32'h28, 0, 5, 1, "LOSSLESS_TC TC 3 and 5 with XOFF_TH[5] 0");
    lag_write('h001C, 32'h18, 0, 5, 0, "LOSSLESS_TC back");
    env.csr_write('h0040 + 4 * 5, env.model.reg_value('h0040));
    env.final_checks();
  endtask

  // One write, then o_pfc_xoff[port][tc] watched each cycle: its value must change to want
  // first at stamp a + 3 (a + 2 for LOSSLESS_TC, written in the cycle before PREADY)
  task lag_write(int addr, bit [31:0] data, int port, int tc, bit want, string what);
    longint a;
    longint first = -1;
    int spec = (addr == 'h001C) ? 2 : 3;
    bit old_level = env.port_vif.pfc_xoff[port][tc];
    env.csr_write(addr, data);
    a = env.sys.cycle;  // the access phase's edge (the driver returns at the next negedge)
    for (int c = 0; c < 12; c++) begin
      #1;
      if (first < 0 && env.port_vif.pfc_xoff[port][tc] === want) first = env.sys.cycle + 1;
      @(negedge env.sys.clk);
    end
    if (old_level === want) begin
      if (env.port_vif.pfc_xoff[port][tc] !== want)
        stf_status::soft_error($sformatf("%s: o_pfc_xoff[%0d][%0d] left %0d", what, port, tc, want));
      $display("LAG %s: o_pfc_xoff[%0d][%0d] stays %0d", what, port, tc, want);
      return;
    end
    $display("LAG %s: o_pfc_xoff[%0d][%0d] %0d at stamp %0d, access phase %0d (lag %0d, spec %0d)",
             what, port, tc, want, first, a, first - a, spec);
    if (first < 0 || first - a != spec)
      stf_status::soft_error($sformatf(
                             "%s: o_pfc_xoff[%0d][%0d] to %0d at a + %0d, spec a + %0d",
                             what,
                             port,
                             tc,
                             want,
                             first - a,
                             spec
                             ));
  endtask

  task shfree_check(string what);
    int v;
    env.wait_cycles(1);
    read_reg('h0080, v);
    if (v != env.model.shfree())
      stf_status::soft_error($sformatf("%s: SHFREE read a cycle after it %0d, model %0d", what, v,
                                       env.model.shfree()));
  endtask
  // Giants around and past the 16,383-byte saturation of len (Statistics): each frame
  // alone, RX_BYTES and DROP_BYTES of its port and DROP_BYTES of its queue grow by
  // min(len, 16,383), as the model counts them
  task giant_len_sat();
    // beats and bytes of the last beat
    int shapes[6][2] = '{'{127, 128}, '{128, 127}, '{128, 128}, '{129, 1}, '{133, 44}, '{300, 128}};
    int src = 0;
    int port_x = 1;
    int qq = env.model.uc_queue(port_x, 0);
    string names[3] = '{"RX_BYTES", "DROP_BYTES", "Q_DROP_BYTES"};
    int addrs[3];
    longint was[3], now[3];
    addrs = '{'h9000 + 'h40 * src + 8 * 1, 'h9000 + 'h40 * src + 8 * 5, 'h6000 + 'h40 * qq + 8 * 5};
    foreach (shapes[k]) begin
      int len = 128 * (shapes[k][0] - 1) + shapes[k][1];
      int want = (len < 16383) ? len : 16383;
      foreach (addrs[j]) read64(addrs[j], was[j]);
      env.send(env.new_frame(src, 0, port_map_t'(1) << port_x, len, FK_GIANT), src);
      run_traffic();
      env.wait_cycles(100);  // counter lag 16
      foreach (addrs[j]) begin
        read64(addrs[j], now[j]);
        if (now[j] - was[j] != want)
          stf_status::soft_error($sformatf("giant of %0d beats, %0d bytes: %s grew by %0d, expected %0d", shapes[k][0],
                                           len, names[j], now[j] - was[j], want));
      end
      $display("GIANT_LEN_SAT %0d beats, %0d bytes: RX_BYTES +%0d DROP_BYTES +%0d Q_DROP_BYTES +%0d", shapes[k][0],
               len, now[0] - was[0], now[1] - was[1], now[2] - was[2]);
    end
    if (env.model.drop_cnt[DR_GIANT] != $size(shapes))
      stf_status::soft_error($sformatf("model: %0d GIANT drops of %0d frames", env.model.drop_cnt[DR_GIANT],
                                       $size(shapes)));
    env.final_checks();
  endtask
endclass
