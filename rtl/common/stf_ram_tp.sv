// Two-port RAM wrapper (one read port, one write port): a read and a write each cycle,
// read data one cycle later. A read of the row written in the same cycle returns the old
// word. Contents are not reset. Simulation model; the synthesis view maps to macros.

module stf_ram_tp #(
  parameter int DEPTH = 128,
  parameter int WIDTH = 64,
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_re,
  input  logic [ADDR_W-1:0] i_raddr,
  output logic [WIDTH-1:0]  o_rdata,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_waddr,
  input  logic [WIDTH-1:0]  i_wdata
);

  logic [WIDTH-1:0] mem_r [DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_re) begin
      rdata_r <= mem_r[i_raddr];
    end
    if (i_we) begin
      mem_r[i_waddr] <= i_wdata;
    end
  end

  assign o_rdata = rdata_r;

`ifndef SYNTHESIS
  logic check_armed;
  initial check_armed = 1'b0;
  always @(posedge i_clk) check_armed <= 1'b1;
  a_raddr_range : assert property (@(posedge i_clk) disable iff (!check_armed)
    i_re |-> (int'(i_raddr) < DEPTH))
    else $error("stf_ram_tp: read address %0d out of range %0d", i_raddr, DEPTH);
  a_waddr_range : assert property (@(posedge i_clk) disable iff (!check_armed)
    i_we |-> (int'(i_waddr) < DEPTH))
    else $error("stf_ram_tp: write address %0d out of range %0d", i_waddr, DEPTH);
`endif

endmodule
