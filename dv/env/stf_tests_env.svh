// Top-level tests: Self-checks of the environment and the reference model.

class stf_tests_env extends stf_test_base;

  function new(stf_env env);
    super.new(env);
  endfunction

  // Runs the named test if it belongs to this area
  virtual task run_case(string test, output bit found);
    found = 1;
    case (test)
      "env_loopback": env_loopback(0);
      "env_loopback_neg": env_loopback(1);
      "env_model": env_model();
      default: found = 0;
    endcase
  endtask

  // Self-check of the environment: the test bench's loopback stands in for the block
  // (each pipe's ingress straight to its egress). Positive: every frame matched, the
  // model's tallies return to zero. Negative: one corrupted beat must be caught.
  task env_loopback(bit corrupt);
    int sent;
    stf_status::expect_errors = corrupt;
    env.mac.check_depth = 0;  // the loopback ignores credits
    env.check_xoff = 0;
    env.peer.enabled = 0;
    for (int p = 0; p < NUM_PIPES; p++) begin
      env.egmon[p].mode = TR_STALLS;
      env.egmon[p].stall_max = 300;
      env.igdrv[p].idle_pct = 20;
    end
    unicast_traffic(0, 6000, 100);
    sent = 0;
    foreach (env.igdrv[p]) sent += env.igdrv[p].backlog();
    env.drain(100000);
    if (!corrupt) begin
      string m = env.model.idle_error();
      if (m != "") stf_status::error(m);
      if (env.sb.frames_checked != sent)
        stf_status::error($sformatf("%0d frames checked, sent %0d", env.sb.frames_checked, sent));
      env.sb.print_throughput("loopback");
    end else begin
      stf_status::expect_errors = 0;
      if (stf_status::errors == 0) stf_status::fail("corrupted beat not detected");
      $display("corrupted beat detected: %s", stf_status::first_error);
      if (stf_status::errors != 1 || !has_text(stf_status::first_error, "data differs"))
        stf_status::fail($sformatf("%0d errors for one corrupted beat", stf_status::errors));
      stf_status::errors = 0;
    end
  endtask

  task env_model();
    stf_ref_model m = new();
    int doc_shfree;
    int base;
    int first_drop;
    // SHFREE from reset, as the interface specification states it per build
    if (PORTS_PER_PIPE == 8 && NUM_CELLS == 16384) doc_shfree = 6564;
    else if (PORTS_PER_PIPE == 4 && NUM_CELLS == 4096) doc_shfree = 1246;
    else if (PORTS_PER_PIPE == 8 && NUM_CELLS == 4096) doc_shfree = 2304;
    else doc_shfree = 3124;
    if (m.shfree() != doc_shfree)
      stf_status::soft_error(
          $sformatf("model SHFREE from reset %0d, specification %0d", m.shfree(), doc_shfree));
    // DT_LIMIT with alpha 1/64 on queue of port 0, TC 0: frames of 72 and 50 cells from
    // port 1 (beats at cycles 10..131), then a frame C whose SOP is at t. C is dropped iff
    // the shared cells it sees (beats at <= t-4, less the 8 MIN cells) reach
    // (SHFREE - shared cells at <= t-6) >> 6; using the MIN leaves SHFREE as it was.
    base = doc_shfree;
    first_drop = -1;
    for (int t = 20; t < 150; t++) begin
      stf_frame a1, a2, c;
      int vis, old, want_drop;
      m = new();
      m.reg_write('h1000 + 'h10 * m.uc_queue(0, 0), 32'hA, 4'hF);  // alpha = 2^-6
      a1 = make_frame(1, 1, 0, 1, 9216);
      a2 = make_frame(2, 1, 0, 1, 50 * 128);
      c  = make_frame(3, 2, 0, 1, 64);
      feed_frames(m, '{a1, a2, c}, '{10, 82, t});
      for (longint a = 0; a <= t + 2; a++) m.step(a);
      vis = (t - 4 < 10) ? 0 : ((t - 4 > 131) ? 122 : t - 4 - 10 + 1);
      old = (t - 6 < 10) ? 0 : ((t - 6 > 131) ? 122 : t - 6 - 10 + 1);
      vis = (vis > 8) ? vis - 8 : 0;
      old = (old > 8) ? old - 8 : 0;
      want_drop = (vis >= ((base - old) >> 6));
      if (want_drop && first_drop < 0) first_drop = t;
      if (!c.sop_done || (c.reason == DR_DT_LIMIT) != want_drop)
        stf_status::soft_error(
            $sformatf(
            "model DT_LIMIT at SOP %0d: reason %s, expected drop %0d", t, c.reason.name(), want_drop
            ));
    end
    $display("model DT_LIMIT: first SOP dropped at cycle %0d", first_drop);
    if (first_drop <= 20) stf_status::soft_error("DT_LIMIT check does not see both outcomes");
    // XOFF: lossless TC 3 from port 2, frames of 72, 72 and 56 cells from cycles 10, 82
    // and 154. The XOFF_TH-th cell is charged at 10 + XOFF_TH - 1 + 5; a frame goes to
    // HEADROOM whole when its SOP decision (first beat + 1) is at or after that.
    begin
      stf_frame f[3];
      stf_exp e;
      int th = NUM_CELLS / 128;
      int xoff_at = 10 + th - 1 + 5;
      int starts[3] = '{10, 82, 154};
      int sizes[3] = '{72, 72, 56};
      int n_hr = 0;
      int from_hr;
      foreach (starts[k]) if (starts[k] + 1 >= xoff_at) n_hr += sizes[k];
      from_hr = (n_hr < 72) ? n_hr : 72;
      m = new();
      f[0] = make_frame(11, 2, 3, 1, 9216);
      f[1] = make_frame(12, 2, 3, 1, 9216);
      f[2] = make_frame(13, 2, 3, 1, 56 * 128);
      feed_frames(m, '{f[0], f[1], f[2]}, '{10, 82, 154});
      for (longint a = 0; a <= 220; a++) m.step(a);
      if (m.xoff_changed[2][3] != 10 + th - 1 + 5 || !m.xoff[2][3])
        stf_status::soft_error($sformatf(
                               "model XOFF set at %0d (%0d), expected %0d",
                               m.xoff_changed[2][3],
                               m.xoff[2][3],
                               10 + th - 1 + 5
                               ));
      if (m.hr[2][3] != n_hr || m.hr_used != n_hr || m.ll_used != 200 - n_hr)
        stf_status::soft_error($sformatf(
                               "model HR %0d HR_USED %0d LL_USED %0d, expected %0d %0d %0d",
                               m.hr[2][3],
                               m.hr_used,
                               m.ll_used,
                               n_hr,
                               n_hr,
                               200 - n_hr
                               ));
      // releasing the first frame takes headroom first
      e = m.lookup(0, 11);
      if (e == null) stf_status::soft_error("model did not queue a lossless frame");
      else begin
        m.eg_done(e, 300);
        for (longint a = 221; a <= 302; a++) m.step(a);
        if (m.hr[2][3] != n_hr - from_hr || m.ll_used != 200 - n_hr - (72 - from_hr))
          stf_status::soft_error($sformatf(
                                 "model after release: HR %0d LL_USED %0d, expected %0d %0d",
                                 m.hr[2][3],
                                 m.ll_used,
                                 n_hr - from_hr,
                                 200 - n_hr - (72 - from_hr)
                                 ));
      end
    end
    // MIN-only frames: HR_POOL = NC leaves SHFREE 0, so a lossy frame to an empty queue is
    // admitted by its MIN alone; its 9th cell (first SHARED) is its last stored one and it
    // is dropped with DT_LIMIT at EOP, also when that cell is its last beat. 8 cells: kept.
    begin
      stf_frame x, y, z;
      m = new();
      m.reg_write('h0034, NUM_CELLS, 4'hF);
      x = make_frame(21, 2, 0, 2, 9 * 128);
      y = make_frame(22, 2, 0, 4, 8 * 128);
      z = make_frame(23, 2, 0, 8, 30 * 128);
      feed_frames(m, '{x, y, z}, '{10, 30, 50});
      for (longint a = 0; a <= 120; a++) m.step(a);
      if (m.shfree() != 0) stf_status::soft_error($sformatf("model SHFREE %0d, not 0", m.shfree()));
      if (x.reason != DR_DT_LIMIT || x.charged != 9 || m.lookup(1, 21) != null)
        stf_status::soft_error($sformatf(
                               "model MIN-only 9-cell frame: %s, %0d cells charged",
                               x.reason.name(),
                               x.charged
                               ));
      if (y.reason != DR_NONE || m.lookup(2, 22) == null)
        stf_status::soft_error($sformatf("model MIN-only 8-cell frame: %s", y.reason.name()));
      if (z.reason != DR_DT_LIMIT || z.charged != 9)
        stf_status::soft_error($sformatf(
                               "model MIN-only 30-cell frame: %s, %0d cells charged",
                               z.reason.name(),
                               z.charged
                               ));
      if (m.shared_used != 0 || m.u[m.uc_queue(1, 0)] != 0 || m.u[m.uc_queue(3, 0)] != 0 ||
          m.u[m.uc_queue(2, 0)] != 8 || m.drop_cnt[DR_DT_LIMIT] != 2)
        stf_status::soft_error($sformatf(
                               "model after MIN-only rollbacks: SHARED %0d, U %0d/%0d/%0d, DT_LIMIT %0d",
                               m.shared_used,
                               m.u[m.uc_queue(1, 0)],
                               m.u[m.uc_queue(2, 0)],
                               m.u[m.uc_queue(3, 0)],
                               m.drop_cnt[DR_DT_LIMIT]
                               ));
    end
    // Errored MIN-only frames: the 9-cell one's SHARED cell is its last beat, charged after
    // the EOP decision's ERROR; DT_LIMIT wins (EOP order). The 8-cell one stays ERROR.
    begin
      stf_frame w, v;
      m = new();
      m.reg_write('h0034, NUM_CELLS, 4'hF);
      w = make_frame(24, 2, 0, 16, 9 * 128, FK_ERR);
      v = make_frame(25, 2, 0, 32, 8 * 128, FK_ERR);
      feed_frames(m, '{w, v}, '{10, 30});
      for (longint a = 0; a <= 60; a++) m.step(a);
      if (w.reason != DR_DT_LIMIT || w.charged != 9 || v.reason != DR_ERROR ||
          m.drop_cnt[DR_DT_LIMIT] != 1 || m.drop_cnt[DR_ERROR] != 1 || m.events_pending())
        stf_status::soft_error($sformatf(
                               "model errored MIN-only frames: %s (%0d cells), %s; DT_LIMIT %0d ERROR %0d",
                               w.reason.name(),
                               w.charged,
                               v.reason.name(),
                               m.drop_cnt[DR_DT_LIMIT],
                               m.drop_cnt[DR_ERROR]
                               ));
    end
    // Packet release lag: SHFREE 20 from reset; A (17 cells: 8 MIN, 9 SHARED) to queue q,
    // then a 4-cell multicast packet P to ports 1 and 2, copies done at 100 and 200. A frame
    // C to q (U - Umin = 9) is admitted only once P's release shows in SHFREE (11 against
    // 7), which is for SOP t >= 200 + 8.
    for (int t = 204; t <= 210; t++) begin
      stf_frame a_f, p_f, c_f;
      stf_exp c1, c2;
      m = new();
      m.reg_write('h0034, m.def_hr_pool() + m.reset_shfree() - 20, 4'hF);
      a_f = make_frame(31, 4, 0, port_map_t'(1) << 5, 17 * 128);
      p_f = make_frame(32, 3, 0, port_map_t'(6), 4 * 128);
      c_f = make_frame(33, 4, 0, port_map_t'(1) << 5, 64);
      feed_frames(m, '{a_f, p_f, c_f}, '{10, 30, t});
      for (longint a = 0; a <= t + 2; a++) begin
        m.step(a);
        if (a == 100 || a == 200) begin
          stf_exp e = m.lookup((a == 100) ? 1 : 2, 32);
          if (e == null) stf_status::soft_error("model: multicast copy not queued");
          else m.eg_done(e, a);
        end
      end
      if ((c_f.reason == DR_DT_LIMIT) != (t < 208))
        stf_status::soft_error($sformatf(
                               "model packet release lag: SOP at %0d %s, expected %s",
                               t,
                               c_f.reason.name(),
                               (t < 208) ? "DT_LIMIT" : "admitted"
                               ));
    end
    $display("model self-check done");
  endtask
endclass
