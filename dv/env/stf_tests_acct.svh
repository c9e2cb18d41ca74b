// Top-level tests: Accounting contract: buffer fill, MIN-only frames, MIN reserve, leaks, kept credit.

class stf_tests_acct extends stf_test_base;

  function new(stf_env env);
    super.new(env);
  endfunction

  // Runs the named test if it belongs to this area
  virtual task run_case(string test, output bit found);
    found = 1;
    case (test)
      "fill_one_pipe": fill_one_pipe();
      "min_only_jumbo": min_only_jumbo();
      "min_rsv_fill": min_rsv_fill();
      "cut_leak": cut_leak();
      "uc_cut_lossy_p": uc_cut_lossy_p();
      "disable_zero_credit": disable_zero_credit();
      default: found = 0;
    endcase
  endtask

  // Pipe 1 sends one frame and idles; pipe 0 fills the buffer with lossy unicast to paused
  // ports (pools 0, alpha 8). Admission must refuse (DT_LIMIT) before any cell runs out.
  task fill_one_pipe();
    int tcs[4] = '{0, 2, 5, 6};
    int min_free = NUM_CELLS;
    int peak_shared = 0;
    bit [31:0] v;
    bit err;
    env.csr_write('h0038, 0);  // LL_FLOOR first, so an empty LL_POOL does not set XOFF
    env.csr_write('h0030, 0);
    env.csr_write('h0034, 0);
    for (int qq = 0; qq < NUM_UC_QUEUES; qq++) env.csr_write('h1000 + 'h10 * qq, 32'h3);
    for (int i = 0; i < NUM_PORTS; i++) begin
      env.mac.rate_tokens[i] = 4 * LINE_TOKENS;  // quick drain once the pauses clear
      for (int g = 0; g < NUM_TC; g++) env.pause.set(i, g, 1);
    end
    env.send(env.new_frame(PORTS_PER_PIPE, 0, port_map_t'(1) << (PORTS_PER_PIPE + 1), 1000),
             PORTS_PER_PIPE);
    wait_sent(200);
    for (int src = 0; src < PORTS_PER_PIPE; src++) begin
      int cells = 0;
      set_load(src, 400);
      while (cells < (NUM_CELLS * 5 / 4) / PORTS_PER_PIPE) begin
        stf_frame f = env.new_frame(
            src, tcs[urange(0, 3)], port_map_t'(1) << urange(0, NUM_PORTS - 1), urange(1000, 9216)
        );
        env.send(f, src);
        cells += f.nbeats();
      end
    end
    while (env.drivers_busy()) begin
      env.csr_read('h0094, v, err);
      if (int'(v[15:0]) < min_free) min_free = v[15:0];
      if (env.model.shared_used > peak_shared) peak_shared = env.model.shared_used;
      env.csr_read('h3200 + 4 * DR_NO_CELL, v, err);
      if (v != 0)
        stf_status::fail($sformatf(
                         "NO_CELL drop with FREE_CELLS %0d; model SHARED %0d SHFREE %0d, %0d DT_LIMIT so far",
                         min_free,
                         env.model.shared_used,
                         env.model.shfree(),
                         env.model.drop_cnt[DR_DT_LIMIT]
                         ));
      env.wait_cycles(20);
    end
    env.wait_cycles(200);
    $display(
        "FILL pipe 0 alone: FREE_CELLS low %0d of %0d, model SHARED peak %0d, %0d frames kept, %0d DT_LIMIT",
        min_free, NUM_CELLS, peak_shared, env.model.frames_kept, env.model.drop_cnt[DR_DT_LIMIT]);
    if (env.model.drop_cnt[DR_DT_LIMIT] == 0)
      stf_status::soft_error("the buffer never filled to the DT limit");
    if (drops_other_than(DR_DT_LIMIT) != 0) stf_status::soft_error("drops other than DT_LIMIT");
    env.pause.reset();
    run_traffic();
    env.print_drops();
    env.final_checks();
  endtask

  // 2. SHFREE 0, then one jumbo to each of many empty lossy queues: each is MIN-only,
  // stores its MIN cells and one SHARED cell and is dropped (DT_LIMIT) at EOP
  task min_only_jumbo();
    int fill_ports[$] = '{0, 1, PORTS_PER_PIPE, PORTS_PER_PIPE + 1};
    int fill_srcs[$] = '{2, 3, PORTS_PER_PIPE + 2, PORTS_PER_PIPE + 3};
    int tc_j[2] = '{1, 2};
    int fresh;
    int base_free, low_free, v, dt0;
    int n_jumbo = 0;
    stf_frame jumbos[$];
    fill_shared(fill_ports, fill_srcs, 0, 1, fresh);
    check_quiet_pool("MIN_ONLY after the fill");
    read_reg('h0094, base_free);
    low_free = base_free;
    dt0 = env.model.drop_cnt[DR_DT_LIMIT];
    // jumbos one at a time from port 4 to empty queues of lossy TCs 1, 2 (paused), on
    // ports the fill left alone
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit used = 0;
      foreach (fill_ports[k]) if (fill_ports[k] == p) used = 1;
      if (used || p == 4) continue;
      foreach (tc_j[k]) begin
        if (env.model.lossless_tc[tc_j[k]]) continue;
        pause_tc_on(p, tc_j[k]);
        if (env.model.u[env.model.uc_queue(p, tc_j[k])] != 0) continue;
        jumbos.push_back(env.new_frame(4, tc_j[k], port_map_t'(1) << p, 9216));
      end
    end
    foreach (jumbos[i]) begin
      env.send(jumbos[i], 4);
      while (env.drivers_busy()) begin
        read_reg('h0094, v);
        if (v < low_free) low_free = v;
        env.wait_cycles(1);
      end
    end
    check_quiet_pool("MIN_ONLY after the jumbos");
    $display("MIN_ONLY %0d jumbos to empty queues: %0d DT_LIMIT, FREE_CELLS lowest %0d, %0d below its level before (MIN %0d + 1 SHARED + pre-allocated)",
             jumbos.size(), env.model.drop_cnt[DR_DT_LIMIT] - dt0, low_free, base_free - low_free,
             env.model.qmin[0]);
    foreach (jumbos[i]) begin
      stf_exp e = env.model.lookup($clog2(jumbos[i].sb.bitmap), jumbos[i].id);  // one-hot
      if (e != null) stf_status::soft_error($sformatf("jumbo id %0d kept by the model", jumbos[i].id));
    end
    if (env.model.drop_cnt[DR_DT_LIMIT] - dt0 != jumbos.size())
      stf_status::soft_error($sformatf("model: %0d of %0d MIN-only jumbos dropped",
                                       env.model.drop_cnt[DR_DT_LIMIT] - dt0, jumbos.size()));
    // storing stopped at the first SHARED cell: the free count never fell by a jumbo
    if (base_free - low_free > env.model.qmin[0] + 1 + 6)
      stf_status::soft_error($sformatf("FREE_CELLS fell by %0d while a MIN-only jumbo was stored",
                                       base_free - low_free));
    read_reg('h3200 + 4 * DR_DT_LIMIT, v);
    if (v != env.model.drop_cnt[DR_DT_LIMIT])
      stf_status::soft_error($sformatf("DROP[DT_LIMIT] %0d, model %0d", v, env.model.drop_cnt[DR_DT_LIMIT]));
    lossless_burst(NUM_PORTS - 1, "MIN_ONLY");
    release_pauses();
    run_traffic();
    env.print_drops();
    env.final_checks();
  endtask

  // 3. Every lossy unicast queue's MIN filled and the shared pool at its DT limit: the
  // pool registers as the model has them, the lossless pools untouched, then an incast
  task min_rsv_fill();
    int fill_ports[$] = '{0, 1, PORTS_PER_PIPE, PORTS_PER_PIPE + 1};
    int fill_srcs[$] = '{2, 3, PORTS_PER_PIPE + 2, PORTS_PER_PIPE + 3};
    int fresh;
    int nq = 0;
    bit seen[int];
    for (int p = 0; p < NUM_PORTS; p++)
    for (int tc = 0; tc < NUM_TC; tc++) if (!env.model.lossless_tc[tc]) pause_tc_on(p, tc);
    // one frame of QMIN cells to each queue that only lossy TCs map to
    for (int p = 0; p < NUM_PORTS; p++)
    for (int tc = 0; tc < NUM_TC; tc++) begin
      int qq = env.model.uc_queue(p, tc);
      bit mixed = 0;
      for (int g = 0; g < NUM_TC; g++) if (env.model.uc_queue(p, g) == qq && env.model.lossless_tc[g]) mixed = 1;
      if (mixed || seen.exists(qq)) continue;
      seen[qq] = 1;
      env.send(env.new_frame((p + 3) % NUM_PORTS, tc, port_map_t'(1) << p, 8 * CELL_BYTES),
               (p + 3) % NUM_PORTS);
      nq++;
    end
    wait_sent(200);
    check_margin("MIN fill");
    fill_shared(fill_ports, fill_srcs, 0, 0, fresh);
    check_quiet_pool("MIN_RSV after the fill");
    check_margin("MIN_RSV quiet");
    begin
      int free_reg;
      read_reg('h0094, free_reg);
      $display("MIN_RSV %0d lossy queues at MIN, MIN_RSV model %0d, FREE_CELLS %0d against LL_POOL + HR_POOL + SKID %0d",
               nq, env.model.min_rsv, free_reg, env.model.ll_pool + env.model.hr_pool + env.model.SKID);
      // quiet, and no admitted frame took the pool past 0: the whole SKID is spare
      if (env.model.shfree() > 0 && free_reg < env.model.ll_pool + env.model.hr_pool + env.model.SKID)
        stf_status::soft_error($sformatf("quiet FREE_CELLS %0d below LL_POOL + HR_POOL + SKID", free_reg));
    end
    if (env.model.drop_cnt[DR_DT_LIMIT] == 0) stf_status::soft_error("the fill took no DT_LIMIT drop");
    lossless_burst(NUM_PORTS - 1, "MIN_RSV");
    release_pauses();
    run_traffic();
    env.print_drops();
    env.final_checks();
  endtask

  // 4. Double-bit error in a NEXT word of a congested lossy queue: the queue is cut when
  // read; its lost cells are LEAKED, taken from the shared pool; lossless still fits
  task cut_leak();
    int port_q = 1;
    int tc = 0;
    int qq = env.model.uc_queue(port_q, tc);
    int srcs[2] = '{2, PORTS_PER_PIPE + 1};
    stf_frame sent_q[$];
    int cells = 0;
    int lost = 0, model_lost, v, fresh;
    int out_seen;
    longint quiet_since;
    pause_tc_on(port_q, tc);
    while (cells < 300) begin
      int src = srcs[sent_q.size() % 2];
      stf_frame f = env.new_frame(src, tc, port_map_t'(1) << port_q, urange(1000, 3000));
      env.send(f, src);
      sent_q.push_back(f);
      cells += f.nbeats();
    end
    wait_sent(300);
    // the next NEXT write is the enqueue behind the queue's tail
    env.csr_write('h0014, 32'h40);  // IRQ_ENABLE: queue cut
    env.csr_write('h00A0, 32'h8000_0300 | 1);
    env.wait_cycles(20);
    for (int n = 0; n < 5; n++) begin
      stf_frame f = env.new_frame(srcs[0], tc, port_map_t'(1) << port_q, 1500);
      env.send(f, srcs[0]);
      sent_q.push_back(f);
    end
    wait_sent(300);
    if (drops_other_than(DR_NONE) != 0) stf_status::fail("frames to the queue dropped before the cut");
    $display("CUT_LEAK queue %0d holds %0d frames, %0d cells (model)", qq, env.model.q[qq].size(), env.model.u[qq]);
    env.pause.set(port_q, tc, 0);
    // the queue is read until the bad word; then nothing more leaves it
    for (int c = 0; c < 40000; c += 20) begin
      read_reg('h3360, v);
      if (v != 0) break;
      env.wait_cycles(20);
    end
    if (v != 1) stf_status::fail($sformatf("Q_CUT %0d after the queue was read", v));
    out_seen = env.sb.frames_out[port_q];
    quiet_since = env.sys.cycle;
    while (env.sys.cycle - quiet_since < 3000) begin
      if (env.sb.frames_out[port_q] != out_seen || env.monitors_busy()) begin
        out_seen = env.sb.frames_out[port_q];
        quiet_since = env.sys.cycle;
      end
      env.wait_cycles(10);
    end
    foreach (sent_q[i]) if (!env.sb.delivered.exists(sent_q[i].id)) lost += sent_q[i].cells_stored();
    model_lost = env.model.cut_queue(qq);
    env.model.leaked = lost;
    env.expect_leak = lost;
    env.expect_uncorr[1] = 1;
    env.audit_unchecked = 1;
    $display("CUT_LEAK %0d of %0d frames delivered, %0d cells lost (model queue held %0d)",
             env.sb.frames_out[port_q], sent_q.size(), lost, model_lost);
    if (lost == 0) stf_status::soft_error("no frame lost to the cut");
    if (model_lost != lost)
      stf_status::soft_error($sformatf("model's queue held %0d cells, %0d never arrived", model_lost, lost));
    read_reg('h0098, v);
    if (v != lost) stf_status::soft_error($sformatf("LEAKED %0d, cells lost %0d", v, lost));
    read_reg('h0010, v);
    if (!v[6]) stf_status::soft_error($sformatf("IRQ_STATUS 0x%02h: queue cut bit clear", v));
    check_quiet_pool("CUT_LEAK after the drain");
    read_reg('h334C, v);
    $display("CUT_LEAK AUDIT_ERR %0d", v);
    // a leak that LEAKED counts is not an audit mismatch (Error containment): at most one
    if (v > 1) stf_status::soft_error($sformatf("AUDIT_ERR %0d for one known leak (at most 1)", v));
    // the lossy pool filled to its limit, then lossless traffic needing headroom
    begin
      int fill_ports[$] = '{2, 3, PORTS_PER_PIPE + 2, PORTS_PER_PIPE + 3};
      int fill_srcs[$] = '{0, 1, PORTS_PER_PIPE, PORTS_PER_PIPE + 1};
      fill_shared(fill_ports, fill_srcs, 0, 0, fresh);
      check_quiet_pool("CUT_LEAK after the fill");
      lossless_burst(NUM_PORTS - 1, "CUT_LEAK");
    end
    release_pauses();
    run_traffic();
    env.print_drops();
    env.final_checks();
  endtask

  // Uncorrectable INFO word behind the first frame of a paused lossy queue: the queue is
  // cut when read, its accounting released exactly, P of the lost frames included
  // (PG_CELLS, as a lossless cut gives), their cells LEAKED
  task uc_cut_lossy_p();
    int port_x = 1;
    int src = 2;
    int tc = 0;
    int qq = env.model.uc_queue(port_x, tc);
    stf_frame sent_q[$];
    int lost = 0, model_lost, v, out_seen;
    longint quiet_since;
    for (int g = 0; g < NUM_TC; g++) pause_tc_on(port_x, g);
    sent_q.push_back(env.new_frame(src, tc, port_map_t'(1) << port_x, 300));
    env.send(sent_q[0], src);
    wait_sent(300);
    if (env.model.q[qq].size() != 1) stf_status::fail("the first frame is not queued");
    // the next INFO write is the second frame's node
    env.csr_write('h0014, 32'h40);  // IRQ_ENABLE: queue cut
    env.csr_write('h00A0, 32'h8000_0300 | 2);
    env.wait_cycles(20);
    for (int n = 0; n < 3; n++) begin
      stf_frame f = env.new_frame(src, tc, port_map_t'(1) << port_x, 300);
      env.send(f, src);
      sent_q.push_back(f);
    end
    wait_sent(300);
    if (drops_other_than(DR_NONE) != 0) stf_status::fail("frames to the queue dropped before the cut");
    for (int g = 0; g < NUM_TC; g++) env.pause.set(port_x, g, 0);
    for (int c = 0; c < 20000; c += 20) begin
      read_reg('h3360, v);
      if (v != 0) break;
      env.wait_cycles(20);
    end
    if (v != 1) stf_status::fail($sformatf("Q_CUT %0d after the queue was read", v));
    out_seen = env.sb.frames_out[port_x];
    quiet_since = env.sys.cycle;
    while (env.sys.cycle - quiet_since < 3000) begin
      if (env.sb.frames_out[port_x] != out_seen || env.monitors_busy()) begin
        out_seen = env.sb.frames_out[port_x];
        quiet_since = env.sys.cycle;
      end
      env.wait_cycles(10);
    end
    foreach (sent_q[i]) if (!env.sb.delivered.exists(sent_q[i].id)) lost += sent_q[i].cells_stored();
    model_lost = env.model.cut_queue(qq);
    env.model.leaked = lost;
    env.expect_leak = lost;
    env.expect_uncorr[2] = 1;
    env.audit_unchecked = 1;
    $display("UC_CUT_LOSSY_P %0d of %0d frames delivered, %0d cells lost (model queue held %0d)",
             env.sb.frames_out[port_x], sent_q.size(), lost, model_lost);
    if (lost == 0) stf_status::fail("no frame lost to the cut");
    if (model_lost != lost)
      stf_status::soft_error($sformatf("model's queue held %0d cells, %0d never arrived", model_lost, lost));
    // P of the source's PG, read twice: released once, and it stays so
    for (int k = 0; k < 2; k++) begin
      env.wait_cycles(2000);
      read_reg('h9800 + 'h40 * src + 4 * tc, v);
      if (v != env.model.pcnt[src][tc])
        stf_status::soft_error($sformatf("PG_CELLS[%0d][%0d] P after the cut of a lossy queue: %0d, model %0d",
                                         src, tc, v, env.model.pcnt[src][tc]));
    end
    read_reg('h0098, v);
    if (v != lost) stf_status::soft_error($sformatf("LEAKED %0d, cells lost %0d", v, lost));
    read_reg('h0010, v);
    if (!v[6]) stf_status::soft_error($sformatf("IRQ_STATUS 0x%02h: queue cut bit clear", v));
    check_quiet_pool("UC_CUT_LOSSY_P after the cut");
    read_reg('h334C, v);
    // a leak that LEAKED counts is not an audit mismatch (Error containment): at most one
    if (v > 1) stf_status::soft_error($sformatf("AUDIT_ERR %0d for one known leak (at most 1)", v));
    run_traffic();
    env.final_checks();
  endtask

  // 5. Port disabled with its MAC's credits stopped mid-frame: the frame in progress ends
  // with err (kept credit), the queued frames drain with no credit, the port works after
  task disable_zero_credit();
    int port_d = 5;
    int src = PORTS_PER_PIPE + 2;
    int lp = port_d % PORTS_PER_PIPE;
    int pipe = pipe_of(port_d);
    int returned, v, queued;
    int new_sent = 0;
    env.credit_track_port = port_d;
    set_load(src, 100);
    for (int n = 0; n < 6; n++) env.send(env.new_frame(src, 0, port_map_t'(1) << port_d, 9216), src);
    for (int c = 0; c < 20000; c++) begin
      if (env.egmon[pipe].cur[lp] != null && env.egmon[pipe].cur[lp].data.size() >= 12) break;
      env.wait_cycles(1);
    end
    env.mac.hold_credits[port_d] = 1;
    returned = env.mac.credits_returned[port_d];
    wait_sent(1500);
    queued = 0;
    foreach (env.model.q[qq]) foreach (env.model.q[qq][i]) if (env.model.q[qq][i].port == port_d) queued++;
    if (env.egmon[pipe].cur[lp] == null)
      stf_status::fail("no frame in progress on the port with its credits held");
    $display("DISABLE_ZERO_CREDIT frame in progress: %0d of 72 beats sent, %0d frames queued to the port, credits seen %0d",
             env.egmon[pipe].cur[lp].data.size(), queued, env.credit_view[port_d]);
    if (queued < 2) stf_status::fail("fewer than two frames queued to the port");
    env.csr_write('h0018, ~(32'h1 << port_d) & ((32'h1 << NUM_PORTS) - 1));
    for (int c = 0; c < 20000 && env.sb.disable_cuts == 0; c++) env.wait_cycles(1);
    if (env.sb.disable_cuts != 1) stf_status::fail("the frame in progress did not end (tlast with err)");
    $display("DISABLE_ZERO_CREDIT frame id %0d ended after %0d of %0d beats with err", env.sb.cut_id,
             env.sb.cut_sent, env.sb.cut_nbeats);
    for (int c = 0; c < 200; c++) begin
      read_reg('h0094, v);
      if (v == NUM_CELLS) break;
      env.wait_cycles(100);
    end
    if (v != NUM_CELLS) stf_status::soft_error($sformatf("FREE_CELLS %0d after the drain with credits held", v));
    read_reg('h3200 + 4 * DR_DRAIN_DISABLED, v);
    if (v != env.model.drop_cnt[DR_DRAIN_DISABLED] || v != queued)
      stf_status::soft_error($sformatf("DROP[DRAIN_DISABLED] %0d, model %0d, frames at the write %0d", v,
                                       env.model.drop_cnt[DR_DRAIN_DISABLED], queued));
    read_reg('h334C, v);
    if (v != 0) stf_status::soft_error($sformatf("AUDIT_ERR %0d after the drain", v));
    if (env.mac.credits_returned[port_d] != returned)
      stf_status::soft_error("credits returned while held");
    $display("DISABLE_ZERO_CREDIT outstanding cells of normal traffic at most %0d (CREDIT_INIT %0d)",
             env.peak_outstanding, env.model.credit_init[port_d]);
    if (env.peak_outstanding > env.model.credit_init[port_d] - 1)
      stf_status::soft_error($sformatf("%0d cells of normal traffic outstanding, the kept credit allows %0d",
                                       env.peak_outstanding, env.model.credit_init[port_d] - 1));
    stf_status::checkpoint();
    // credits back, port on, new frames whole and separate
    env.mac.hold_credits[port_d] = 0;
    env.wait_cycles(2000);
    env.csr_write('h0018, (32'h1 << NUM_PORTS) - 1);
    env.sb.disable_cut_port.delete();
    for (int n = 0; n < 6; n++) begin
      env.send(env.new_frame(src, 0, port_map_t'(1) << port_d, (n % 2) ? 300 : 9216), src);
      new_sent++;
    end
    run_traffic();
    env.print_drops();
    if (env.sb.frames_out[port_d] != new_sent)
      stf_status::soft_error($sformatf("port %0d delivered %0d frames after re-enable, sent %0d", port_d,
                                       env.sb.frames_out[port_d], new_sent));
    env.final_checks();
  endtask
endclass
