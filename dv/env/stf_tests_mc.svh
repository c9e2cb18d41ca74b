// Top-level tests: Multicast: replication, errors, paused queues, order and packet release.

class stf_tests_mc extends stf_test_base;

  function new(stf_env env);
    super.new(env);
  endfunction

  // Runs the named test if it belongs to this area
  virtual task run_case(string test, output bit found);
    found = 1;
    case (test)
      "multicast_basic": multicast_basic();
      "mc_uc_order": mc_uc_order();
      "mc_release_dt": mc_release_dt();
      "mc_jumbo_error": mc_jumbo_error();
      "mc_paused_queue": mc_paused_queue();
      "mc_alpha_clamp": mc_alpha_clamp();
      default: found = 0;
    endcase
  endtask

  task multicast_basic();
    int disabled = NUM_PORTS - 1;
    env.csr_write('h0018, ~(32'h1 << disabled) & ((32'h1 << NUM_PORTS) - 1));
    for (int src = 0; src < NUM_PORTS - 1; src++) begin
      set_load(src, 15);
      for (int k = 0; k < 12; k++) begin
        port_map_t bm = '0;
        int ncopies = urange(2, 5);
        while ($countones(bm) < ncopies) bm[urange(0, NUM_PORTS-1)] = 1'b1;
        if (k % 4 == 0) bm[src] = 1'b1;  // source port in the bitmap: suppressed
        if (k % 4 == 1) bm[disabled] = 1'b1;  // disabled port: suppressed
        env.send(env.new_frame(src, lossy_tc(), bm, urange(64, 3000)), src);
      end
      // unicast to the disabled port and a lossless multicast: dropped at SOP
      env.send(env.new_frame(src, 0, port_map_t'(1) << disabled, 300), src);
      if (src % 4 == 0) env.send(env.new_frame(src, 3, 3 << 1, 300), src);
    end
    run_traffic();
    env.print_drops();
    if (env.model.sup_src == 0 || env.model.sup_dis == 0 || env.model.copies_planned == 0)
      stf_status::soft_error("multicast traffic did not exercise copies and both suppressions");
    env.final_checks();
  endtask

  // Jumbo multicast frames (72 cells, over every bank) with the error flag on the last
  // beat, between good ones: each errored frame is dropped with ERROR and rolled back,
  // every good copy arrives, and every cell is free after the drain.
  task mc_jumbo_error();
    int n_err = 0;
    int n_good = 0;
    for (int src = 0; src < NUM_PORTS; src += 3) begin
      set_load(src, 100);
      for (int k = 0; k < 6; k++) begin
        port_map_t bm = '0;
        frame_kind_e kind = (k % 2 == 0) ? FK_ERR : FK_GOOD;
        while ($countones(bm) < 3) begin
          int p = urange(0, NUM_PORTS - 1);
          if (p != src) bm[p] = 1'b1;
        end
        env.send(env.new_frame(src, lossy_tc(), bm, MAX_FRAME_BYTES, kind), src);
        if (kind == FK_ERR) n_err++;
        else n_good++;
      end
    end
    run_traffic();
    env.print_drops();
    $display("MC_JUMBO_ERROR %0d errored and %0d good 9,216-byte multicast frames: %0d ERROR drops, %0d copies planned",
             n_err, n_good, env.model.drop_cnt[DR_ERROR], env.model.copies_planned);
    if (env.model.drop_cnt[DR_ERROR] != n_err)
      stf_status::soft_error($sformatf("%0d ERROR drops, %0d errored frames sent",
                                       env.model.drop_cnt[DR_ERROR], n_err));
    if (env.model.copies_planned != 3 * n_good)
      stf_status::soft_error($sformatf("%0d copies planned, %0d expected", env.model.copies_planned,
                                       3 * n_good));
    env.final_checks();
  endtask

  // A port paused on every TC while multicast to it and to other ports flows: its
  // multicast queues (alpha 1/64) fill to their dynamic threshold and refuse further
  // copies (CPY_DROP); copies to the other ports keep flowing; after the pause the queued
  // copies leave. Frames are spaced so that each copy check sees settled counters.
  task mc_paused_queue();
    int port_p = 2;
    int srcs[3] = '{0, PORTS_PER_PIPE, PORTS_PER_PIPE + 1};
    int sent = 0;
    for (int g = 0; g < NUM_TC; g++) env.pause.set(port_p, g, 1);
    for (int k = 0; k < MC_QUEUES_PER_PORT; k++)
      env.csr_write('h1000 + 'h10 * (NUM_UC_QUEUES + port_p * MC_QUEUES_PER_PORT + k), 32'hA);
    foreach (srcs[i]) begin
      set_load(srcs[i], 10);
      for (int n = 0; n < 40; n++) begin
        int other;
        do other = urange(0, NUM_PORTS - 1); while (other == port_p || other == srcs[i]);
        env.send(env.new_frame(srcs[i], lossy_tc(), port_map_t'(1) << port_p |
                               port_map_t'(1) << other, urange(129, 600)), srcs[i]);
        sent++;
      end
    end
    wait_sent(2000);
    begin
      bit [31:0] v, qd;
      bit err;
      env.csr_read('h3358, v, err);
      env.csr_read('h2000 + 4 * (NUM_UC_QUEUES + port_p * MC_QUEUES_PER_PORT), qd, err);
      $display("MC_PAUSED_QUEUE %0d packets to port %0d and one other: CPY_DROP %0d (model %0d), QDEPTH %0d (model %0d), SHFREE limit %0d",
               sent, port_p, v, env.model.cpy_drop, qd,
               env.model.u[NUM_UC_QUEUES+port_p*MC_QUEUES_PER_PORT], env.model.shfree() >>> 6);
    end
    if (env.sb.frames_out[port_p] != 0)
      stf_status::soft_error($sformatf("paused port %0d sent %0d frames", port_p,
                                       env.sb.frames_out[port_p]));
    if (env.model.cpy_drop == 0)
      stf_status::soft_error("the paused port's multicast queues refused no copy");
    env.pause.reset();
    run_traffic();
    env.print_drops();
    if (env.model.copies_planned + env.model.cpy_drop != 2 * sent)
      stf_status::soft_error($sformatf("%0d copies planned and %0d refused, %0d expected",
                                       env.model.copies_planned, env.model.cpy_drop, 2 * sent));
    env.final_checks();
  endtask

  task mc_uc_order();
    int target = 1;
    int tc = 0;
    for (int k = 0; k < 4; k++) begin
      int src = (k < 2) ? 2 + k : PORTS_PER_PIPE + k;
      set_load(src, 20);
      for (int n = 0; n < 40; n++) begin
        port_map_t bm = port_map_t'(1) << target;
        if (urange(0, 1)) bm[(target+urange(1, NUM_PORTS-1))%NUM_PORTS] = 1'b1;
        env.send(env.new_frame(src, tc, bm, urange(64, 1500)), src);
      end
    end
    run_traffic();
    env.print_drops();
    $display("port %0d: %0d frames checked in queue order (unicast and multicast queues)", target,
             env.sb.frames_out[target]);
    if (env.model.copies_planned == 0) stf_status::soft_error("no multicast copy");
    env.final_checks();
  endtask

  // 6. Multicast packets to three ports while lossy unicast to another port sits at its DT
  // limit: its admissions depend on when packets release their shared cells
  task mc_release_dt();
    int port_u = 3;
    int qq = env.model.uc_queue(port_u, 0);
    int uc_srcs[2] = '{6, PORTS_PER_PIPE + 5};
    int mc_src = PORTS_PER_PIPE + 1;
    port_map_t bm = (port_map_t'(1) << (PORTS_PER_PIPE + 2)) | (port_map_t'(1) << (PORTS_PER_PIPE + 3)) |
        (port_map_t'(1) << (PORTS_PER_PIPE + 4));
    int base = 200;
    int v;
    int peak_u = 0;
    int low_shfree = NUM_CELLS;
    int base_model;
    int n_mc = 300;
    // SHFREE from reset cut to 200 cells by a larger HR_POOL (no lossless traffic here)
    env.csr_write('h0034, env.model.hr_pool + (env.model.reset_shfree() - base));
    base_model = env.model.shfree();
    env.csr_write('h0028, 32'h3);  // ALPHA_MC 8: multicast SOP checks far from their limit
    for (int p = 0; p < NUM_PORTS; p++)
    for (int k = 0; k < MC_QUEUES_PER_PORT; k++)
    env.csr_write('h1000 + 'h10 * (NUM_UC_QUEUES + p * MC_QUEUES_PER_PORT + k), 32'h3);
    env.wait_cycles(50);
    read_reg('h0080, v);
    if (v != base_model) stf_status::soft_error($sformatf("SHFREE %0d after the HR_POOL write, model %0d", v, base_model));
    foreach (uc_srcs[k]) begin
      set_load(uc_srcs[k], 100);
      for (int n = 0; n < 900; n++)
      env.send(env.new_frame(uc_srcs[k], 0, port_map_t'(1) << port_u, urange(64, 300)), uc_srcs[k]);
    end
    set_load(mc_src, 100);
    for (int n = 0; n < n_mc; n++) env.send(env.new_frame(mc_src, 1, bm, urange(200, 1000)), mc_src);
    while (env.drivers_busy()) begin
      if ($test$plusargs("POOL_DIAG")) begin
        int sh_reg, qd_reg;
        read_reg('h0084, sh_reg);
        read_reg('h2000 + 4 * qq, qd_reg);
        $display("DIAG %0d SHARED_USED %0d model %0d, QDEPTH %0d model %0d, Umin model %0d", env.sys.cycle,
                 sh_reg, env.model.shared_used, qd_reg, env.model.u[qq], env.model.umin[qq]);
      end
      if (env.model.u[qq] > peak_u) peak_u = env.model.u[qq];
      if (env.model.shfree() < low_shfree) low_shfree = env.model.shfree();
      env.wait_cycles(10);
    end
    run_traffic();
    env.print_drops();
    $display("MC_RELEASE_DT SHFREE base %0d (model %0d after the write), lowest %0d; queue %0d peak U %0d, %0d DT_LIMIT; %0d SOP decisions within 8 cycles of a packet release and within its cells of the limit; %0d copies",
             base, base_model,
             low_shfree, qq, peak_u, env.model.drop_cnt[DR_DT_LIMIT],
             env.model.release_close_calls, env.model.copies_planned);
    if (env.model.drop_cnt[DR_DT_LIMIT] == 0) stf_status::soft_error("no DT_LIMIT drop");
    if (env.model.release_close_calls < 20)
      stf_status::soft_error($sformatf("only %0d admissions near a packet release and the limit",
                                       env.model.release_close_calls));
    read_reg('h3200 + 4 * DR_DT_LIMIT, v);
    $display("MC_RELEASE_DT DROP[DT_LIMIT] register %0d, model %0d", v, env.model.drop_cnt[DR_DT_LIMIT]);
    // every packet of 2..8 cells is released before the walker frees its cells: the
    // RECLAIM peak cannot stay 0, or the peak check in the final checks proves nothing
    begin
      bit [31:0] r;
      bit err;
      env.csr_read('h009C, r, err);
      if (r[31:16] == 0)
        stf_status::soft_error($sformatf("RECLAIM peak 0 after %0d multicast packets", n_mc));
    end
    env.final_checks();
  endtask
  // Alpha codes out of range on a paused port's multicast queue: codes below -6 act as
  // -6, above 3 as 3 (Register map). 40 one-cell packets to {X, Y}: at -6 the packet-entry
  // test holds 15 copies (C < (1,024 - C - 1) / 64); codes 0x8 and 0x9 hold the same. Code
  // 0x5 with SHFREE cut to 20 cells: the copies held are those of alpha 8 (the model's)
  task mc_alpha_clamp();
    bit [3:0] codes[$] = '{4'hA, 4'h8, 4'h9, 4'h5};
    int port_x = 1;
    int port_y = PORTS_PER_PIPE + 2;
    int src = 0;
    int qq = env.model.mc_queue(port_x, 0);
    port_map_t bm = (port_map_t'(1) << port_x) | (port_map_t'(1) << port_y);
    int v;
    int one_code;
    // +ALPHA_CODE=<n>: that code alone
    if ($value$plusargs("ALPHA_CODE=%d", one_code)) codes = '{4'(one_code)};
    // the other copy's queue far from its limits
    env.csr_write('h1000 + 'h10 * env.model.mc_queue(port_y, 0), 32'h3);
    foreach (codes[k]) begin
      int gap = 40;
      int cpy_before = env.model.cpy_drop;
      if (codes[k] == 4'h5) begin
        // SHFREE cut by a larger HR_POOL (no lossless traffic here), ALPHA_MC 8: the copy
        // test, which sees the packet's own cell, is the one that binds
        env.csr_write('h0034, env.model.hr_pool + (env.model.shfree() - 20));
        env.csr_write('h0028, 32'h3);
        gap = 200;
      end
      env.csr_write('h1000 + 'h10 * qq, 32'(codes[k]));
      for (int g = 0; g < NUM_TC; g++) pause_tc_on(port_x, g);
      for (int n = 0; n < 40; n++) begin
        env.send(env.new_frame(src, 0, bm, 64), src);
        wait_sent(gap);
      end
      wait_sent(300);
      read_reg('h2000 + 4 * qq, v);
      $display("MC_ALPHA_CLAMP code 0x%h: QDEPTH[%0d] %0d, model %0d; %0d copies refused, SHFREE model %0d", codes[k],
               qq, v, env.model.u[qq], env.model.cpy_drop - cpy_before, env.model.shfree());
      if (v != env.model.u[qq] || (codes[k] != 4'h5 && v != 15))
        stf_status::soft_error($sformatf("QCFG alpha code 0x%h: QDEPTH of the multicast queue %0d, expected %0d (model %0d)",
                                         codes[k], v, (codes[k] == 4'h5) ? env.model.u[qq] : 15, env.model.u[qq]));
      if (env.model.u[qq] == 40 || env.model.u[qq] == 0)
        stf_status::soft_error($sformatf("code 0x%h: the copy tests never bound (%0d copies held)", codes[k],
                                         env.model.u[qq]));
      stf_status::checkpoint();
      for (int g = 0; g < NUM_TC; g++) env.pause.set(port_x, g, 0);
      run_traffic();
    end
    env.print_drops();
    env.final_checks();
  endtask
endclass
