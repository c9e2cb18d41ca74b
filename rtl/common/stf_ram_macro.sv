// One ASAP7 one-port macro (fakeram7_*, fakeram_*), picked by index (see stf_ram_sp's macro table).
// Synthesis only: the macros are Liberty black boxes with identical pin names.

module stf_ram_macro #(
    parameter int MACRO = 0,
    parameter int M_DEPTH = 256,
    parameter int M_WIDTH = 256,
    localparam int M_ADDR_W = $clog2(M_DEPTH)
) (
    input  logic                i_clk,
    input  logic                i_ce,
    input  logic                i_we,
    input  logic [M_ADDR_W-1:0] i_addr,
    input  logic [ M_WIDTH-1:0] i_wdata,
    output logic [ M_WIDTH-1:0] o_rdata
);

  // Index order is the order of stf_ram_sp's macro table
  case (MACRO)
    0: begin : g_256x256
      fakeram7_256x256 u_mem (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    1: begin : g_2048x39
      fakeram7_2048x39 u_mem (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    2: begin : g_64x256
      fakeram7_64x256 u_mem (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    3: begin : g_256x32
      fakeram7_256x32 u_mem (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    4: begin : g_256x34
      fakeram7_256x34 u_mem (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    5: begin : g_128x64
      fakeram7_128x64 u_mem (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    6: begin : g_64x21
      fakeram7_64x21 u_mem (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    7: begin : g_64x25
      fakeram7_64x25 u_mem (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    8: begin : g_64x28
      fakeram7_64x28 u_mem (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    9: begin : g_r256x128
      fakeram_256x128 u_mem (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    10: begin : g_r256x64
      fakeram_256x64 u_mem (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    11: begin : g_r32x46
      fakeram_32x46 u_mem (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    12: begin : g_r512x8
      fakeram_512x8 u_mem (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    13: begin : g_r64x20
      fakeram_64x20 u_mem (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    default:
    begin : g_r64x22
      fakeram_64x22 u_mem (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
  endcase

endmodule
