// Top-level tests: Lossless incast and headroom.

class stf_tests_lossless extends stf_test_base;

  function new(stf_env env);
    super.new(env);
  endfunction

  // Runs the named test if it belongs to this area
  virtual task run_case(string test, output bit found);
    found = 1;
    case (test)
      "incast_lossless": incast_lossless();
      "hr_two_jumbo": hr_two_jumbo();
      "xoff_sop_lag": xoff_sop_lag();
      default: found = 0;
    endcase
  endtask

  // 15-to-1 incast on lossless TC 3, the PFC peer stopping each source 850 cycles after
  // our XOFF, plus lossy TC 0 to the same port. Headroom per PG must stay within 193
  // cells and only the lossy frames may be dropped (DT_LIMIT).
  task incast_lossless();
    int target = 0;
    int lossy_q = env.model.uc_queue(target, 0);
    int lossy_srcs[4] = '{1, 2, PORTS_PER_PIPE, PORTS_PER_PIPE + 1};
    int ll_sent = 0;
    int lossy_sent = 0;
    int peak_model = 0, peak_port = 0;
    int peak_read = 0, peak_model_total = 0;
    bit [31:0] v;
    bit err;
    env.csr_write('h1000 + 'h10 * lossy_q, 32'hB);  // alpha 2^-5: the lossy queue fills
    // a 3x MAC keeps the drain short; the port is still oversubscribed 5:1
    env.mac.rate_tokens[target] = 3 * LINE_TOKENS;
    for (int src = 0; src < NUM_PORTS; src++) begin
      int cells = 0;
      if (src == target) continue;
      set_load(src, 100);
      while (cells < 200) begin
        stf_frame f = env.new_frame(src, 3, port_map_t'(1) << target, urange(1000, 9216));
        env.send(f, src);
        cells += f.nbeats();
        ll_sent++;
        if (src inside {lossy_srcs})
          for (int n = 0; n < 6; n++) begin
            env.send(env.new_frame(src, 0, port_map_t'(1) << target, urange(64, 3000)), src);
            lossy_sent++;
          end
      end
    end
    // HR_USED read back while the incast lasts
    for (int c = 0; c < 200000 && (env.drivers_busy() || env.model.hr_used > 0); c += 50) begin
      env.csr_read('h008C, v, err);
      if (int'(v[15:0]) > peak_read) peak_read = v[15:0];
      if (env.model.hr_used > peak_model_total) peak_model_total = env.model.hr_used;
      env.wait_cycles(50);
    end
    run_traffic();
    env.print_drops();
    for (int i = 0; i < NUM_PORTS; i++)
      if (env.model.peak_hr[i][3] > peak_model) begin
        peak_model = env.model.peak_hr[i][3];
        peak_port  = i;
      end
    $display(
        "INCAST peak headroom %0d cells (port %0d, TC 3) of HR_LIMIT 193; HR_USED peak read %0d, model %0d; XOFF rises %0d",
        peak_model, peak_port, peak_read, peak_model_total, env.peer.xoff_rises);
    $display("INCAST lossless %0d sent, %0d delivered; lossy %0d sent, %0d delivered, %0d DT_LIMIT",
             ll_sent, env.sb.frames_out_tc[target][3], lossy_sent, env.sb.frames_out_tc[target][0],
             env.model.drop_cnt[DR_DT_LIMIT]);
    if (env.peer.xoff_rises == 0) stf_status::soft_error("incast never raised o_pfc_xoff");
    if (peak_model == 0) stf_status::soft_error("incast never used headroom");
    if (peak_model > HR_LIMIT_CELLS)
      stf_status::soft_error(
          $sformatf(
          "headroom of port %0d TC 3 peaked at %0d cells (limit 193)", peak_port, peak_model));
    if (peak_read > (NUM_PORTS - 1) * HR_LIMIT_CELLS)
      stf_status::soft_error($sformatf("HR_USED read %0d, above 15 x 193", peak_read));
    // reads are sampled every 50 cycles: the read peak cannot exceed the model's by more
    // than the charge lag allows, nor miss most of it
    if (peak_read > peak_model_total + 32 || peak_read < peak_model_total / 2)
      stf_status::soft_error(
          $sformatf("HR_USED read peak %0d against model peak %0d", peak_read, peak_model_total));
    if (env.model.drop_cnt[DR_HEADROOM] != 0 || env.sb.frames_out_tc[target][3] != ll_sent)
      stf_status::soft_error($sformatf(
                             "lossless frames lost: %0d sent, %0d delivered, %0d HEADROOM drops",
                             ll_sent,
                             env.sb.frames_out_tc[target][3],
                             env.model.drop_cnt[DR_HEADROOM]
                             ));
    if (env.model.drop_cnt[DR_DT_LIMIT] == 0)
      stf_status::soft_error("lossy traffic to the incast port took no DT_LIMIT drop");
    if (drops_other_than(DR_DT_LIMIT) != 0)
      stf_status::soft_error("drops other than DT_LIMIT in the incast");
    if (env.sb.frames_out_tc[target][0] + env.model.drop_cnt[DR_DT_LIMIT] != lossy_sent)
      stf_status::soft_error("lossy frames neither delivered nor dropped");
    env.final_checks();
  endtask

  // 1. Per-frame lossless bucket with a store-and-forward peer: 127 cells, a jumbo whose
  // first cell sets XOFF (LOSSLESS bucket), 129-byte frames, and a second jumbo whose wire
  // time starts just before the peer stops. Headroom holds only frames started after XOFF.
  task hr_two_jumbo();
    int src = 2;
    int dst = PORTS_PER_PIPE + 1;
    int lport = src % PORTS_PER_PIPE;
    stf_ig_driver drv = env.igdrv[pipe_of(src)];
    int th = env.model.xoff_th[3];
    int w129 = ((129 + WIRE_OVERHEAD) * BYTE_COST + LINE_TOKENS - 1) / LINE_TOKENS;
    int sent = 0;
    int cells = 0;
    longint rise = -1, stop = -1;
    stf_frame j1, j2;
    int peak;
    stf_exp e1;
    pause_tc_on(dst, 3);
    drv.store_fwd[lport] = 1;
    // P - HR to XOFF_TH - 1: 129-byte frames (2 cells), a 64-byte one if odd
    while (cells + 2 <= th - 1) begin
      env.send(env.new_frame(src, 3, port_map_t'(1) << dst, 129), src);
      cells += 2;
      sent++;
    end
    if (cells < th - 1) begin
      env.send(env.new_frame(src, 3, port_map_t'(1) << dst, 64), src);
      cells++;
      sent++;
    end
    j1 = env.new_frame(src, 3, port_map_t'(1) << dst, 9216);
    env.send(j1, src);
    sent++;
    // 129-byte frames back to back; J2 when one more 129-byte frame would start past the stop
    for (int c = 0; c < 20000 && j2 == null; c++) begin
      if (rise < 0 && env.port_vif.pfc_xoff[src][3] === 1'b1) begin
        rise = env.sys.cycle + 1;
        stop = rise + env.peer.delay;
      end
      if (drv.pending[lport].size() == 0) begin
        longint s = drv.wire_end(lport);
        if (stop >= 0 && s <= stop && s + w129 > stop) begin
          j2 = env.new_frame(src, 3, port_map_t'(1) << dst, 9216);
          env.send(j2, src);
          sent++;
        end else if (stop < 0 || s <= stop) begin
          env.send(env.new_frame(src, 3, port_map_t'(1) << dst, 129), src);
          sent++;
        end
      end
      env.wait_cycles(1);
    end
    if (j2 == null) stf_status::fail("o_pfc_xoff never rose, or the second jumbo found no slot");
    wait_sent(300);
    e1 = env.model.lookup(dst, j1.id);
    peak = env.model.peak_hr[src][3];
    $display("HR_TWO_JUMBO XOFF seen at %0d, peer stop %0d; J2 wire time from %0d (%0d before the stop); %0d frames, peak HR %0d cells (limit 193), HR_USED model %0d, DROP HEADROOM %0d",
             rise, stop, j2.wire_start, stop - j2.wire_start, sent, peak, env.model.hr_used,
             env.model.drop_cnt[DR_HEADROOM]);
    if (e1 == null) stf_status::soft_error("first jumbo not queued");
    else if (env.model.xoff_changed[src][3] != e1.frame.sop_cycle + 5)
      stf_status::soft_error($sformatf("XOFF set at %0d, not at the first jumbo's first cell (%0d)",
                                       env.model.xoff_changed[src][3], e1.frame.sop_cycle + 5));
    if (j2.wire_start < 0 || j2.wire_start > stop || j2.wire_start < stop - 2 * w129)
      stf_status::soft_error($sformatf("second jumbo's wire time started at %0d, stop %0d",
                                       j2.wire_start, stop));
    if (peak > HR_LIMIT_CELLS)
      stf_status::soft_error($sformatf("headroom peak %0d cells, above 193", peak));
    // egress paused, the source stopped: the pools stand still
    begin
      int hr_reg, ll_reg;
      read_reg('h008C, hr_reg);
      read_reg('h0088, ll_reg);
      $display("HR_TWO_JUMBO HR_USED %0d (model %0d), LL_USED %0d (model %0d)", hr_reg,
               env.model.hr_used, ll_reg, env.model.ll_used);
      if (hr_reg != env.model.hr_used || ll_reg != env.model.ll_used)
        stf_status::soft_error($sformatf("HR_USED %0d LL_USED %0d, model %0d %0d", hr_reg, ll_reg,
                                         env.model.hr_used, env.model.ll_used));
    end
    if (env.model.hr_used == 0) stf_status::soft_error("no headroom used");
    release_pauses();
    run_traffic();
    env.print_drops();
    if (drops_other_than(DR_NONE) != 0 || env.sb.frames_out_tc[dst][3] != sent)
      stf_status::soft_error($sformatf("lossless frames: %0d sent, %0d delivered", sent,
                                       env.sb.frames_out_tc[dst][3]));
    env.final_checks();
  endtask

  // SOP sample of XOFF ("Lags": charges of beats up to t - 4). LL_FLOOR = LL_POOL - 8, so
  // the 9th LOSSLESS cell sets XOFF of every lossless PG: it is beat 8 of frame A (16
  // cells, pipe 0). On pipe 1 a lossy spacer of n beats puts the SOP of B (2 cells, other
  // PG, lossless) at offset d = n - 8 from that beat. Egress of the lossless TC is paused:
  // B goes to HEADROOM iff d >= 4, read back in HR_USED and LL_USED. Offsets 3 and 4 must
  // both be measured.
  task xoff_sop_lag();
    int tc = -1;
    int dst = PORTS_PER_PIPE - 1;  // pipe 0
    int lossy_dst = PORTS_PER_PIPE;
    int src_a = 1;
    int src_s = PORTS_PER_PIPE + 1;
    int src_b = PORTS_PER_PIPE + 2;
    int k = 8;  // XOFF when LL_USED > LL_POOL - LL_FLOOR = k
    bit seen[int];
    env.peer.enabled = 0;  // the sources keep sending after XOFF
    for (int g = NUM_TC - 1; g >= 0; g--) if (env.model.lossless_tc[g]) tc = g;
    if (tc < 0) stf_status::fail("no lossless TC at reset");
    env.csr_write('h0038, env.model.ll_pool - k);
    for (int n = k + 2; n <= k + 6; n++) begin
      stf_frame a, sp, b;
      stf_exp ea, eb;
      int d, hr_reg, ll_reg;
      bit want_hr;
      pause_tc_on(dst, tc);
      a = env.new_frame(src_a, tc, port_map_t'(1) << dst, 16 * CELL_BYTES);
      sp = env.new_frame(src_s, 0, port_map_t'(1) << lossy_dst, n * CELL_BYTES);
      b = env.new_frame(src_b, tc, port_map_t'(1) << dst, 2 * CELL_BYTES);
      env.send(a, src_a);
      env.send(sp, src_s);
      // B queued once the spacer has started: it follows the spacer's last beat
      for (int c = 0; c < 1000 && env.igdrv[1].cur != sp; c++) env.wait_cycles(1);
      env.send(b, src_b);
      wait_sent(40);
      ea = env.model.lookup(dst, a.id);
      eb = env.model.lookup(dst, b.id);
      if (ea == null || eb == null) begin
        stf_status::soft_error($sformatf("spacer %0d: A or B not queued in the model", n));
        break;
      end
      if (ea.frame.eop_cycle - ea.frame.sop_cycle != 15)
        stf_status::fail("frame A not taken one beat a cycle");
      d = int'(eb.frame.sop_cycle - (ea.frame.sop_cycle + k));
      want_hr = d >= 4;
      seen[d] = 1;
      read_reg('h008C, hr_reg);
      read_reg('h0088, ll_reg);
      $display("XOFF_SOP_LAG spacer %0d: B's SOP %0d cycles after the crossing beat; bucket %s (model %s); HR_USED %0d LL_USED %0d (model %0d %0d)",
               n, d, want_hr ? "HEADROOM" : "LOSSLESS", eb.frame.hr_bucket ? "HEADROOM" : "LOSSLESS",
               hr_reg, ll_reg, env.model.hr_used, env.model.ll_used);
      if (eb.frame.hr_bucket != want_hr)
        stf_status::soft_error($sformatf("model: B at offset %0d in %s", d,
                                         eb.frame.hr_bucket ? "HEADROOM" : "LOSSLESS"));
      if (hr_reg != env.model.hr_used || ll_reg != env.model.ll_used)
        stf_status::soft_error($sformatf(
                               "offset %0d: HR_USED %0d LL_USED %0d, model %0d %0d",
                               d,
                               hr_reg,
                               ll_reg,
                               env.model.hr_used,
                               env.model.ll_used
                               ));
      if (hr_reg != (want_hr ? 2 : 0) || ll_reg != (want_hr ? 16 : 18))
        stf_status::soft_error($sformatf("offset %0d: HR_USED %0d LL_USED %0d, expected %0d %0d", d,
                                         hr_reg, ll_reg, want_hr ? 2 : 0, want_hr ? 16 : 18));
      // drain, then let XOFF clear and the sources' tokens refill
      env.pause.set(dst, tc, 0);
      for (int c = 0; c < 20000 && (env.model.queued_frames > 0 || env.model.ll_used > 0 ||
                                    env.model.hr_used > 0); c++)
        env.wait_cycles(1);
      env.wait_cycles(600);
    end
    if (!seen.exists(3) || !seen.exists(4))
      stf_status::fail("offsets 3 and 4 from the crossing beat not both placed");
    run_traffic();
    env.print_drops();
    if (drops_other_than(DR_NONE) != 0) stf_status::soft_error("frames dropped");
    env.final_checks();
  endtask
endclass
