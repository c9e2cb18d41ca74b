// Top-level tests: Register access.

class stf_tests_csr extends stf_test_base;

  function new(stf_env env);
    super.new(env);
  endfunction

  // Runs the named test if it belongs to this area
  virtual task run_case(string test, output bit found);
    found = 1;
    case (test)
      "csr_access": csr_access();
      "csr_field_width": csr_field_width();
      default: found = 0;
    endcase
  endtask

  task csr_access();
    bit [31:0] v, mask, rst;
    bit err;
    int addrs[$];
    int unmapped[$];
    int reserved[$];
    int wred_p[2] = '{0, 7};  // WRED profiles
    int wred_q[2] = '{0, NUM_QUEUES - 1};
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
      for (int o = 0; o < 12; o += 4) begin  // QCFG, QMIN, QUANTUM
        void'(env.model.reg_info('h1000 + 'h10 * qq + o, mask, rst));
        env.check_reg('h1000 + 'h10 * qq + o, rst, $sformatf("QCFG block of queue %0d", qq), '1);
      end
      env.check_reg('h2000 + 4 * qq, 0, $sformatf("QDEPTH[%0d]", qq), '1);
    end
    for (int r = 0; r < NUM_DROP_REASONS; r++) env.check_reg('h3200 + 4 * r, 0, "DROP", '1);
    for (int a = 'h3300; a < 'h3330; a += 4) env.check_reg(a, 0, "ECC", '1);
    for (int a = 'h3340; a <= 'h3364; a += 4) env.check_reg(a, 0, "error counter", '1);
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
        'h1000 + 'h10 * (NUM_UC_QUEUES - 1) + 4,
        'h1000 + 'h10 * NUM_UC_QUEUES,
        'h1004 + 'h10 * NUM_UC_QUEUES,
        'h1008 + 'h10 * (NUM_QUEUES - 1)
    };
    repeat (3) begin
      foreach (addrs[i]) begin
        bit [31:0] w;
        void'(env.model.reg_info(addrs[i], mask, rst));
        w = stim_next() & mask;  // defined bits only
        if (addrs[i] == 'h0028 || (addrs[i] >= 'h1000 && addrs[i] % 16 == 0))
          w[3:0] = 4'(urange(-6, 3));  // alpha, -6 .. 3
        if (addrs[i] == 'h00A0) w[31] = 1'b0;  // never arm the injector here
        if (addrs[i] == 'h00A0) w[2:0] = 3'(urange(0, 3));
        env.csr_write(addrs[i], w);
        env.check_reg(addrs[i], env.model.reg_value(addrs[i]), $sformatf("read back"), '1);
      end
    end
    // WRED and ECN registers (stf_cng window): reset values, a seed of 0, a profile
    for (int k = 0; k < 4; k++) env.check_reg('h00B0 + 4 * k, 'hACE1 + k, "LFSR_SEED reset", '1);
    foreach (wred_p[i]) begin
      env.check_reg('h5000 + 'h10 * wred_p[i], 2 * NUM_CELLS - 1, "WRED_MIN reset", '1);
      env.check_reg('h5004 + 'h10 * wred_p[i], 2 * NUM_CELLS - 1, "WRED_MAX reset", '1);
      env.check_reg('h5008 + 'h10 * wred_p[i], 0, "WRED_CTL reset", '1);
      env.csr_write('h5000 + 'h10 * wred_p[i], 32'hFFFF_0000 | (17 + i));
      env.csr_write('h5008 + 'h10 * wred_p[i], 32'hFFFF_FFF0 | i);
      env.check_reg('h5000 + 'h10 * wred_p[i], 17 + i, "WRED_MIN read back", '1);
      env.check_reg('h5008 + 'h10 * wred_p[i], 32'h30 | i, "WRED_CTL read back", '1);
      env.csr_write('h5000 + 'h10 * wred_p[i], 2 * NUM_CELLS - 1);
      env.csr_write('h5008 + 'h10 * wred_p[i], 0);
    end
    foreach (wred_q[i]) begin
      env.check_reg('h5800 + 4 * wred_q[i], 0, "WRED_PROF reset", '1);
      env.csr_write('h5800 + 4 * wred_q[i], 32'hFFFF_FFF8 | (5 + i));
      env.check_reg('h5800 + 4 * wred_q[i], 5 + i, "WRED_PROF read back", '1);
      env.csr_write('h5800 + 4 * wred_q[i], 0);
    end
    env.csr_write('h00B8, 0);
    env.check_reg('h00B8, 1, "LFSR_SEED[2] after writing 0", '1);
    env.csr_write('h00B8, 'hACE3);
    env.csr_write('h00B4, 32'h0000_1234);
    env.csr_write('h00B4, 32'h0000_ABCD, 4'b0001);
    env.check_reg('h00B4, 32'h0000_12CD, "LFSR_SEED[1] after a byte-0 write", '1);
    env.csr_write('h00B4, 32'h0000_0000, 4'b0010);
    env.check_reg('h00B4, 32'h0000_00CD, "LFSR_SEED[1] after a byte-1 write of 0", '1);
    env.csr_write('h00B4, 32'h0000_0000, 4'b0001);
    env.check_reg('h00B4, 32'h0000_0001, "LFSR_SEED[1] merged to 0", '1);
    // PSTRB: only byte 0 written
    env.csr_write('h0030, 32'h0000_1234);
    env.csr_write('h0030, 32'h0000_ABCD, 4'b0001);
    env.check_reg('h0030, 32'h0000_12CD, "LL_POOL after a byte-0 write", '1);
    env.csr_write('h0030, 32'h0000_ABCD, 4'b0010);
    env.check_reg('h0030, 32'h0000_ABCD & (2 * NUM_CELLS - 1), "LL_POOL after a byte-1 write", '1);
    // RO register keeps its value when written
    env.csr_write('h0000, 32'h0);
    env.check_reg('h0000, 32'h5354_4D01, "ID after a write", '1);
    // Reserved addresses read 0 without PSLVERR; unmapped addresses set PSLVERR
    reserved = '{'h0400, 'h04FC, 'h4000, 'h500C, 'h5080, 'h57FC, 'h5800 + 4 * NUM_QUEUES};
    foreach (reserved[i]) env.check_reg(reserved[i], 0, "reserved address", '1);
    unmapped = '{
        'h003C,
        'h00A4,
        'h0180,
        'h0200 + 4 * NUM_PORTS,
        'h0500,
        'h0FFC,
        'h100C,
        'h100C + 'h10 * (NUM_QUEUES - 1),
        'h300C,
        'h3400,
        'h9478,
        'hB000,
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
      env.apb.transfer(1, 16'h9478, 32'h1, 4'hF, rd, err, ok);
      if (!err) stf_status::soft_error("write to unmapped 0x9478: no PSLVERR");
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
    // every unicast SOP decision advanced its pipe's LFSR from its reset value
    for (int k = 0; k < 4; k++)
      env.check_reg('h00B0 + 4 * k, env.model.lfsr[k], $sformatf("LFSR_SEED[%0d] after traffic (%0d evaluations)", k, env.model.wred_evals[k]), '1);
  endtask
  // Pool, threshold and depth fields are log2(NC) + 1 bits wide; bits above read 0 and
  // are not stored (Register map). Then XOFF_TH and XON_TH written with a bit above the
  // field set act as the stored value: a lossless PG passes the stored XOFF_TH
  task csr_field_width();
    int addrs[6] = '{'h0030, 'h0034, 'h0038, 'h0040 + 4 * 3, 'h0060 + 4 * 3, 'h1004 + 'h10 * 1};
    string names[6] = '{"LL_POOL", "HR_POOL", "LL_FLOOR", "XOFF_TH[3]", "XON_TH[3]", "QMIN[1]"};
    bit [31:0] field = 2 * NUM_CELLS - 1;
    int port_x = 1;
    int src = 2;
    int tc = 3;
    int xoff_th = 24, xon_th = 12;
    bit [31:0] v;
    bit err;
    // pools and thresholds far out of range move XOFF; the pin is not what this part checks
    env.check_xoff = 0;
    foreach (addrs[k]) begin
      env.csr_write(addrs[k], 32'hFFFF);
      env.csr_read(addrs[k], v, err);
      if (err) stf_status::soft_error($sformatf("%s: PSLVERR on a mapped register", names[k]));
      else if (v != field || v != env.model.reg_value(addrs[k]))
        stf_status::soft_error($sformatf("%s after writing 0xFFFF reads 0x%04h, expected 0x%04h (field [%0d:0])",
                                         names[k], v, field, $clog2(NUM_CELLS)));
    end
    stf_status::checkpoint();
    // reset values back (LL_FLOOR before LL_POOL, so the pool never sits below the floor)
    foreach (addrs[k]) begin
      bit [31:0] mask, rst;
      void'(env.model.reg_info(addrs[k], mask, rst));
      if (addrs[k] != 'h0030) env.csr_write(addrs[k], rst);
    end
    begin
      bit [31:0] mask, rst;
      void'(env.model.reg_info('h0030, mask, rst));
      env.csr_write('h0030, rst);
    end
    env.wait_cycles(50);
    env.check_xoff = 1;
    // thresholds with the bit above the field set: the stored 24 and 12 apply
    env.csr_write('h0040 + 4 * tc, (2 * NUM_CELLS) | xoff_th);
    env.csr_write('h0060 + 4 * tc, (2 * NUM_CELLS) | xon_th);
    env.check_reg('h0040 + 4 * tc, xoff_th, "XOFF_TH[3] with a bit above the field", '1);
    env.check_reg('h0060 + 4 * tc, xon_th, "XON_TH[3] with a bit above the field", '1);
    stf_status::checkpoint();
    pause_tc_on(port_x, tc);
    for (int n = 0; n < 4; n++) env.send(env.new_frame(src, tc, port_map_t'(1) << port_x, 1500), src);
    wait_sent(100);
    $display("CSR_FIELD_WIDTH PG %0d/%0d: model P %0d XOFF %0d, o_pfc_xoff %0d", src, tc, env.model.pcnt[src][tc],
             env.model.xoff[src][tc], env.port_vif.pfc_xoff[src][tc]);
    if (!env.model.xoff[src][tc]) stf_status::soft_error("model: the PG never passed the stored XOFF_TH");
    if (env.port_vif.pfc_xoff[src][tc] !== 1'b1)
      stf_status::soft_error($sformatf("o_pfc_xoff[%0d][%0d] low with P %0d past the stored XOFF_TH %0d", src, tc,
                                       env.model.pcnt[src][tc], xoff_th));
    env.pause.set(port_x, tc, 0);
    run_traffic();
    env.final_checks();
  endtask
endclass
