// Link and node memories: cell link RAM banks (driven by stf_buf's registers), node
// NEXT and INFO banks (driven by stf_qm), SECDED on every word, error counts and the
// error injector. A node word is corrected and registered NODE_RD_LAT cycles after its
// read, a link word corrected in the cycle after its read. INFO is two layout blocks.

module stf_lnk
  import stf_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  cfg_t                                       i_cfg,
    // Cell link banks
    input  logic      [ NUM_BANKS-1:0]                 i_lk_en,
    input  logic      [ NUM_BANKS-1:0]                 i_lk_we,
    input  logic      [ NUM_BANKS-1:0][     ROW_W-1:0] i_lk_row,
    input  cell_ptr_t [ NUM_BANKS-1:0]                 i_lk_wdata,
    output cell_ptr_t [ NUM_BANKS-1:0]                 o_lk_rdata,
    output logic      [ NUM_BANKS-1:0]                 o_lk_uncorr,
    // Node NEXT banks
    input  logic      [NODE_BANKS-1:0]                 i_nx_en,
    input  logic      [NODE_BANKS-1:0]                 i_nx_we,
    input  logic      [NODE_BANKS-1:0][NODE_ROW_W-1:0] i_nx_addr,
    input  qm_next_t  [NODE_BANKS-1:0]                 i_nx_wdata,
    output qm_next_t  [NODE_BANKS-1:0]                 o_nx_rdata,
    output logic      [NODE_BANKS-1:0]                 o_nx_uncorr,
    // Node INFO banks
    input  logic      [NODE_BANKS-1:0]                 i_nf_en,
    input  logic      [NODE_BANKS-1:0]                 i_nf_we,
    input  logic      [NODE_BANKS-1:0][NODE_ROW_W-1:0] i_nf_addr,
    input  qm_info_t  [NODE_BANKS-1:0]                 i_nf_wdata,
    output qm_info_t  [NODE_BANKS-1:0]                 o_nf_rdata,
    output logic      [NODE_BANKS-1:0]                 o_nf_uncorr,
    // Error events: MEM_LINK, MEM_NEXT, MEM_INFO
    output ecc_evt_t  [           2:0]                 o_ecc_evt,
    output logic                                       o_inj_done
);

  localparam int NUM_MEMS = 3;  // MEM_LINK, MEM_NEXT, MEM_INFO
  localparam int NEXT_W = $bits(qm_next_t);
  localparam int INFO_W = $bits(qm_info_t);
  localparam int LINK = int'(MEM_LINK);  // event and injector index of each memory
  localparam int NEXT = int'(MEM_NEXT);
  localparam int INFO = int'(MEM_INFO);
  localparam int INFO_HALF = NODE_BANKS / 2;  // INFO banks a layout block (<= 16 macros)

  logic                      inj_pend_r;
  mem_e                      inj_mem_r;
  logic     [SECDED_MAX-1:0] inj_mask_r;
  logic     [  NUM_MEMS-1:0] inj_armed;
  logic     [  NUM_MEMS-1:0] inj_hit;  // armed and the memory written: disarm now
  logic     [  NUM_MEMS-1:0] mem_hit;  // each memory's hit, a cycle later, from its flop
  logic                      unused_cfg;  // only the injector fields are used
  logic     [ NUM_BANKS-1:0] lk_inj_first;  // armed, no lower bank of the memory written
  logic     [NODE_BANKS-1:0] nx_inj_first;
  logic     [NODE_BANKS-1:0] nf_inj_first;
  logic                      info_lo_hit;
  logic                      info_hi_hit;
  ecc_evt_t                  info_lo_evt;
  ecc_evt_t                  info_hi_evt;

  // ---------------------------------------------------------------------------
  // Error injector: armed by the CSR pulse, applied to the next write of the memory
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_pend_r <= 1'b0;
      inj_mem_r  <= MEM_NONE;
      inj_mask_r <= '0;
    end else begin
      if (i_cfg.inj_arm) begin
        inj_pend_r <= (i_cfg.inj_mem == MEM_LINK) || (i_cfg.inj_mem == MEM_NEXT) ||
                      (i_cfg.inj_mem == MEM_INFO);  // MEM_FREE is stf_fcm's
        inj_mem_r <= i_cfg.inj_mem;
        inj_mask_r <= i_cfg.inj_mask;
      end else if (|inj_hit) begin
        inj_pend_r <= 1'b0;
      end
    end
  end

  assign inj_armed[LINK] = inj_pend_r && (inj_mem_r == MEM_LINK);
  assign inj_armed[NEXT] = inj_pend_r && (inj_mem_r == MEM_NEXT);
  assign inj_armed[INFO] = inj_pend_r && (inj_mem_r == MEM_INFO);
  // Done when the memory reports its hit, the cycle after the injected write
  assign o_inj_done = |mem_hit;

  // The lowest bank written takes the injection; one prefix over a memory's banks, here
  // rather than in each INFO half, so that no half waits on the other's hit. The prefix's
  // end is the hit that disarms, as the memories register theirs.
  always_comb begin
    logic lk_lower;
    logic nx_lower;
    logic nf_lower;
    lk_lower = 1'b0;
    nx_lower = 1'b0;
    nf_lower = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      lk_inj_first[b] = inj_armed[LINK] && !lk_lower;
      lk_lower = lk_lower || (i_lk_en[b] && i_lk_we[b]);
    end
    for (int b = 0; b < NODE_BANKS; b++) begin
      nx_inj_first[b] = inj_armed[NEXT] && !nx_lower;
      nf_inj_first[b] = inj_armed[INFO] && !nf_lower;
      nx_lower = nx_lower || (i_nx_en[b] && i_nx_we[b]);
      nf_lower = nf_lower || (i_nf_en[b] && i_nf_we[b]);
    end
    inj_hit[LINK] = inj_armed[LINK] && lk_lower;
    inj_hit[NEXT] = inj_armed[NEXT] && nx_lower;
    inj_hit[INFO] = inj_armed[INFO] && nf_lower;
  end
  assign unused_cfg = ^i_cfg;

  // ---------------------------------------------------------------------------
  // Memories
  // ---------------------------------------------------------------------------
  // No decode register: stf_buf registers the op, a cycle after its schedule, and its
  // return register takes the corrected word (LINK_RD_LAT after the schedule)
  stf_lnk_mem #(
      .NBANKS (NUM_BANKS),
      .DEPTH  (ROWS_PER_BANK),
      .WORD_W (CELL_W),
      .OUT_REG(1'b0)
  ) u_link (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_en       (i_lk_en),
      .i_we       (i_lk_we),
      .i_row      (i_lk_row),
      .i_wdata    (i_lk_wdata),
      .o_rdata    (o_lk_rdata),
      .o_uncorr   (o_lk_uncorr),
      .i_inj_first(lk_inj_first),
      .i_inj_mask (inj_mask_r),
      .o_inj_hit  (mem_hit[LINK]),
      .o_evt      (o_ecc_evt[LINK])
  );

  stf_lnk_mem #(
      .NBANKS(NODE_BANKS),
      .DEPTH (NODE_ROWS),
      .WORD_W(NEXT_W)
  ) u_next (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_en       (i_nx_en),
      .i_we       (i_nx_we),
      .i_row      (i_nx_addr),
      .i_wdata    (i_nx_wdata),
      .o_rdata    (o_nx_rdata),
      .o_uncorr   (o_nx_uncorr),
      .i_inj_first(nx_inj_first),
      .i_inj_mask (inj_mask_r),
      .o_inj_hit  (mem_hit[NEXT]),
      .o_evt      (o_ecc_evt[NEXT])
  );

  // INFO banks 0 .. INFO_HALF - 1 and the rest; the event is one as for a single memory
  stf_lnk_mem #(
      .NBANKS   (INFO_HALF),
      .DEPTH    (NODE_ROWS),
      .WORD_W   (INFO_W),
      .MEM_BANKS(NODE_BANKS),
      .BANK_BASE(0)
  ) u_info_lo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_en       (i_nf_en[INFO_HALF-1:0]),
      .i_we       (i_nf_we[INFO_HALF-1:0]),
      .i_row      (i_nf_addr[INFO_HALF-1:0]),
      .i_wdata    (i_nf_wdata[INFO_HALF-1:0]),
      .o_rdata    (o_nf_rdata[INFO_HALF-1:0]),
      .o_uncorr   (o_nf_uncorr[INFO_HALF-1:0]),
      .i_inj_first(nf_inj_first[INFO_HALF-1:0]),
      .i_inj_mask (inj_mask_r),
      .o_inj_hit  (info_lo_hit),
      .o_evt      (info_lo_evt)
  );

  stf_lnk_mem #(
      .NBANKS   (NODE_BANKS - INFO_HALF),
      .DEPTH    (NODE_ROWS),
      .WORD_W   (INFO_W),
      .MEM_BANKS(NODE_BANKS),
      .BANK_BASE(INFO_HALF)
  ) u_info_hi (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_en       (i_nf_en[NODE_BANKS-1:INFO_HALF]),
      .i_we       (i_nf_we[NODE_BANKS-1:INFO_HALF]),
      .i_row      (i_nf_addr[NODE_BANKS-1:INFO_HALF]),
      .i_wdata    (i_nf_wdata[NODE_BANKS-1:INFO_HALF]),
      .o_rdata    (o_nf_rdata[NODE_BANKS-1:INFO_HALF]),
      .o_uncorr   (o_nf_uncorr[NODE_BANKS-1:INFO_HALF]),
      .i_inj_first(nf_inj_first[NODE_BANKS-1:INFO_HALF]),
      .i_inj_mask (inj_mask_r),
      .o_inj_hit  (info_hi_hit),
      .o_evt      (info_hi_evt)
  );

  assign mem_hit[INFO] = info_lo_hit || info_hi_hit;

  always_comb begin
    o_ecc_evt[INFO].corr = info_lo_evt.corr + info_hi_evt.corr;
    o_ecc_evt[INFO].uncorr = info_lo_evt.uncorr + info_hi_evt.uncorr;
    o_ecc_evt[INFO].addr =
        ((info_lo_evt.corr != '0) || (info_lo_evt.uncorr != '0)) ? info_lo_evt.addr :
        info_hi_evt.addr;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if (LINK_RD_LAT != 2 || NODE_RD_LAT != 2) begin : g_lat_check
    $error("stf_lnk: link read is stf_buf's op register and the RAM, node read RAM and decode");
  end

`ifndef SYNTHESIS
  a_inj_one_mem :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(inj_hit));
  a_inj_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_inj_done |-> $past(
      inj_pend_r
  ));
  a_info_inj_one_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(info_lo_hit && info_hi_hit));
  // Each memory flips the word of the write that disarmed the injector, and only that one
  a_inj_mem_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> mem_hit == $past(
      inj_hit
  ));
  a_inj_arm_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cfg.inj_arm |=> !i_cfg.inj_arm);
`endif

endmodule
