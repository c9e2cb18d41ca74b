// Formal model of the platform macro fakeregfile_32x46: registered read, masked write,
// a read of the row written in the same cycle returns the old word (as stf_ram_tp's model).

module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);

  logic [45:0] mem_r[32];
  logic [45:0] rdata_r;

  always_ff @(posedge rclk) begin
    if (ren_in) rdata_r <= mem_r[raddr_in];
  end

  always_ff @(posedge wclk) begin
    if (wen_in) mem_r[waddr_in] <= (mem_r[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  assign rdata_out = rdata_r;

endmodule
