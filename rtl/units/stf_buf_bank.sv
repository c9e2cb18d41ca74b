// Cell buffer data bank slice: one single-port RAM of ROWS_PER_BANK rows of SLICE_W
// bits, a layout block of its own (its macros and their read mux).

module stf_buf_bank
  import stf_pkg::*;
#(
    parameter int SLICE_W = DATA_W
) (
    input  logic               i_clk,
    input  logic               i_en,
    input  logic               i_we,
    input  logic [  ROW_W-1:0] i_row,
    input  logic [SLICE_W-1:0] i_wdata,
    output logic [SLICE_W-1:0] o_rdata
);

  stf_ram_sp #(
      .DEPTH(ROWS_PER_BANK),
      .WIDTH(SLICE_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (i_en),
      .i_we   (i_we),
      .i_addr (i_row),
      .i_wdata(i_wdata),
      .o_rdata(o_rdata)
  );

endmodule
