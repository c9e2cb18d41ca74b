// Black-box stub of the ASAP7 platform macro fakeregfile_64x64, one read and one write
// port (ports from its Liberty; the platform's Verilog of it is one-port). Synthesis takes
// the Liberty cell.

(* blackbox *)
module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);
endmodule
