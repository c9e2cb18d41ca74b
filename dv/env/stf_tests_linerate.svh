// Top-level tests: line rate measured as the requirements state it: sustained lossless
// incast at 25 Gb/s, and the balanced random full mesh with the line-rate checks on.

class stf_tests_linerate extends stf_test_base;
  localparam int INCAST_CYCLES_WANTED = 10;  // XOFF/XON cycles per source and lossless PG
  localparam longint INCAST_CYCLE_CAP = 2_000_000;
  localparam int MESH_TOKEN_CAP = 10 * (MAX_FRAME_BYTES + WIRE_OVERHEAD) * BYTE_COST;

  function new(stf_env env);
    super.new(env);
  endfunction

  virtual task run_case(string test, output bit found);
    found = 1;
    case (test)
      "incast_line_rate": incast_line_rate();
      "mesh_64": mesh(64, 12000, 0, "mesh 64 B");
      "mesh_129": mesh(129, 12000, 0, "mesh 129 B");
      "mesh_9216": mesh(9216, 30000, 0, "mesh 9216 B");
      "mesh_uniform": mesh(0, 30000, 0, "mesh uniform 64..9216");
      "mesh_bad": mesh(0, 30000, 10, "mesh uniform, 10 % bad");
      "perm_uniform": perm_uniform();
      default: found = 0;
    endcase
  endtask

  // unicast_all's permutation with the mesh's burst slack: the sources offer line rate even
  // when they wait behind other ports' jumbo frames for the pipe's ingress bus
  task perm_uniform();
    foreach (env.igdrv[p]) env.igdrv[p].token_cap = MESH_TOKEN_CAP;
    env.checks.line_rate_on();
    unicast_traffic(0, 30000, 100);
    run_traffic();
    env.sb.print_throughput("perm uniform, burst slack");
    env.checks.report("perm uniform, burst slack");
    env.checks.print_ingress("perm uniform, burst slack");
    env.print_drops();
    for (int r = 1; r < NUM_DROP_REASONS; r++) check_drop_reason(r, 0);
    env.final_checks();
  endtask

  // Frames of one TC waiting in the driver of a source port
  function int pending_of(int src, int tc);
    stf_ig_driver d = env.igdrv[pipe_of(src)];
    int n = 0;
    foreach (d.pending[src%PORTS_PER_PIPE][i]) if (int'(d.pending[src%PORTS_PER_PIPE][i].sb.tc) == tc) n++;
    return n;
  endfunction

  // 15-to-1 incast on both lossless TCs at once with every source at full rate until each
  // source's PGs have been through ten XOFF/XON cycles, sizes 64..9,216, lossy TC 0 from
  // four sources to the same port, the MAC at 25 Gb/s. XOFF_TH 32 and XON_TH 16 (the
  // reduced build's reset values) keep the run short; the headroom a PG takes after XOFF
  // (peer delay, the frame in progress) does not depend on them.
  task incast_line_rate();
    int target = 0;
    int ll_tcs[2] = '{3, 4};
    int lossy_q = env.model.uc_queue(target, 0);
    int lossy_srcs[4] = '{1, 2, PORTS_PER_PIPE, PORTS_PER_PIPE + 1};
    int ll_sent = 0, lossy_sent = 0;
    int peak_read = 0, peak_model_total = 0;
    int peak = 0, peak_port = 0, peak_tc = 0;
    int fewest;
    longint start = env.sys.cycle;
    bit [31:0] v;
    bit err;
    foreach (ll_tcs[k]) begin
      env.csr_write('h0040 + 4 * ll_tcs[k], 32);
      env.csr_write('h0060 + 4 * ll_tcs[k], 16);
    end
    env.csr_write('h1000 + 'h10 * lossy_q, 32'hB);  // alpha 2^-5: the lossy queue fills
    env.checks.line_rate_on();
    env.max_cycles = INCAST_CYCLE_CAP + 1_000_000;
    for (int src = 0; src < NUM_PORTS; src++) if (src != target) set_load(src, 100);
    forever begin
      // keep two frames of each lossless TC waiting at every source: while the peer stops
      // one TC the other goes on, so the source never idles
      for (int src = 0; src < NUM_PORTS; src++) begin
        if (src == target) continue;
        foreach (ll_tcs[k])
        while (pending_of(src, ll_tcs[k]) < 2) begin
          env.send(env.new_frame(src, ll_tcs[k], port_map_t'(1) << target, urange(64, 9216)), src);
          ll_sent++;
        end
        if (src inside {lossy_srcs} && pending_of(src, 0) < 1) begin
          env.send(env.new_frame(src, 0, port_map_t'(1) << target, urange(64, 3000)), src);
          lossy_sent++;
        end
      end
      env.csr_read('h008C, v, err);
      if (int'(v[15:0]) > peak_read) peak_read = v[15:0];
      if (env.model.hr_used > peak_model_total) peak_model_total = env.model.hr_used;
      fewest = 1 << 30;
      for (int src = 0; src < NUM_PORTS; src++)
      if (src != target)
        foreach (ll_tcs[k])
        if (env.checks.xoff_falls[src][ll_tcs[k]] < fewest) fewest = env.checks.xoff_falls[src][ll_tcs[k]];
      if (fewest >= INCAST_CYCLES_WANTED) break;
      if ((env.sys.cycle - start) % 50000 < 40)
        $display("INCAST_LR cycle %0d: fewest XOFF/XON cycles of a PG %0d, HR_USED model %0d",
                 env.sys.cycle - start, fewest, env.model.hr_used);
      if (env.sys.cycle - start > INCAST_CYCLE_CAP) begin
        stf_status::soft_error($sformatf(
                               "incast: %0d cycles, a PG has only %0d XOFF/XON cycles", INCAST_CYCLE_CAP, fewest));
        break;
      end
      if (env.model.drop_cnt[DR_HEADROOM] != 0) begin
        stf_status::soft_error("incast: HEADROOM drop");
        break;
      end
      env.wait_cycles(40);
    end
    $display("INCAST_LR sources stopped at cycle %0d after %0d cycles of sustained load",
             env.sys.cycle, env.sys.cycle - start);
    // the frames already queued at the sources still go; HR_USED read while they drain
    for (int c = 0; c < 400000 && (env.drivers_busy() || env.model.hr_used > 0); c += 50) begin
      env.csr_read('h008C, v, err);
      if (int'(v[15:0]) > peak_read) peak_read = v[15:0];
      if (env.model.hr_used > peak_model_total) peak_model_total = env.model.hr_used;
      env.wait_cycles(50);
    end
    run_traffic(600000);
    env.print_drops();
    // peak headroom per port and PG (the model; no per-PG watermark register is built)
    for (int src = 0; src < NUM_PORTS; src++) begin
      if (src == target) continue;
      $display("INCAST_LR source %2d: TC 3 peak HR %3d cells, %2d XOFF / %2d XON; TC 4 peak HR %3d cells, %2d XOFF / %2d XON",
               src, env.model.peak_hr[src][3], env.checks.xoff_rises[src][3],
               env.checks.xoff_falls[src][3], env.model.peak_hr[src][4],
               env.checks.xoff_rises[src][4], env.checks.xoff_falls[src][4]);
      foreach (ll_tcs[k])
      if (env.model.peak_hr[src][ll_tcs[k]] > peak) begin
        peak = env.model.peak_hr[src][ll_tcs[k]];
        peak_port = src;
        peak_tc = ll_tcs[k];
      end
    end
    env.checks.report("incast 15-to-1");
    $display("INCAST_LR peak HR %0d cells (port %0d TC %0d, limit 193); HR_USED peak read %0d, model %0d; fewest XOFF/XON cycles of a PG %0d (wanted %0d); %0d jumbos in progress at XOFF",
             peak, peak_port, peak_tc, peak_read, peak_model_total, fewest, INCAST_CYCLES_WANTED,
             env.checks.jumbo_at_xoff);
    $display("INCAST_LR lossless %0d sent, %0d delivered; lossy %0d sent, %0d delivered, %0d DT_LIMIT",
             ll_sent, env.sb.frames_out_tc[target][3] + env.sb.frames_out_tc[target][4],
             lossy_sent, env.sb.frames_out_tc[target][0], env.model.drop_cnt[DR_DT_LIMIT]);
    if (fewest < INCAST_CYCLES_WANTED)
      stf_status::soft_error($sformatf("a PG saw %0d XOFF/XON cycles, wanted %0d", fewest,
                                       INCAST_CYCLES_WANTED));
    if (env.checks.jumbo_at_xoff == 0)
      stf_status::soft_error("no jumbo frame was in progress at an XOFF");
    if (peak > HR_LIMIT_CELLS)
      stf_status::soft_error($sformatf(
                             "headroom of port %0d TC %0d peaked at %0d cells (limit 193)",
                             peak_port,
                             peak_tc,
                             peak
                             ));
    if (peak == 0) stf_status::soft_error("incast never used headroom");
    if (peak_read > peak_model_total + 32 || peak_read < peak_model_total / 2)
      stf_status::soft_error(
          $sformatf("HR_USED read peak %0d against model peak %0d", peak_read, peak_model_total));
    if (env.model.drop_cnt[DR_HEADROOM] != 0 ||
        env.sb.frames_out_tc[target][3] + env.sb.frames_out_tc[target][4] != ll_sent)
      stf_status::soft_error($sformatf(
                             "lossless frames lost: %0d sent, %0d delivered, %0d HEADROOM drops",
                             ll_sent,
                             env.sb.frames_out_tc[target][3] + env.sb.frames_out_tc[target][4],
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

  // Balanced random full mesh: each source sends rounds of one frame to every port in a
  // random order, at 100 % of line rate with burst slack of ten jumbo frames (so that a
  // source waiting for the pipe's ingress bus loses no rate), lossy TCs. Each egress is
  // loaded 100 % on average with short-term contention: the test expects no drop but
  // DT_LIMIT, and a DT_LIMIT drop only where the model predicts it (the scoreboard fails
  // any frame whose fate differs); bad frames in mesh_bad as in bad_input.
  function void mesh_traffic(int size, int cycles, int bad_pct);
    foreach (env.igdrv[p]) env.igdrv[p].token_cap = MESH_TOKEN_CAP;
    for (int src = 0; src < NUM_PORTS; src++) begin
      longint budget = (longint'(cycles) * LINE_TOKENS) / BYTE_COST;
      longint bytes = 0;
      set_load(src, 100);
      while (bytes < budget) begin
        int order[NUM_PORTS];
        foreach (order[i]) order[i] = i;
        shuffle(order);
        foreach (order[i]) begin
          int len = (size > 0) ? size : urange(MIN_FRAME_BYTES, MAX_FRAME_BYTES);
          frame_kind_e kind = (urange(0, 99) < bad_pct) ? bad_kind() : FK_GOOD;
          stf_frame f = env.new_frame(src, lossy_tc(), port_map_t'(1) << order[i], len, kind);
          env.send(f, src);
          bytes += f.length() + WIRE_OVERHEAD;
        end
      end
    end
  endfunction

  task mesh(int size, int cycles, int bad_pct, string label);
    env.checks.line_rate_on();
    mesh_traffic(size, cycles, bad_pct);
    run_traffic();
    env.checks.report(label);
    env.checks.print_ingress(label);
    env.print_drops();
    $display("MESH %s: %0d frames delivered, %0d DT_LIMIT drops (each predicted by the model)",
             label, env.sb.frames_checked, env.model.drop_cnt[DR_DT_LIMIT]);
    for (int r = 1; r < NUM_DROP_REASONS; r++) begin
      check_drop_reason(r, bad_pct);
    end
    if (bad_pct > 0)
      foreach (env.model.drop_cnt[r])
        if (r inside {DR_ERROR, DR_RUNT, DR_GIANT} && env.model.drop_cnt[r] == 0)
          stf_status::soft_error($sformatf("traffic had no %s frame", drop_e'(r)));
    if (env.sb.frames_checked < NUM_PORTS) stf_status::soft_error("too few frames delivered");
    env.final_checks();
  endtask

  // Admissible mesh traffic: DT_LIMIT only (short-term oversubscription), plus the bad
  // frames' own reasons when bad frames are sent
  function void check_drop_reason(int r, int bad_pct);
    bit allowed = (r == DR_DT_LIMIT) ||
        (bad_pct > 0 && r inside {DR_ERROR, DR_RUNT, DR_GIANT});
    if (!allowed && env.model.drop_cnt[r] > 0)
      stf_status::soft_error($sformatf("mesh traffic: model predicts %0d drops (%s)",
                                       env.model.drop_cnt[r], drop_e'(r)));
  endfunction
endclass
