// One ASAP7 fakeregfile 1R1W macro, picked by index (see stf_ram_tp's macro table).
// Synthesis only: the macros are Liberty black boxes with identical pin names.

module stf_ram_rf #(
    parameter int MACRO = 0,
    parameter int M_DEPTH = 128,
    parameter int M_WIDTH = 64,
    localparam int M_ADDR_W = $clog2(M_DEPTH)
) (
    input  logic                i_clk,
    input  logic                i_re,
    input  logic [M_ADDR_W-1:0] i_raddr,
    output logic [ M_WIDTH-1:0] o_rdata,
    input  logic                i_we,
    input  logic [M_ADDR_W-1:0] i_waddr,
    input  logic [ M_WIDTH-1:0] i_wdata
);

  // Index order is the order of stf_ram_tp's macro table; full-word writes, so the write
  // mask is tied on
  case (MACRO)
    0: begin : g_128x64
      fakeregfile_128x64 u_mem (
          .rclk     (i_clk),
          .wclk     (i_clk),
          .ren_in   (i_re),
          .raddr_in (i_raddr),
          .rdata_out(o_rdata),
          .wen_in   (i_we),
          .waddr_in (i_waddr),
          .wdata_in (i_wdata),
          .wmask_in ({M_WIDTH{1'b1}})
      );
    end
    1: begin : g_64x64
      fakeregfile_64x64 u_mem (
          .rclk     (i_clk),
          .wclk     (i_clk),
          .ren_in   (i_re),
          .raddr_in (i_raddr),
          .rdata_out(o_rdata),
          .wen_in   (i_we),
          .waddr_in (i_waddr),
          .wdata_in (i_wdata),
          .wmask_in ({M_WIDTH{1'b1}})
      );
    end
    default:
    begin : g_32x46
      fakeregfile_32x46 u_mem (
          .rclk     (i_clk),
          .wclk     (i_clk),
          .ren_in   (i_re),
          .raddr_in (i_raddr),
          .rdata_out(o_rdata),
          .wen_in   (i_we),
          .waddr_in (i_waddr),
          .wdata_in (i_wdata),
          .wmask_in ({M_WIDTH{1'b1}})
      );
    end
  endcase

endmodule
