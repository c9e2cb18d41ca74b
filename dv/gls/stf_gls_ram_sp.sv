// Behavioral model of an ASAP7 one-port macro (fakeram7_*, fakeram_*) for gate-level
// simulation: the read/write behavior of stf_ram_sp's simulation model, no timing.

module stf_gls_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_ce,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  // Read data one cycle later, held over writes and idle cycles (stf_ram_sp's read mux
  // keeps the last read tile's output); an unknown control or address loses the array
  always @(posedge i_clk) begin
    if (i_ce !== 1'b0) begin
      if ((i_ce !== 1'b1) || (^i_we === 1'bx) || (^i_addr === 1'bx)) begin
        for (int i = 0; i < DEPTH; i++) mem_r[i] <= 'x;
        rdata_r <= 'x;
      end else if (i_we) begin
        mem_r[i_addr] <= i_wdata;
      end else begin
        rdata_r <= mem_r[i_addr];
      end
    end
  end

  assign o_rdata = rdata_r;

endmodule
