// Testbench interfaces of stf_top: system (clock, reset, cycle count), ingress and
// egress stream per pipe, port sideband (credits, PFC), APB. Protocol checks at the end.

interface stf_sys_if (
    input logic clk
);
  import stf_pkg::*;
  logic rst_n;
  longint unsigned cycle;  // rising edges since time 0
  logic init_done;
  logic irq;
  int assert_errors;  // bumped by the protocol assertions, polled by the environment

  initial begin
    cycle = 0;
    assert_errors = 0;
  end
  always @(posedge clk) cycle <= cycle + 1;
endinterface

interface stf_ig_if (
    input logic clk,
    input logic rst_n
);
  import stf_pkg::*;
  logic tvalid;
  logic tready;
  logic [DATA_W-1:0] tdata;
  logic [KEEP_W-1:0] tkeep;
  logic tlast;
  ig_tuser_t tuser;
  int assert_errors;

  initial assert_errors = 0;

  // Reset value of tready, and the cycle after reset
  a_tready_reset :
  assert property (@(posedge clk) !rst_n |=> !tready)
  else begin
    $display("ASSERT %m: tready high during or right after reset");
    assert_errors++;
  end

  // Our driver holds a beat until it is taken (AXI4-Stream rule)
  a_ig_hold :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tkeep
  ) && $stable(
      tlast
  ) && $stable(
      tuser
  ))
  else begin
    $display("ASSERT %m: ingress driver changed an untaken beat");
    assert_errors++;
  end
endinterface

interface stf_eg_if (
    input logic clk,
    input logic rst_n
);
  import stf_pkg::*;
  logic tvalid;
  logic tready;
  logic [DATA_W-1:0] tdata;
  logic [KEEP_W-1:0] tkeep;
  logic tlast;
  pport_t tdest;
  eg_tuser_t tuser;
  int assert_errors;

  initial assert_errors = 0;

  a_tvalid_reset :
  assert property (@(posedge clk) !rst_n |=> !tvalid)
  else begin
    $display("ASSERT %m: egress tvalid high during or right after reset");
    assert_errors++;
  end

  // Payload and sideband held while tvalid and not tready
  a_eg_hold :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tkeep
  ) && $stable(
      tlast
  ) && $stable(
      tdest
  ) && $stable(
      tuser
  ))
  else begin
    $display("ASSERT %m: egress beat changed or withdrawn before tready");
    assert_errors++;
  end
endinterface

interface stf_port_if (
    input logic clk,
    input logic rst_n
);
  import stf_pkg::*;
  logic [NUM_PORTS-1:0] eg_credit;
  logic [NUM_PORTS-1:0][NUM_TC-1:0] pfc_xoff;
  logic [NUM_PORTS-1:0][NUM_TC-1:0] pfc_pause;
  int assert_errors;

  initial assert_errors = 0;

  a_xoff_reset :
  assert property (@(posedge clk) !rst_n |=> pfc_xoff == '0)
  else begin
    $display("ASSERT %m: o_pfc_xoff not 0 during or right after reset");
    assert_errors++;
  end
endinterface

interface stf_apb_if (
    input logic clk,
    input logic rst_n
);
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  int assert_errors;

  initial assert_errors = 0;

  a_apb_reset :
  assert property (@(posedge clk) !rst_n |=> !pready && !pslverr && prdata == '0)
  else begin
    $display("ASSERT %m: APB outputs not at reset value");
    assert_errors++;
  end

  function automatic bit window(logic [15:0] addr);
    return addr[15:4] == 12'h00B || addr[15:8] == 8'h04 || addr[15:13] == 3'b010;
  endfunction

  // Wait states only in statistics accesses (reads of 0x3000 ... 0x33FF, reads and counter
  // writes of 0x6000 ... 0xFFFF; their number is not fixed, the driver waits on PREADY),
  // one in LOSSLESS_TC and TC_QMAP writes (Configuration rules), and in the unit windows
  // (0x00B0 ... 0x00BF, 0x0400 ... 0x04FF, 0x4000 ... 0x5FFF): one for a write, three for
  // a read
  a_wait_states :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && !pready |->
      paddr >= 16'h6000 || (!pwrite && paddr >= 16'h3000 && paddr < 16'h3400) ||
      (pwrite && (paddr[15:2] == 14'h0007 || paddr[15:2] == 14'h0008) && $past(!penable)) ||
      (window(paddr) && (!pwrite || $past(!penable))))
  else begin
    $display("ASSERT %m: PREADY low in an access phase outside the statistics");
    assert_errors++;
  end
endinterface
