// Cell buffer: the crossbar (write stage, read queues, bank schedule, data paths) and
// NUM_BANKS data banks, each in BANK_SLICES width slices. Drives the link RAM of a bank
// in stf_lnk in the schedule's cycle, and the data bank at that row a cycle later.

module stf_buf
  import stf_pkg::*;
(
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    // Cell writes, one per ingress pipe; the two never share a bank
    input  logic      [NUM_PIPES-1:0]                           i_wr_valid,
    input  cell_wr_t  [NUM_PIPES-1:0]                           i_wr,
    // Cell reads, one per egress pipe; never refused (caller keeps RQ_PER_PIPE)
    input  logic      [NUM_PIPES-1:0]                           i_rd_valid,
    input  cell_rd_t  [NUM_PIPES-1:0]                           i_rd,
    output logic      [NUM_PIPES-1:0]                           o_rsp_valid,
    output cell_rsp_t [NUM_PIPES-1:0]                           o_rsp,
    output logic      [NUM_PIPES-1:0][NUM_BANKS-1:0][RQC_W-1:0] o_rq_used,
    output logic      [NUM_BANKS-1:0]                           o_rq_busy,
    // Link-only reads of the reclaim walker
    input  logic      [          1:0]                           i_lr_valid,
    input  link_rd_t  [          1:0]                           i_lr,
    output logic      [          1:0]                           o_lr_ready,
    output logic      [          1:0]                           o_lr_rsp_valid,
    output link_rsp_t [          1:0]                           o_lr_rsp,
    // Link RAM banks in stf_lnk
    output logic      [NUM_BANKS-1:0]                           o_lk_en,
    output logic      [NUM_BANKS-1:0]                           o_lk_we,
    output logic      [NUM_BANKS-1:0][    ROW_W-1:0]            o_lk_row,
    output cell_ptr_t [NUM_BANKS-1:0]                           o_lk_wdata,
    input  cell_ptr_t [NUM_BANKS-1:0]                           i_lk_rdata,
    input  logic      [NUM_BANKS-1:0]                           i_lk_uncorr
);

  // A layout block holds at most 16 macros: 1 Mbit is 16 fakeram7_256x256. A deeper bank
  // (default 2048 x 1024, 27 fakeram7_2048x39 whole) splits in width, 14 macros a slice.
  localparam int SLICE_MAX_BITS = 16 * 256 * 256;
  localparam int BANK_SLICES = (ROWS_PER_BANK * DATA_W + SLICE_MAX_BITS - 1) / SLICE_MAX_BITS;
  localparam int SLICE_W = DATA_W / BANK_SLICES;

  logic [NUM_BANKS-1:0] bk_en;
  logic [NUM_BANKS-1:0] bk_we;
  logic [NUM_BANKS-1:0][ROW_W-1:0] bk_row;
  logic [NUM_BANKS-1:0][DATA_W-1:0] bk_wdata;
  logic [NUM_BANKS-1:0][DATA_W-1:0] bk_rdata;

  stf_buf_xbar u_xbar (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr_valid    (i_wr_valid),
      .i_wr          (i_wr),
      .i_rd_valid    (i_rd_valid),
      .i_rd          (i_rd),
      .o_rsp_valid   (o_rsp_valid),
      .o_rsp         (o_rsp),
      .o_rq_used     (o_rq_used),
      .o_rq_busy     (o_rq_busy),
      .i_lr_valid    (i_lr_valid),
      .i_lr          (i_lr),
      .o_lr_ready    (o_lr_ready),
      .o_lr_rsp_valid(o_lr_rsp_valid),
      .o_lr_rsp      (o_lr_rsp),
      .o_bk_en       (bk_en),
      .o_bk_we       (bk_we),
      .o_bk_row      (bk_row),
      .o_bk_wdata    (bk_wdata),
      .i_bk_rdata    (bk_rdata),
      .o_lk_en       (o_lk_en),
      .o_lk_we       (o_lk_we),
      .o_lk_row      (o_lk_row),
      .o_lk_wdata    (o_lk_wdata),
      .i_lk_rdata    (i_lk_rdata),
      .i_lk_uncorr   (i_lk_uncorr)
  );

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    for (genvar s = 0; s < BANK_SLICES; s++) begin : g_slice
      stf_buf_bank #(
          .SLICE_W(SLICE_W)
      ) u_bank (
          .i_clk  (i_clk),
          .i_en   (bk_en[b]),
          .i_we   (bk_we[b]),
          .i_row  (bk_row[b]),
          .i_wdata(bk_wdata[b][s*SLICE_W+:SLICE_W]),
          .o_rdata(bk_rdata[b][s*SLICE_W+:SLICE_W])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if (BANK_SLICES * SLICE_W != DATA_W) begin : g_slice_check
    $error("stf_buf: DATA_W does not split into BANK_SLICES slices");
  end

endmodule
