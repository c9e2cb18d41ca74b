// Behavioral model of an ASAP7 fakeregfile (one read, one write port, write mask) for
// gate-level simulation: the behavior of stf_ram_tp's simulation model, no timing.

module stf_gls_ram_rf #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_rclk,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_wclk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic [ WIDTH-1:0] i_wmask
);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  // Read of the row written in the same cycle returns the old word; data held until the
  // next read
  always @(posedge i_rclk) begin
    if (i_re !== 1'b0) begin
      rdata_r <= ((i_re === 1'b1) && (^i_raddr !== 1'bx)) ? mem_r[i_raddr] : 'x;
    end
  end

  always @(posedge i_wclk) begin
    if (i_we !== 1'b0) begin
      if ((i_we !== 1'b1) || (^i_waddr === 1'bx)) begin
        for (int i = 0; i < DEPTH; i++) mem_r[i] <= 'x;
      end else begin
        mem_r[i_waddr] <= (mem_r[i_waddr] & ~i_wmask) | (i_wdata & i_wmask);
      end
    end
  end

  assign o_rdata = rdata_r;

endmodule
