// One SECDED-protected banked memory of stf_lnk, or banks BANK_BASE.. of one: NBANKS
// single-port RAMs, encode on write (with the error injector), decode on read (registered
// when OUT_REG), per-cycle error event. A layout block of its own.

module stf_lnk_mem
  import stf_pkg::*;
#(
    parameter int NBANKS = 8,
    parameter int DEPTH = 2048,
    parameter int WORD_W = 14,
    parameter int MEM_BANKS = NBANKS,  // banks of the whole memory (event address)
    parameter int BANK_BASE = 0,  // number of bank 0 in the event address
    parameter bit OUT_REG = 1'b1,  // decode register on o_rdata; else the decoder's output
    localparam int RAM_ROW_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int RAM_BANK_W = (MEM_BANKS > 1) ? $clog2(MEM_BANKS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [NBANKS-1:0] i_en,
    input logic [NBANKS-1:0] i_we,
    input logic [NBANKS-1:0][RAM_ROW_W-1:0] i_row,
    input logic [NBANKS-1:0][WORD_W-1:0] i_wdata,
    output logic [NBANKS-1:0][WORD_W-1:0] o_rdata,  // corrected, 1 + OUT_REG after the op
    output logic [NBANKS-1:0] o_uncorr,  // with o_rdata
    // Error injector: flip i_inj_mask in the code word of a bank written with its
    // i_inj_first (armed, no lower bank of the whole memory written: from stf_lnk)
    input logic [NBANKS-1:0] i_inj_first,
    input logic [SECDED_MAX-1:0] i_inj_mask,
    output logic o_inj_hit,  // registered: the cycle after the injected write
    // Errors found by the reads of 2 cycles ago, registered (3 cycles after the op)
    output ecc_evt_t o_evt
);

  localparam int CHK_W = secded_check_bits(WORD_W);
  localparam int CODE_W = WORD_W + CHK_W;
  localparam int CNT_FIELD_W = 4;  // ecc_evt_t corr / uncorr
  localparam int ADDR_W = RAM_ROW_W + RAM_BANK_W;

  logic     [NBANKS-1:0]                inj_sel;
  logic                                 inj_hit_r;
  logic     [NBANKS-1:0][   CODE_W-1:0] ram_wdata;
  logic     [NBANKS-1:0][   CODE_W-1:0] ram_rdata;
  logic     [NBANKS-1:0][   WORD_W-1:0] dec_data;
  logic     [NBANKS-1:0]                dec_corr;
  logic     [NBANKS-1:0]                dec_uncorr;
  logic     [NBANKS-1:0]                rd_s1_r;  // bank read last cycle: RAM output valid
  logic     [NBANKS-1:0][RAM_ROW_W-1:0] row_s1_r;  // no enable: used only under rd_s1_r
  logic     [NBANKS-1:0][RAM_ROW_W-1:0] row_s2_r;
  logic     [NBANKS-1:0]                corr_r;
  logic     [NBANKS-1:0]                uncorr_r;
  ecc_evt_t                             evt_r;

  // The mask waits only on i_inj_first, not on the bank's own write (an unwritten bank's
  // write data is unused), so the XOR stays the last gate after the encoder
  assign inj_sel   = i_inj_first & i_en & i_we;
  assign o_inj_hit = inj_hit_r;  // from a flop: no input-to-output path

  for (genvar b = 0; b < NBANKS; b++) begin : g_bank
    logic [CODE_W-1:0] code;

    stf_secded_enc #(
        .DATA_W(WORD_W)
    ) u_enc (
        .i_data(i_wdata[b]),
        .o_code(code)
    );

    assign ram_wdata[b] = code ^ (CODE_W'(i_inj_mask) & {CODE_W{i_inj_first[b]}});

    stf_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(CODE_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (i_en[b]),
        .i_we   (i_we[b]),
        .i_addr (i_row[b]),
        .i_wdata(ram_wdata[b]),
        .o_rdata(ram_rdata[b])
    );

    stf_secded_dec #(
        .DATA_W(WORD_W)
    ) u_dec (
        .i_code  (ram_rdata[b]),
        .o_data  (dec_data[b]),
        .o_corr  (dec_corr[b]),
        .o_uncorr(dec_uncorr[b])
    );
  end

  // Error flags of the read, registered for the event
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_s1_r  <= '0;
      corr_r   <= '0;
      uncorr_r <= '0;
    end else begin
      rd_s1_r  <= i_en & ~i_we;
      corr_r   <= rd_s1_r & dec_corr;
      uncorr_r <= rd_s1_r & dec_uncorr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_hit_r <= 1'b0;
    end else begin
      inj_hit_r <= |inj_sel;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NBANKS; b++) begin
      row_s1_r[b] <= i_row[b];
      if (rd_s1_r[b]) row_s2_r[b] <= row_s1_r[b];
    end
  end

  // Read data: the decode register holds it until the bank's next read, its flag pulses
  // with the read; without it the RAM's output is decoded to the port
  if (OUT_REG) begin : g_out_reg
    logic [NBANKS-1:0][WORD_W-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      for (int b = 0; b < NBANKS; b++) begin
        if (rd_s1_r[b]) rdata_r[b] <= dec_data[b];
      end
    end

    assign o_rdata  = rdata_r;
    assign o_uncorr = uncorr_r;
  end else begin : g_out_dec
    assign o_rdata  = dec_data;
    assign o_uncorr = rd_s1_r & dec_uncorr;
  end

  // Error event: counts over the banks and the lowest-bank error's word address
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_r <= '0;
    end else begin
      logic [CNT_FIELD_W-1:0] n_corr;
      logic [CNT_FIELD_W-1:0] n_uncorr;
      logic found;
      logic [ADDR_W-1:0] addr;
      n_corr = '0;
      n_uncorr = '0;
      found = 1'b0;
      addr = '0;
      for (int b = 0; b < NBANKS; b++) begin
        n_corr   = n_corr + CNT_FIELD_W'(corr_r[b]);
        n_uncorr = n_uncorr + CNT_FIELD_W'(uncorr_r[b]);
        if ((corr_r[b] || uncorr_r[b]) && !found) begin
          addr  = {row_s2_r[b], RAM_BANK_W'(BANK_BASE + b)};
          found = 1'b1;
        end
      end
      evt_r.corr   <= n_corr;
      evt_r.uncorr <= n_uncorr;
      evt_r.addr   <= NODE_W'(addr);
    end
  end

  assign o_evt = evt_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if (MEM_BANKS > (1 << CNT_FIELD_W) - 1 || BANK_BASE + NBANKS > MEM_BANKS) begin : g_cnt_check
    $error("stf_lnk_mem: error counts do not fit ecc_evt_t, or banks past MEM_BANKS");
  end
  if (ADDR_W > NODE_W || CODE_W < SECDED_MAX) begin : g_width_check
    $error("stf_lnk_mem: word address or injection mask does not fit");
  end

`ifndef SYNTHESIS
  a_inj_one_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(inj_sel));
  a_inj_on_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (inj_sel & ~(i_en & i_we)) == '0);
  a_flags_with_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> ((corr_r | uncorr_r) & ~$past(
      rd_s1_r
  )) == '0);
  a_corr_xor_uncorr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (corr_r & uncorr_r) == '0);
`endif

endmodule
