// Single-port RAM wrapper: one read or write per cycle, read data one cycle later.
// Contents are not reset. This is the simulation model; the mapping to the ASAP7 fakeram
// macros for synthesis is not written yet.

module stf_ram_sp #(
  parameter int DEPTH = 1024,
  parameter int WIDTH = 32,
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_en,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [WIDTH-1:0]  i_wdata,
  output logic [WIDTH-1:0]  o_rdata
);

  logic [WIDTH-1:0] mem_r [DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        mem_r[i_addr] <= i_wdata;
      end else begin
        rdata_r <= mem_r[i_addr];
      end
    end
  end

  assign o_rdata = rdata_r;

`ifndef SYNTHESIS
  // An address past DEPTH is a caller bug (DEPTH need not be a power of two). The
  // wrapper has no reset, so the check starts after the first edge, when the callers'
  // control flops have taken their reset values.
  logic check_armed;
  initial check_armed = 1'b0;
  always @(posedge i_clk) check_armed <= 1'b1;
  a_addr_range : assert property (@(posedge i_clk) disable iff (!check_armed)
    i_en |-> (int'(i_addr) < DEPTH))
    else $error("stf_ram_sp: address %0d out of range %0d", i_addr, DEPTH);
`endif

endmodule
