// Top-level tests, selected by name. Each builds its traffic, runs it, drains, and
// checks the block against the model; the scoreboard checks every frame on the way.

class stf_tests;
  stf_env env;
  string  name;

  function new(stf_env env);
    this.env = env;
  endfunction

  // ------------------------------------------------------------------ helpers

  function void shuffle(ref int a[NUM_PORTS]);
    for (int i = NUM_PORTS - 1; i > 0; i--) begin
      int j = urange(0, i);
      int t = a[i];
      a[i] = a[j];
      a[j] = t;
    end
  endfunction

  function bit has_text(string s, string sub);
    for (int i = 0; i + sub.len() <= s.len(); i++)
    if (s.substr(i, i + sub.len() - 1) == sub) return 1;
    return 0;
  endfunction

  function void set_load(int port, int pct);
    env.igdrv[pipe_of(port)].rate_tokens[port%PORTS_PER_PIPE] = (LINE_TOKENS * pct) / 100;
  endfunction

  function int lossy_tc();
    int tc;
    do tc = urange(0, NUM_TC - 1); while (env.model.lossless_tc[tc]);
    return tc;
  endfunction

  function frame_kind_e bad_kind();
    case (urange(
        0, 3
    ))
      0: return FK_ERR;
      1: return FK_TRUNC;
      2: return FK_RUNT;
      default: return FK_GIANT;
    endcase
  endfunction

  // Unicast from every port to a permutation of the ports (no egress port oversubscribed),
  // enough frames for `cycles` of line time at load_pct. size 0: uniform 64..9,216.
  function void unicast_traffic(int size, int cycles, int load_pct, int bad_pct = 0,
                                int first_port = 0, int nports = NUM_PORTS);
    int perm[NUM_PORTS];
    foreach (perm[i]) perm[i] = i;
    shuffle(perm);
    for (int src = first_port; src < first_port + nports; src++) begin
      longint budget = (longint'(cycles) * LINE_TOKENS * load_pct) / (100 * BYTE_COST);
      longint bytes = 0;
      set_load(src, load_pct);
      while (bytes < budget) begin
        int len = (size > 0) ? size : urange(MIN_FRAME_BYTES, MAX_FRAME_BYTES);
        frame_kind_e kind = (urange(0, 99) < bad_pct) ? bad_kind() : FK_GOOD;
        stf_frame f = env.new_frame(
            src, urange(0, NUM_TC - 1), port_map_t'(1) << perm[src], len, kind
        );
        env.send(f, src);
        bytes += f.length() + WIRE_OVERHEAD;
      end
    end
  endfunction

  task run_traffic(int timeout = 300000);
    env.drain(timeout);
  endtask

  // ------------------------------------------------------------------ dispatch

  task run(string test);
    name = test;
    stf_status::test_name = test;
    if (stf_status::dev_run) begin
      env.mac.check_depth = 0;
      env.check_xoff = 0;
      env.peer.enabled = 0;
    end
    if (test.substr(0, 3) == "env_" || stf_status::dev_run) begin
      env.loopback = 1;
      env.reset_dut(8, 0);
    end else begin
      env.reset_dut(8);
    end
    case (test)
      "smoke": smoke();
      "unicast_all": unicast(0, 30000);
      "unicast_64": unicast(64, 12000);
      "unicast_129": unicast(129, 12000);
      "unicast_9216": unicast(9216, 30000);
      "latency": latency();
      "bad_input": bad_input();
      "multicast_basic": multicast_basic();
      "mc_uc_order": mc_uc_order();
      "backpressure": backpressure();
      "reset_mid_traffic": reset_mid_traffic();
      "csr_access": csr_access();
      "pause_tc": pause_tc();
      "dwrr_shares": dwrr_shares();
      "bad_jumbo_b2b": bad_jumbo_b2b();
      "ecn_mark": ecn_mark();
      "incast_lossless": incast_lossless();
      "xoff_toggle": xoff_toggle();
      "port_disable_mc": port_disable_mc();
      "map_change_pause": map_change_pause();
      "fill_one_pipe": fill_one_pipe();
      "ecc_inject": ecc_inject();
      "hr_two_jumbo": hr_two_jumbo();
      "min_only_jumbo": min_only_jumbo();
      "min_rsv_fill": min_rsv_fill();
      "cut_leak": cut_leak();
      "disable_zero_credit": disable_zero_credit();
      "mc_release_dt": mc_release_dt();
      "mc_jumbo_error": mc_jumbo_error();
      "mc_paused_queue": mc_paused_queue();
      "env_loopback": env_loopback(0);
      "env_loopback_neg": env_loopback(1);
      "env_model": env_model();
      default: stf_status::fail($sformatf("unknown test '%s'", test));
    endcase
    stf_status::finish();
  endtask

  // ------------------------------------------------------------------ tests

  task smoke();
    unicast_traffic(0, 4000, 30);
    for (int k = 0; k < 6; k++) begin
      int src = urange(0, NUM_PORTS - 1);
      port_map_t bm = '0;
      while ($countones(bm) < 2) bm[urange(0, NUM_PORTS-1)] = 1'b1;
      env.send(env.new_frame(src, lossy_tc(), bm, urange(64, 2000)), src);
    end
    env.send(env.new_frame(0, 0, 1, 200, FK_ERR), 0);
    env.send(env.new_frame(1, 0, 1, 200, FK_RUNT), 1);
    run_traffic();
    env.print_drops();
    if (env.sb.frames_checked == 0) stf_status::soft_error("no frame reached egress");
    env.final_checks();
  endtask

  task unicast(int size, int cycles);
    unicast_traffic(size, cycles, 100);
    run_traffic();
    env.sb.print_throughput((size == 0) ? "uniform 64..9216" : $sformatf("%0d B", size));
    env.print_drops();
    for (int r = 1; r < NUM_DROP_REASONS; r++)
      if (env.model.drop_cnt[r] > 0)
        stf_status::soft_error(
            $sformatf(
            "admissible traffic: model predicts %0d drops (%s)", env.model.drop_cnt[r], drop_e'(r)
            ));
    if (env.sb.frames_checked < NUM_PORTS) stf_status::soft_error("too few frames delivered");
    env.final_checks();
  endtask

  task latency();
    int sizes[4] = '{64, 129, 1500, 9216};
    int pairs[3][2] = '{'{0, 1}, '{PORTS_PER_PIPE, PORTS_PER_PIPE + 1}, '{0, PORTS_PER_PIPE}};
    env.sb.record_latency = 1;
    foreach (pairs[k]) begin
      foreach (sizes[s]) begin
        int lo = 1 << 30, hi = -(1 << 30), sum = 0;
        env.sb.latency.delete();
        for (int n = 0; n < 5; n++) begin
          env.send(env.new_frame(pairs[k][0], lossy_tc(), port_map_t'(1) << pairs[k][1], sizes[s]),
                   pairs[k][0]);
          run_traffic(20000);
          env.wait_cycles(50);
        end
        foreach (env.sb.latency[i]) begin
          lo = (env.sb.latency[i] < lo) ? env.sb.latency[i] : lo;
          hi = (env.sb.latency[i] > hi) ? env.sb.latency[i] : hi;
          sum += env.sb.latency[i];
        end
        if (env.sb.latency.size() != 5)
          stf_status::soft_error($sformatf(
                                 "latency: %0d of 5 frames measured", env.sb.latency.size()));
        else
          $display(
              "LATENCY port %0d -> %0d, %4d B: min %0d avg %0.1f max %0d cycles (target 40)%s",
              pairs[k][0],
              pairs[k][1],
              sizes[s],
              lo,
              real'(sum) / 5.0,
              hi,
              (hi > 40) ? " -- target not met" : ""
          );
      end
    end
    env.final_checks();
  endtask

  task bad_input();
    unicast_traffic(0, 30000, 100, 10);
    // a few malformed tkeep and bad sideband frames as well
    for (int k = 0; k < 6; k++) begin
      int src = urange(0, NUM_PORTS - 1);
      frame_kind_e kind = (k < 2) ? FK_BAD_KEEP : (k < 4) ? FK_BAD_SRC : FK_NO_DEST;
      env.send(env.new_frame(
               src, lossy_tc(), port_map_t'(1) << urange(0, NUM_PORTS - 1), urange(64, 4000), kind),
               src);
    end
    run_traffic();
    env.print_drops();
    foreach (env.model.drop_cnt[r])
      if (r inside {DR_ERROR, DR_RUNT, DR_GIANT, DR_BAD_SIDEBAND} && env.model.drop_cnt[r] == 0)
        stf_status::soft_error($sformatf("traffic had no %s frame", drop_e'(r)));
    env.final_checks();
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

  task backpressure();
    for (int p = 0; p < NUM_PIPES; p++) begin
      env.egmon[p].mode = TR_STALLS;
      env.egmon[p].ready_pct = 75;
      env.egmon[p].stall_min = 100;
      env.egmon[p].stall_max = 1000;
    end
    unicast_traffic(0, 30000, 30);
    run_traffic(400000);
    $display("egress tready high %0d / %0d cycles (pipe 0 / 1 counts %0d %0d)",
             env.egmon[0].ready_cycles + env.egmon[1].ready_cycles, 2 * env.sys.cycle,
             env.egmon[0].ready_cycles, env.egmon[1].ready_cycles);
    env.print_drops();
    env.final_checks();
  endtask

  task reset_mid_traffic();
    int seen;
    unicast_traffic(2048, 12000, 60);
    env.wait_cycles(3000 + urange(0, 1500));
    $display("reset at cycle %0d with %0d frames queued in the model", env.sys.cycle,
             env.model.queued_frames);
    env.reset_dut(urange(1, 20));
    env.sb.reset();
    env.wait_cycles(1000);
    // ingress enable of pipe 1 off, then on: no new frame starts while it is off
    env.csr_write('h0008, 32'h1);
    env.wait_cycles(300);  // the frame in progress is taken whole
    seen = env.igmon[1].frames_seen;
    env.wait_cycles(1500);
    if (env.igmon[1].frames_seen != seen)
      stf_status::soft_error(
          $sformatf("pipe 1 took %0d frames with CTRL.IG_EN clear", env.igmon[1].frames_seen - seen
          ));
    env.csr_write('h0008, 32'h3);
    run_traffic();
    env.print_drops();
    env.final_checks();
  endtask

  task expect_reg(int addr, bit [31:0] want, bit [31:0] mask, string what);
    env.check_reg(addr, want, $sformatf("%s", what), mask);
  endtask

  task csr_access();
    bit [31:0] v, mask, rst;
    bit err;
    int addrs[$];
    int unmapped[$];
    int reserved[$];
    // Random pools and thresholds below move XOFF; that is not what this test checks
    env.check_xoff = 0;
    // Reset values (the block is out of reset and initialized)
    addrs = '{
        'h0000,
        'h0004,
        'h0008,
        'h0010,
        'h0014,
        'h0018,
        'h001C,
        'h0020,
        'h0024,
        'h0028,
        'h002C,
        'h0030,
        'h0034,
        'h0038,
        'h0080,
        'h0084,
        'h0088,
        'h008C,
        'h0090,
        'h0098,
        'h009C,
        'h00A0
    };
    for (int g = 0; g < NUM_TC; g++) begin
      addrs.push_back('h0040 + 4 * g);
      addrs.push_back('h0060 + 4 * g);
    end
    for (int p = 0; p < NUM_PIPES; p++)
      for (int s = 0; s < 2 * PORTS_PER_PIPE; s++) addrs.push_back('h0100 + 'h40 * p + 4 * s);
    for (int i = 0; i < NUM_PORTS; i++) begin
      addrs.push_back('h0200 + 4 * i);
      addrs.push_back('h3000 + 'h10 * i);
      addrs.push_back('h3004 + 'h10 * i);
      addrs.push_back('h3008 + 'h10 * i);
    end
    foreach (addrs[i]) begin
      void'(env.model.reg_info(addrs[i], mask, rst));
      env.check_reg(addrs[i], rst, $sformatf("reset value"), '1);
    end
    env.check_reg('h000C, 1, "STATUS.init_done", 32'h1);
    env.check_reg('h0094, NUM_CELLS, "FREE_CELLS", 32'hFFFF);
    for (int qq = 0; qq < NUM_QUEUES; qq += (qq < NUM_UC_QUEUES - 2) ? 7 : 1) begin
      for (int o = 0; o < 16; o += 4) begin
        void'(env.model.reg_info('h1000 + 'h10 * qq + o, mask, rst));
        env.check_reg('h1000 + 'h10 * qq + o, rst, $sformatf("QCFG block of queue %0d", qq), '1);
      end
      env.check_reg('h2000 + 4 * qq, 0, $sformatf("QDEPTH[%0d]", qq), '1);
    end
    for (int r = 0; r < NUM_DROP_REASONS; r++) env.check_reg('h3200 + 4 * r, 0, "DROP", '1);
    for (int a = 'h3300; a < 'h3330; a += 4) env.check_reg(a, 0, "ECC", '1);
    for (int a = 'h3340; a <= 'h3360; a += 4) env.check_reg(a, 0, "error counter", '1);
    stf_status::checkpoint();

    // Write and read back: random values within each field's legal range
    addrs = '{
        'h0014,
        'h0018,
        'h001C,
        'h0020,
        'h0024,
        'h0028,
        'h002C,
        'h0030,
        'h0034,
        'h0038,
        'h0040,
        'h005C,
        'h0060,
        'h007C,
        'h00A0,
        'h0100,
        'h0100 + 'h40 + 4,
        'h0200,
        'h0200 + 4 * (NUM_PORTS - 1),
        'h1000,
        'h1004,
        'h1008,
        'h100C,
        'h1000 + 'h10 * (NUM_UC_QUEUES - 1) + 4,
        'h1000 + 'h10 * NUM_UC_QUEUES,
        'h1004 + 'h10 * NUM_UC_QUEUES,
        'h1008 + 'h10 * (NUM_QUEUES - 1),
        'h100C + 'h10 * (NUM_QUEUES - 1)
    };
    repeat (3) begin
      foreach (addrs[i]) begin
        bit [31:0] w;
        void'(env.model.reg_info(addrs[i], mask, rst));
        w = $urandom & mask;  // defined bits only
        if (addrs[i] == 'h0028 || (addrs[i] >= 'h1000 && addrs[i] % 16 == 0))
          w[3:0] = 4'(urange(-6, 3));  // alpha, -6 .. 3
        if (addrs[i] == 'h00A0) w[31] = 1'b0;  // never arm the injector here
        if (addrs[i] == 'h00A0) w[2:0] = 3'(urange(0, 3));
        env.csr_write(addrs[i], w);
        env.check_reg(addrs[i], env.model.reg_value(addrs[i]), $sformatf("read back"), '1);
      end
    end
    // PSTRB: only byte 0 written
    env.csr_write('h0030, 32'h0000_1234);
    env.csr_write('h0030, 32'h0000_ABCD, 4'b0001);
    env.check_reg('h0030, 32'h0000_12CD, "LL_POOL after a byte-0 write", '1);
    env.csr_write('h0030, 32'h0000_ABCD, 4'b0010);
    env.check_reg('h0030, 32'h0000_ABCD, "LL_POOL after a byte-1 write", '1);
    // RO register keeps its value when written
    env.csr_write('h0000, 32'h0);
    env.check_reg('h0000, 32'h5354_4D01, "ID after a write", '1);
    // Reserved addresses read 0 without PSLVERR; unmapped addresses set PSLVERR
    reserved = '{'h00B0, 'h0400, 'h04FC, 'h4000, 'h5000};
    foreach (reserved[i]) env.check_reg(reserved[i], 0, "reserved address", '1);
    unmapped = '{
        'h003C,
        'h00A4,
        'h0180,
        'h0200 + 4 * NUM_PORTS,
        'h0500,
        'h0FFC,
        'h300C,
        'h3400,
        'h6000,
        'h8000,
        'hFFFC
    };
    foreach (unmapped[i]) begin
      env.csr_read(unmapped[i], v, err);
      if (!err)
        stf_status::soft_error($sformatf("read of unmapped 0x%04h: no PSLVERR", unmapped[i]));
    end
    begin
      bit [31:0] rd;
      bit ok;
      env.apb.transfer(1, 16'h6000, 32'h1, 4'hF, rd, err, ok);
      if (!err) stf_status::soft_error("write to unmapped 0x6000: no PSLVERR");
      env.apb.transfer(0, 16'h0018, 0, 0, rd, err, ok);
      if (err) stf_status::soft_error("PSLVERR stuck after an unmapped access");
    end
    stf_status::checkpoint();

    // Credit overflow: one excess return on an idle port, IRQ bit 5, W1C
    env.reset_dut(4);
    env.check_xoff = 1;
    env.csr_write('h0014, 32'h20);
    env.mac.credit_due[0] = 1;
    env.wait_cycles(10);
    env.expect_credit_ovf = 1;
    env.check_reg('h335C, 1, "CREDIT_OVF after one excess return", '1);
    env.check_reg('h0010, 32'h20, "IRQ_STATUS after a credit overflow", '1);
    if (env.sys.irq !== 1'b1) stf_status::soft_error("o_irq low with IRQ_STATUS[5] enabled");
    env.csr_write('h0010, 32'h20);
    env.check_reg('h0010, 0, "IRQ_STATUS after W1C", '1);
    env.wait_cycles(2);
    if (env.sys.irq !== 1'b0) stf_status::soft_error("o_irq high after W1C");
    stf_status::checkpoint();
    // A short traffic run from the new reset: counters counted from zero again
    unicast_traffic(0, 2000, 30);
    run_traffic();
    env.final_checks();
  endtask

  task pause_tc();
    int port_x = 0;
    int port_y = PORTS_PER_PIPE;
    int srcs[4] = '{1, 2, PORTS_PER_PIPE + 1, PORTS_PER_PIPE + 2};
    int held = 0;
    // Fast MACs on the paused ports keep credits coming back, so the checker's view of
    // "the port holds a credit" stays close to the block's
    env.mac.rate_tokens[port_x] = 4 * LINE_TOKENS;
    env.mac.rate_tokens[port_y] = 4 * LINE_TOKENS;
    foreach (srcs[k]) begin
      set_load(srcs[k], 40);
      for (int n = 0; n < 60; n++)
      env.send(env.new_frame(
               srcs[k],
               urange(
                   0, NUM_TC - 1
               ),
               port_map_t'(1) << ((k % 2) ? port_y : port_x),
               urange(
                   64, 2500)
               ), srcs[k]);
    end
    env.pause.toggle(port_x, 1, 1500);
    env.pause.toggle(port_y, 5, 700);
    env.pause.toggle(port_y, 0, 3);  // toggling every few cycles
    for (int c = 0; c < 12000; c += 10) begin
      if (c == 2000) env.pause.set(port_x, 3, 1);
      if (c == 6000) env.pause.set(port_x, 3, 0);
      if (c == 3000) for (int g = 1; g < NUM_TC; g++) if (g != 5) env.pause.set(port_y, g, 1);
      if (c == 3500) for (int g = 1; g < NUM_TC; g++) if (g != 5) env.pause.set(port_y, g, 0);
      for (int g = 0; g < NUM_TC; g++) begin
        if (env.pause.level[port_x][g] && env.model.q[env.model.uc_queue(port_x, g)].size() > 0)
          held++;
        if (env.pause.level[port_y][g] && env.model.q[env.model.uc_queue(port_y, g)].size() > 0)
          held++;
      end
      env.wait_cycles(10);
    end
    env.pause.reset();
    run_traffic();
    $display(
        "PAUSE %0d frames started while their TC was paused, worst %0d counted cycles (bound %0d); %0d samples with paused frames queued",
        env.pause_starts, env.pause_worst, env.PAUSE_BOUND, held);
    if (held == 0) stf_status::soft_error("no frame was ever queued behind a pause");
    env.final_checks();
  endtask

  task dwrr_shares();
    int port_x = 1;
    int srcs[3] = '{2, PORTS_PER_PIPE, PORTS_PER_PIPE + 1};
    int quanta[3] = '{256, 512, 768};
    int qs[3];
    int bytes[3];
    int frames[3];
    int n, i0, i1;
    int  worst = 0;
    real qsum = 0;
    foreach (srcs[k]) begin
      qs[k] = env.model.uc_queue(port_x, k);
      env.csr_write('h1008 + 'h10 * qs[k], quanta[k]);
      qsum += quanta[k];
      set_load(srcs[k], 100);
      for (int m = 0; m < 150; m++)
      env.send(env.new_frame(srcs[k], k, port_map_t'(1) << port_x, urange(64, 512)), srcs[k]);
      env.sb.dwrr_queues.push_back(qs[k]);
    end
    env.sb.dwrr_port = port_x;
    run_traffic();
    env.print_drops();
    // Window: the frames that left while every queue stayed backlogged
    n  = env.sb.dwrr_len.size();
    i0 = -1;
    for (int i = 0; i < n; i++)
      if (env.sb.dwrr_backlogged[i]) begin
        i0 = i + 1;
        break;
      end
    i1 = i0;
    while (i0 >= 0 && i1 < n && env.sb.dwrr_backlogged[i1-1]) i1++;
    if (i0 < 0 || i1 - i0 < 60) begin
      stf_status::soft_error($sformatf("backlogged window too short: %0d frames", i1 - i0));
    end else begin
      // every window inside it: bytes of each queue against its quantum share
      for (int a = i0; a < i1; a++) begin
        bytes = '{0, 0, 0};
        for (int b = a; b < i1; b++) begin
          int total = 0;
          foreach (qs[k]) if (env.sb.dwrr_queue_of[b] == qs[k]) bytes[k] += env.sb.dwrr_len[b];
          foreach (bytes[k]) total += bytes[k];
          foreach (qs[k]) begin
            int dev = bytes[k] - int'(real'(total) * quanta[k] / qsum);
            if (dev < 0) dev = -dev;
            if (dev > worst) worst = dev;
          end
        end
      end
      bytes  = '{0, 0, 0};
      frames = '{0, 0, 0};
      for (int b = i0; b < i1; b++) begin
        foreach (qs[k]) begin
          if (env.sb.dwrr_queue_of[b] == qs[k]) begin
            bytes[k] += env.sb.dwrr_len[b];
            frames[k]++;
          end
        end
      end
      $display("DWRR frames per queue %0d/%0d/%0d", frames[0], frames[1], frames[2]);
      $display(
          "DWRR port %0d, %0d frames backlogged: bytes %0d/%0d/%0d for quanta %0d/%0d/%0d, worst window deviation %0d (bound 9216)",
          port_x, i1 - i0, bytes[0], bytes[1], bytes[2], quanta[0], quanta[1], quanta[2], worst);
      if (worst > MAX_FRAME_BYTES)
        stf_status::soft_error($sformatf("DWRR share off by %0d bytes (bound 9216)", worst));
    end
    env.final_checks();
  endtask

  // ECN: two ports at line rate into one port, so its queue builds past ECN_TH; each
  // frame's mark is the model's (U[q] at SOP, with the admission lags)
  task ecn_mark();
    int port_x = 1;
    int q = env.model.uc_queue(port_x, 0);
    int marked = 0;
    env.csr_write('h1000 + 'h10 * q, 32'h20);  // ECN enable
    env.csr_write('h100C + 'h10 * q, 40);  // ECN_TH, cells
    foreach (env.igdrv[p]) begin
      int src = p * PORTS_PER_PIPE + 2;
      set_load(src, 100);
      for (int n = 0; n < 80; n++)
      env.send(env.new_frame(src, 0, port_map_t'(1) << port_x, urange(64, 1500)), src);
    end
    run_traffic();
    env.print_drops();
    for (int i = 0; i < env.sb.ecn_marks.size(); i++) marked += env.sb.ecn_marks[i];
    $display("ECN: %0d of %0d frames marked (ECN_TH 40 cells)", marked, env.sb.ecn_marks.size());
    if (marked == 0 || marked == env.sb.ecn_marks.size())
      stf_status::soft_error("ECN traffic did not see both marked and unmarked frames");
    env.final_checks();
  endtask

  // Wait until the drivers have sent everything queued, then n more cycles
  task wait_sent(int n);
    for (int c = 0; c < 100000 && env.drivers_busy(); c++) env.wait_cycles(1);
    env.wait_cycles(n);
  endtask

  function int drops_other_than(drop_e r);
    int n = 0;
    for (int k = 1; k < NUM_DROP_REASONS; k++) if (k != r) n += env.model.drop_cnt[k];
    return n;
  endfunction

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

  // Received pause toggled every few cycles on busy ports: every frame intact and in
  // order, and the pause bound held
  task xoff_toggle();
    int dests[4] = '{1, 3, PORTS_PER_PIPE + 1, PORTS_PER_PIPE + 4};
    int srcs[4] = '{PORTS_PER_PIPE + 2, 2, 0, PORTS_PER_PIPE + 3};
    int sent = 0;
    foreach (dests[k]) begin
      env.mac.rate_tokens[dests[k]] = 4 * LINE_TOKENS;  // credits come back quickly
      set_load(srcs[k], 60);
      for (int n = 0; n < 70; n++) begin
        env.send(env.new_frame(
                 srcs[k], urange(0, NUM_TC - 1), port_map_t'(1) << dests[k], urange(64, 2500)),
                 srcs[k]);
        sent++;
      end
    end
    for (int g = 0; g < NUM_TC; g++) env.pause.toggle(dests[0], g, 2 + g);  // all TCs
    for (int g = 0; g < 4; g++) env.pause.toggle(dests[1], g, 3);
    env.pause.toggle(dests[2], 3, 2);  // lossless TC
    env.pause.toggle(dests[2], 5, 4);
    for (int g = 0; g < NUM_TC; g++) env.pause.toggle(dests[3], g, 5);  // whole port, in phase
    wait_sent(2000);
    env.pause.reset();
    run_traffic();
    env.print_drops();
    $display(
        "XOFF_TOGGLE %0d frames sent, %0d checked; %0d started while paused, worst %0d counted cycles (bound %0d)",
        sent, env.sb.frames_checked, env.pause_starts, env.pause_worst, env.PAUSE_BOUND);
    if (env.sb.frames_checked != sent)
      stf_status::soft_error($sformatf("%0d frames sent, %0d delivered", sent, env.sb.frames_checked
                             ));
    if (env.pause_starts == 0) stf_status::soft_error("no frame started while its TC was paused");
    env.final_checks();
  endtask

  // Port disabled with multicast copies and unicast queued to it (held by a pause): new
  // copies suppressed, new unicast dropped at SOP, queued frames drained, others unaffected
  task port_disable_mc();
    int port_d = 5;
    int srcs[4] = '{0, 1, PORTS_PER_PIPE + 1, PORTS_PER_PIPE + 2};
    int others_sent = 0;
    int uc_queued, copies_queued, sup_dis_before;
    for (int g = 0; g < NUM_TC; g++) env.pause.set(port_d, g, 1);
    for (int phase = 0; phase < 2; phase++) begin
      foreach (srcs[k]) begin
        set_load(srcs[k], 30);
        for (int n = 0; n < 6; n++) begin
          int other;
          do other = urange(0, NUM_PORTS - 1); while (other == port_d || other == srcs[k]);
          env.send(env.new_frame(
                   srcs[k],
                   lossy_tc(),
                   port_map_t'(1) << port_d | port_map_t'(1) << other,
                   urange(
                       64, 2000)
                   ), srcs[k]);
          env.send(env.new_frame(srcs[k], lossy_tc(), port_map_t'(1) << port_d, urange(64, 2000)),
                   srcs[k]);
          env.send(env.new_frame(srcs[k], lossy_tc(), port_map_t'(1) << other, urange(64, 2000)),
                   srcs[k]);
          others_sent += 2;
        end
      end
      // replication lags EOP by an unobservable time: let it settle before the write
      wait_sent(3000);
      if (phase == 0) begin
        uc_queued = 0;
        copies_queued = 0;
        for (int qq = 0; qq < NUM_QUEUES; qq++)
        foreach (env.model.q[qq][i])
        if (env.model.q[qq][i].port == port_d) begin
          if (env.model.q[qq][i].copy) copies_queued++;
          else uc_queued++;
        end
        if (uc_queued == 0 || copies_queued == 0)
          stf_status::fail("nothing queued to the port before it was disabled");
        sup_dis_before = env.model.sup_dis;
        env.csr_write('h0018, ~(32'h1 << port_d) & ((32'h1 << NUM_PORTS) - 1));
        env.wait_cycles(100);
      end
    end
    if (env.sb.frames_out[port_d] != 0)
      stf_status::soft_error($sformatf(
                             "paused port %0d sent %0d frames", port_d, env.sb.frames_out[port_d]));
    env.pause.reset();
    run_traffic();
    env.print_drops();
    $display(
        "PORT_DISABLE port %0d: %0d unicast and %0d copies queued at the write, drained %0d/%0d; %0d sent after the pause, SUP_DIS %0d, PORT_DISABLED %0d",
        port_d, uc_queued, copies_queued, env.model.frames_drained, env.model.copies_drained,
        env.sb.frames_out[port_d], env.model.sup_dis, env.model.drop_cnt[DR_PORT_DISABLED]);
    if (env.model.frames_drained != uc_queued || env.model.copies_drained != copies_queued)
      stf_status::soft_error("model drained a different number of frames than were queued");
    if (env.model.sup_dis - sup_dis_before != 6 * $size(srcs))
      stf_status::soft_error(
          $sformatf(
          "%0d copies suppressed, expected %0d", env.model.sup_dis - sup_dis_before, 6 * $size(srcs)
          ));
    if (env.model.drop_cnt[DR_PORT_DISABLED] != 6 * $size(srcs))
      stf_status::soft_error("unicast to the disabled port not all dropped at SOP");
    if (env.sb.frames_out[port_d] != 0)
      stf_status::soft_error(
          $sformatf("disabled port %0d sent %0d frames", port_d, env.sb.frames_out[port_d]));
    begin
      int others_out = 0;
      for (int i = 0; i < NUM_PORTS; i++) if (i != port_d) others_out += env.sb.frames_out[i];
      if (others_out != others_sent)
        stf_status::soft_error(
            $sformatf("other ports delivered %0d frames, sent %0d", others_out, others_sent));
    end
    env.final_checks();
  endtask

  // TC_QMAP changed while a TC is paused on a port with its frames queued: no frame of
  // the paused TC leaves while paused (the head frame's TC decides); all leave after
  task map_change_pause();
    int port_p = 2;
    int tc_p = 1;
    int tc_o = 2;
    int srcs[2] = '{4, PORTS_PER_PIPE + 1};
    int sent_p = 0, sent_o1 = 0, sent_o = 0;
    bit [31:0] qmap;
    env.pause.set(port_p, tc_p, 1);
    for (int phase = 0; phase < 2; phase++) begin
      foreach (srcs[k]) begin
        set_load(srcs[k], 40);
        for (int n = 0; n < 10; n++) begin
          // phase 1 starts with the paused TC: its frame heads the shared queue and holds it
          int tc = ((n + phase) % 2) ? tc_p : tc_o;
          env.send(env.new_frame(srcs[k], tc, port_map_t'(1) << port_p, urange(64, 2500)), srcs[k]);
          if (tc == tc_p) sent_p++;
          else sent_o++;
        end
        env.send(env.new_frame(srcs[k], 0, port_map_t'(1) << (port_p + 1), 500), srcs[k]);
      end
      wait_sent(1500);
      if (env.sb.frames_out_tc[port_p][tc_p] != 0)
        stf_status::soft_error($sformatf(
                               "phase %0d: %0d frames of paused TC %0d left port %0d",
                               phase,
                               env.sb.frames_out_tc[port_p][tc_p],
                               tc_p,
                               port_p
                               ));
      if (phase == 0) begin
        sent_o1 = sent_o;
        if (env.sb.frames_out_tc[port_p][tc_o] != sent_o1)
          stf_status::soft_error($sformatf(
                                 "TC %0d, not paused: %0d of %0d frames left",
                                 tc_o,
                                 env.sb.frames_out_tc[port_p][tc_o],
                                 sent_o1
                                 ));
        // TC_QMAP: the paused TC now maps to the other TC's queue
        qmap = env.model.reg_value('h0020);
        qmap[3*tc_p+:3] = 3'(env.model.tc_qmap[tc_o]);
        env.csr_write('h0020, qmap);
        env.wait_cycles(100);
      end
    end
    $display("MAP_CHANGE while paused: TC %0d %0d frames queued, none left; TC %0d %0d left", tc_p,
             sent_p, tc_o, env.sb.frames_out_tc[port_p][tc_o]);
    env.pause.reset();
    run_traffic();
    env.print_drops();
    if (env.sb.frames_out_tc[port_p][tc_p] != sent_p || env.sb.frames_out_tc[port_p][tc_o] != sent_o)
      stf_status::soft_error($sformatf(
                             "after the pause: TC %0d %0d of %0d, TC %0d %0d of %0d",
                             tc_p,
                             env.sb.frames_out_tc[port_p][tc_p],
                             sent_p,
                             tc_o,
                             env.sb.frames_out_tc[port_p][tc_o],
                             sent_o
                             ));
    if (drops_other_than(DR_NONE) != 0) stf_status::soft_error("frames dropped");
    env.final_checks();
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

  // A burst from four ports into port 0, so that its queue holds several frames (node
  // links written and read), then permutation unicast
  function void ecc_traffic(int load_pct);
    int srcs[4] = '{1, 2, PORTS_PER_PIPE, PORTS_PER_PIPE + 1};
    foreach (srcs[k])
    for (int n = 0; n < 8; n++)
    env.send(env.new_frame(srcs[k], k % 2, port_map_t'(1), urange(64, 1500)), srcs[k]);
    unicast_traffic(0, 2000, load_pct);
    foreach (srcs[k]) set_load(srcs[k], 100);
  endfunction

  // INJ_CTRL: a single-bit flip in each memory under traffic (corrected, counted, logged,
  // IRQ bit 0), then a double-bit flip in the link memory: one frame cut with err on its
  // last beat, ECC_UNCORR[0], IRQ bit 1, the rest of its chain leaked
  task ecc_inject();
    string mem_name[4] = '{"link", "NEXT", "INFO", "free list"};
    bit [31:0] v;
    bit err;
    env.csr_write('h0014, 32'h3);  // IRQ_ENABLE: corrected, uncorrectable
    for (int m = 0; m < 4; m++) begin
      int rounds = 0;
      v = 0;
      // A flipped word that is rewritten before it is read is never seen: arm while port 0
      // has frames queued, and arm again (every other round) until a correction is counted.
      // The free list may need many allocations before the word comes round.
      while (v == 0 && rounds < 8) begin
        ecc_traffic((rounds == 0) ? 30 : 100);
        for (int c = 0; c < 3000 && env.model.q[env.model.uc_queue(0, 0)].size() < 3; c += 10)
        env.wait_cycles(10);
        if (rounds % 2 == 0) env.csr_write('h00A0, 32'h8000_0100 | m);  // flip code word bit 0
        run_traffic();
        env.csr_read('h3300 + 8 * m, v, err);
        rounds++;
      end
      begin
        bit [31:0] irq;
        env.csr_read('h0010, irq, err);
        $display("ECC %s: single-bit flip, ECC_CORR %0d after %0d rounds, IRQ_STATUS 0x%02h",
                 mem_name[m], v, rounds, irq);
      end
      if (v == 0)
        stf_status::soft_error($sformatf("ECC_CORR[%0d] (%s) still 0 after the flip", m, mem_name[m]
                               ));
      env.csr_read('h3320 + 4 * m, v, err);
      if (!v[31])
        stf_status::soft_error($sformatf("ECC_ADDR[%0d] (%s) not valid: 0x%08h", m, mem_name[m], v
                               ));
      env.csr_read('h0010, v, err);
      if (!v[0] || v[1])
        stf_status::soft_error($sformatf(
                               "IRQ_STATUS 0x%02h after a corrected %s error", v, mem_name[m]));
      if (env.sys.irq !== 1'b1) stf_status::soft_error("o_irq low with IRQ_STATUS[0] enabled");
      env.csr_write('h0010, 32'hFF);
      env.wait_cycles(2);
      if (env.sys.irq !== 1'b0) stf_status::soft_error("o_irq high after W1C");
      env.check_counters();
      stf_status::checkpoint();
    end
    // Double-bit flip in the link memory: exactly one frame comes out cut. It is matched
    // by its frame id (bytes 0..3 of the first beat) at the head of its queue; every beat
    // sent must equal the frame's own, with err on the last one only. Armed with the block
    // idle, so the flipped word is the first cell's link of the one frame sent next (a
    // last cell's link is never followed and would cut nothing).
    env.sb.cuts_allowed = 1;
    ecc_traffic(30);
    run_traffic();
    env.csr_write('h00A0, 32'h8000_0300);
    env.send(env.new_frame(0, lossy_tc(), port_map_t'(1) << 1, urange(8 * 128 + 1, 20 * 128)),
             0);
    run_traffic();
    env.print_drops();
    if (env.sb.cuts_seen != 1) begin
      stf_status::fail($sformatf(
                       "double-bit link flip: %0d frames cut, expected 1", env.sb.cuts_seen));
    end
    $display("ECC link double-bit flip: frame id %0d cut after %0d of %0d beats", env.sb.cut_id,
             env.sb.cut_sent, env.sb.cut_nbeats);
    env.csr_read('h0010, v, err);
    if (!v[1])
      stf_status::soft_error($sformatf("IRQ_STATUS 0x%02h after an uncorrectable error", v));
    if (env.sys.irq !== 1'b1) stf_status::soft_error("o_irq low with IRQ_STATUS[1] enabled");
    env.csr_read('h334C, v, err);
    $display("ECC AUDIT_ERR %0d", v);
    env.expect_leak = env.sb.cut_nbeats - env.sb.cut_sent;
    env.model.leaked = env.expect_leak;  // the frame's unread cells, taken from the pool
    env.expect_uncorr[0] = 1;
    env.audit_unchecked = 1;
    env.final_checks();
  endtask

  task bad_jumbo_b2b();
    frame_kind_e kinds[6] = '{FK_GIANT, FK_ERR, FK_TRUNC, FK_BAD_KEEP, FK_GOOD, FK_GIANT};
    int perm[NUM_PORTS];
    foreach (perm[i]) perm[i] = i;
    shuffle(perm);
    for (int src = 0; src < NUM_PORTS; src++) begin
      set_load(src, 100);
      foreach (kinds[k]) begin
        int len = (kinds[k] == FK_TRUNC) ? urange(8000, 9216) : 9216;
        env.send(env.new_frame(src, lossy_tc(), port_map_t'(1) << perm[src], len, kinds[k]), src);
      end
    end
    run_traffic();
    env.print_drops();
    if (env.model.drop_cnt[DR_GIANT] != 2 * NUM_PORTS)
      stf_status::soft_error(
          $sformatf("model counts %0d giants, sent %0d", env.model.drop_cnt[DR_GIANT], 2 * NUM_PORTS
          ));
    env.final_checks();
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
  // Self-check of the reference model against figures worked by hand from the
  // specification: SHFREE from reset, the SOP lag of charges, the XOFF bucket lag and
  // the headroom-first release.
  // Feed frames to a model as the ingress monitor would: one beat a cycle from each
  // frame's first cycle, all events in time order
  function void feed_frames(stf_ref_model m, stf_frame f[$], longint first[$]);
    longint last = 0;
    foreach (f[i]) if (first[i] + f[i].nbeats() > last) last = first[i] + f[i].nbeats();
    for (longint c = 0; c < last; c++) begin
      foreach (f[i]) begin
        longint b = c - first[i];
        if (b < 0 || b >= f[i].nbeats()) continue;
        if (b == 0) m.ig_sop(f[i], c);
        m.ig_beat(f[i], int'(b), c);
        if (b == f[i].nbeats() - 1) m.ig_eop(f[i], c);
      end
    end
  endfunction

  task env_model();
    stf_ref_model m = new();
    int doc_shfree;
    int base;
    int first_drop;
    // SHFREE from reset, as the interface specification states it per build
    if (PORTS_PER_PIPE == 8 && NUM_CELLS == 16384) doc_shfree = 6308;
    else if (PORTS_PER_PIPE == 4 && NUM_CELLS == 4096) doc_shfree = 1246;
    else if (PORTS_PER_PIPE == 8 && NUM_CELLS == 4096) doc_shfree = 990;
    else doc_shfree = 2996;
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
    // Packet release lag: SHFREE 20 from reset; A (17 cells: 8 MIN, 9 SHARED) to queue q,
    // then a 4-cell multicast packet P to ports 1 and 2, copies done at 100 and 200. A frame
    // C to q (U - Umin = 9) is admitted only once P's release shows in SHFREE (11 against
    // 7), which is for SOP t >= 200 + 7.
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
      if ((c_f.reason == DR_DT_LIMIT) != (t < 207))
        stf_status::soft_error($sformatf(
                               "model packet release lag: SOP at %0d %s, expected %s",
                               t,
                               c_f.reason.name(),
                               (t < 207) ? "DT_LIMIT" : "admitted"
                               ));
    end
    $display("model self-check done");
  endtask
  // ------------------------------------------------------------------ accounting cases

  function void pause_tc_on(int port, int tc);
    env.pause.set(port, tc, 1);
  endfunction

  // Cells of frames the model holds in queues (all unicast here): what the buffer holds
  // once nothing is in progress
  function int cells_held();
    int n = 0;
    for (int qq = 0; qq < NUM_QUEUES; qq++) foreach (env.model.q[qq][i]) n += env.model.q[qq][i].frame.charged;
    return n;
  endfunction

  task read_reg(int addr, output int value);
    bit [31:0] v;
    bit err;
    env.csr_read(addr, v, err);
    value = v[15:0];
  endtask

  // Lossy cells never take the lossless pools: the free cells cover both pools' unused
  // space plus what SKID holds beyond the frames in progress (RECLAIM_ALLOW)
  task check_margin(string when);
    int free_cells;
    int need;
    read_reg('h0094, free_cells);
    need = env.model.ll_pool + env.model.hr_pool - env.model.ll_used - env.model.hr_used +
        env.model.RECLAIM_ALLOW;
    if (free_cells < need)
      stf_status::soft_error($sformatf(
                             "%s: FREE_CELLS %0d below the lossless pools' unused space + RECLAIM_ALLOW %0d",
                             when,
                             free_cells,
                             need
                             ));
  endtask

  // Fill the shared pool: jumbo lossy frames from srcs[k] to (ports[k], tc), egress paused,
  // alpha 8, until each queue refuses; with to_zero, then one jumbo at a time to fresh
  // queues until SHFREE reads 0. Checks NO_CELL and the physical margin on the way.
  task fill_shared(int ports[$], int srcs[$], int tc, bit to_zero, output int fresh_used);
    int rounds = 0;
    int shfree_reg;
    int no_cell;
    fresh_used = 0;
    foreach (ports[k]) begin
      env.csr_write('h1000 + 'h10 * env.model.uc_queue(ports[k], tc), 32'h3);  // alpha 8
      pause_tc_on(ports[k], tc);
    end
    forever begin
      int dt_before = env.model.drop_cnt[DR_DT_LIMIT];
      foreach (ports[k]) begin
        set_load(srcs[k], 400);
        for (int n = 0; n < 4; n++)
        env.send(env.new_frame(srcs[k], tc, port_map_t'(1) << ports[k], 9216), srcs[k]);
      end
      while (env.drivers_busy()) begin
        read_reg('h3200 + 4 * DR_NO_CELL, no_cell);
        if (no_cell != 0) stf_status::fail("NO_CELL drop while filling the shared pool");
        check_margin("shared fill");
        env.wait_cycles(10);
      end
      env.wait_cycles(100);
      rounds++;
      // every frame of the round refused: each queue at its DT limit
      if (env.model.drop_cnt[DR_DT_LIMIT] - dt_before == 4 * ports.size() || rounds > 60) break;
    end
    read_reg('h0080, shfree_reg);
    $display("FILL %0d rounds to %0d queues: SHARED_USED model %0d, SHFREE model %0d register %0d",
             rounds, ports.size(), env.model.shared_used, env.model.shfree(), shfree_reg);
    if (rounds > 60) stf_status::fail("shared pool never reached its DT limit");
    if (!to_zero) return;
    // SHFREE left above 0 only when each queue's limit (8 x SHFREE) is below its depth: a
    // fresh queue at alpha 8 still takes a jumbo
    for (int p = 0; p < NUM_PORTS && env.model.shfree() > 0; p++) begin
      bit used = 0;
      foreach (ports[k]) if (ports[k] == p) used = 1;
      if (used) continue;
      env.csr_write('h1000 + 'h10 * env.model.uc_queue(p, tc), 32'h3);
      pause_tc_on(p, tc);
      env.send(env.new_frame(srcs[0], tc, port_map_t'(1) << p, 9216), srcs[0]);
      wait_sent(100);
      fresh_used++;
    end
    read_reg('h0080, shfree_reg);
    if (shfree_reg != 0 || env.model.shfree() != 0)
      stf_status::fail($sformatf(
                       "SHFREE register %0d, model %0d after the fill: not 0",
                       shfree_reg,
                       env.model.shfree()
                       ));
  endtask

  // Quiet buffer: SHFREE, SHARED_USED and FREE_CELLS against the model and the cells it
  // holds in queues
  task check_quiet_pool(string when);
    int shfree_reg, shared_reg, free_reg;
    env.wait_cycles(200);
    read_reg('h0080, shfree_reg);
    read_reg('h0084, shared_reg);
    read_reg('h0094, free_reg);
    $display("%s: SHFREE %0d (model %0d), SHARED_USED %0d (model %0d), FREE_CELLS %0d (cells %0d - held %0d - leaked %0d)",
             when, shfree_reg, env.model.shfree(), shared_reg, env.model.shared_used, free_reg,
             NUM_CELLS, cells_held(), env.expect_leak);
    if (shfree_reg != env.model.shfree())
      stf_status::soft_error($sformatf("%s: SHFREE %0d, model %0d", when, shfree_reg, env.model.shfree()));
    if (shared_reg != env.model.shared_used)
      stf_status::soft_error($sformatf("%s: SHARED_USED %0d, model %0d", when, shared_reg,
                                       env.model.shared_used));
    if (free_reg != NUM_CELLS - cells_held() - env.expect_leak)
      stf_status::soft_error($sformatf("%s: FREE_CELLS %0d, expected %0d", when, free_reg,
                                       NUM_CELLS - cells_held() - env.expect_leak));
  endtask

  // Lossless incast on TC 3 to target from every other port, 200 cells each, while the
  // lossy pool stays full: no NO_CELL, no lossless drop, headroom used. The target drains.
  task lossless_burst(int target, string when);
    int ll_sent = 0;
    int no_cell;
    int peak = 0;
    int out_before = env.sb.frames_out_tc[target][3];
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
      end
    end
    for (int c = 0; c < 300000 && env.sb.frames_out_tc[target][3] - out_before < ll_sent &&
         env.model.drop_cnt[DR_HEADROOM] == 0; c += 20) begin
      read_reg('h3200 + 4 * DR_NO_CELL, no_cell);
      if (no_cell != 0) stf_status::fail($sformatf("%s: NO_CELL drop in the lossless burst", when));
      check_margin(when);
      env.wait_cycles(20);
    end
    for (int i = 0; i < NUM_PORTS; i++) if (env.model.peak_hr[i][3] > peak) peak = env.model.peak_hr[i][3];
    $display("%s: lossless burst %0d frames, %0d delivered, peak headroom %0d cells, HEADROOM drops %0d",
             when, ll_sent, env.sb.frames_out_tc[target][3] - out_before, peak,
             env.model.drop_cnt[DR_HEADROOM]);
    if (env.model.drop_cnt[DR_HEADROOM] != 0 || env.sb.frames_out_tc[target][3] - out_before != ll_sent)
      stf_status::soft_error($sformatf("%s: lossless frames lost (%0d sent, %0d delivered)", when,
                                       ll_sent, env.sb.frames_out_tc[target][3] - out_before));
    if (peak == 0) stf_status::soft_error($sformatf("%s: the burst never used headroom", when));
    env.mac.rate_tokens[target] = LINE_TOKENS;
  endtask

  function void release_pauses();
    env.pause.reset();
    for (int i = 0; i < NUM_PORTS; i++) env.mac.rate_tokens[i] = 4 * LINE_TOKENS;
  endfunction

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
    if (v == 0) stf_status::soft_error("the audit did not report the leak");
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
endclass
