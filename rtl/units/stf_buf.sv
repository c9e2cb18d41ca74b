// Cell buffer: NUM_BANKS single-port data RAMs, per-bank read queues and the bank
// schedule (write, else oldest queued read, else link-only read). Drives the link
// RAM of the same bank in stf_lnk in the same cycle and row.

module stf_buf
  import stf_pkg::*;
(
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,
  // Cell writes, one per ingress pipe; the two never share a bank
  input  logic      [NUM_PIPES-1:0]              i_wr_valid,
  input  cell_wr_t  [NUM_PIPES-1:0]              i_wr,
  // Cell reads, one per egress pipe; never refused (caller keeps RQ_PER_PIPE)
  input  logic      [NUM_PIPES-1:0]              i_rd_valid,
  input  cell_rd_t  [NUM_PIPES-1:0]              i_rd,
  output logic      [NUM_PIPES-1:0]              o_rsp_valid,
  output cell_rsp_t [NUM_PIPES-1:0]              o_rsp,
  output logic      [NUM_PIPES-1:0][NUM_BANKS-1:0][RQC_W-1:0] o_rq_used,
  output logic      [NUM_BANKS-1:0]              o_rq_busy,
  // Link-only reads of the reclaim walker
  input  logic      [1:0]                        i_lr_valid,
  input  link_rd_t  [1:0]                        i_lr,
  output logic      [1:0]                        o_lr_ready,
  output logic      [1:0]                        o_lr_rsp_valid,
  output link_rsp_t [1:0]                        o_lr_rsp,
  // Link RAM banks in stf_lnk
  output logic      [NUM_BANKS-1:0]              o_lk_en,
  output logic      [NUM_BANKS-1:0]              o_lk_we,
  output logic      [NUM_BANKS-1:0][ROW_W-1:0]   o_lk_row,
  output cell_ptr_t [NUM_BANKS-1:0]              o_lk_wdata,
  input  cell_ptr_t [NUM_BANKS-1:0]              i_lk_rdata,
  input  logic      [NUM_BANKS-1:0]              i_lk_uncorr
);

endmodule
