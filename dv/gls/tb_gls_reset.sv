// Gate-level reset check (Icarus, 4-state): the netlist starts from X, reset is held with
// idle inputs, and every control output must be 0 or 1 from the last reset cycle through
// the free-list build, o_init_done and two APB reads (ID, STATUS) after it.

`timescale 1ps / 1ps
module tb_gls_reset;
  import stf_pkg::*;

  localparam int HALF_PERIOD_PS = 1177;  // 2.353 ns period, rounded
  localparam int RESET_CYCLES = 16;
  localparam int INIT_CYCLES = NUM_CELLS / NUM_BANKS;  // free-list build, one cell a bank
  localparam int INIT_SLACK = 200;  // o_init_done later than this is a failure
  localparam int SETTLE_CYCLES = 50;
  localparam int APB_TIMEOUT = 32;
  localparam logic [31:0] ID_VALUE = 32'h5354_4D01;
  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_STATUS = 16'h000C;

  logic clk;
  logic rst_n;
  logic [NUM_PIPES-1:0] ig_tready;
  logic [NUM_PIPES-1:0] eg_tvalid;
  logic [NUM_PIPES-1:0][DATA_W-1:0] eg_tdata;
  logic [NUM_PIPES-1:0][KEEP_W-1:0] eg_tkeep;
  logic [NUM_PIPES-1:0] eg_tlast;
  pport_t [NUM_PIPES-1:0] eg_tdest;
  eg_tuser_t [NUM_PIPES-1:0] eg_tuser;
  logic [NUM_PORTS-1:0][NUM_TC-1:0] pfc_xoff;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic init_done;
  logic irq;
  logic psel;
  logic penable;
  logic [15:0] paddr;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD_PS) clk = ~clk;
  end

  stf_top u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_ig_tvalid('0),
      .o_ig_tready(ig_tready),
      .i_ig_tdata('0),
      .i_ig_tkeep('0),
      .i_ig_tlast('0),
      .i_ig_tuser('0),
      .o_eg_tvalid(eg_tvalid),
      .i_eg_tready('1),
      .o_eg_tdata(eg_tdata),
      .o_eg_tkeep(eg_tkeep),
      .o_eg_tlast(eg_tlast),
      .o_eg_tdest(eg_tdest),
      .o_eg_tuser(eg_tuser),
      .i_eg_credit('0),
      .o_pfc_xoff(pfc_xoff),
      .i_pfc_pause('0),
      .i_psel(psel),
      .i_penable(penable),
      .i_pwrite(1'b0),
      .i_paddr(paddr),
      .i_pwdata(32'h0),
      .i_pstrb(4'h0),
      .i_pprot(3'h0),
      .o_prdata(prdata),
      .o_pready(pready),
      .o_pslverr(pslverr),
      .o_init_done(init_done),
      .o_irq(irq)
  );

  int errors;
  int cycle;

  // X or Z on any bit of a control output is one error, reported with its cycle
  task automatic check_known(input string name, input logic [255:0] value, input int width,
                             input int at_cycle);
    logic [255:0] mask;
    string bits;
    mask = (256'b1 << width) - 1;
    if (^(value & mask) === 1'bx) begin
      errors++;
      bits = "";
      for (int i = width - 1; i >= 0; i--) bits = {bits, $sformatf("%b", value[i])};
      if (errors <= 20) $display("tb_gls_reset: cycle %0d: %s = %s unknown", at_cycle, name, bits);
    end
  endtask

  task automatic check_outputs(input int at_cycle);
    check_known("o_ig_tready", 256'(ig_tready), NUM_PIPES, at_cycle);
    check_known("o_eg_tvalid", 256'(eg_tvalid), NUM_PIPES, at_cycle);
    check_known("o_pfc_xoff", 256'(pfc_xoff), NUM_PORTS * NUM_TC, at_cycle);
    check_known("o_pready", 256'(pready), 1, at_cycle);
    check_known("o_pslverr", 256'(pslverr), 1, at_cycle);
    check_known("o_init_done", 256'(init_done), 1, at_cycle);
    check_known("o_irq", 256'(irq), 1, at_cycle);
  endtask

  // One cycle: the rising edge, then the outputs checked 1 ps later
  task automatic step();
    @(posedge clk);
    #1;
    cycle++;
    check_outputs(cycle);
  endtask

  // APB read: inputs change at the falling edge; PREADY, PRDATA and PSLVERR are taken
  // before the rising edge that ends the access
  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data);
    int waited;
    @(negedge clk);
    psel  = 1'b1;
    paddr = addr;
    step();
    @(negedge clk) penable = 1'b1;
    #1;
    waited = 0;
    while ((pready !== 1'b1) && (waited < APB_TIMEOUT)) begin
      step();
      @(negedge clk);
      #1;
      waited++;
    end
    if (pready !== 1'b1) begin
      errors++;
      $display("tb_gls_reset: read of 0x%h: no PREADY in %0d cycles", addr, APB_TIMEOUT);
    end
    if ((^prdata === 1'bx) || (pslverr !== 1'b0)) begin
      errors++;
      $display("tb_gls_reset: read of 0x%h: PRDATA %h PSLVERR %b", addr, prdata, pslverr);
    end
    data = prdata;
    step();
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  initial begin
    logic [31:0] data;
    errors = 0;
    cycle = 0;
    psel = 1'b0;
    penable = 1'b0;
    paddr = '0;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #1;
    check_outputs(0);  // the last reset cycle, all resets taken
    @(negedge clk) rst_n = 1'b1;
    while ((init_done !== 1'b1) && (cycle < INIT_CYCLES + INIT_SLACK)) step();
    if (init_done !== 1'b1) begin
      errors++;
      $display("tb_gls_reset: no o_init_done within %0d cycles", INIT_CYCLES + INIT_SLACK);
    end else begin
      $display("tb_gls_reset: o_init_done at cycle %0d after reset", cycle);
    end
    repeat (SETTLE_CYCLES) step();
    apb_read(ADDR_ID, data);
    if (data !== ID_VALUE) begin
      errors++;
      $display("tb_gls_reset: ID read %h, expected %h", data, ID_VALUE);
    end
    apb_read(ADDR_STATUS, data);
    if (data[0] !== 1'b1) begin
      errors++;
      $display("tb_gls_reset: STATUS read %h, init done bit clear", data);
    end
    repeat (SETTLE_CYCLES) step();
    $display("tb_gls_reset: %0d cycles after reset, %0d errors", cycle, errors);
    if (errors != 0) begin
      $display("GLS RESET FAIL");
      $fatal(1);
    end
    $display("GLS RESET PASS");
    $finish;
  end

endmodule
