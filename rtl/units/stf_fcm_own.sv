// Ownership bitmap of one stf_fcm bank: a bit a row in a two-port RAM of 32-bit words,
// one read-modify-write a cycle (free or claim), and the popcount sweep in idle cycles.

module stf_fcm_own
  import stf_pkg::*;
#(
    parameter  int WORD_W  = (ROWS_PER_BANK < 32) ? ROWS_PER_BANK : 32,
    localparam int BANK_CNT_W = ROW_W + 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_build,      // free-list build: words cleared meanwhile
    output logic                  o_ready,      // every word cleared
    // Operation issued this cycle (I), at most one
    input  logic                  i_clr_valid,  // free: clear the bit
    input  logic                  i_set_valid,  // claim: set the bit
    input  logic [     ROW_W-1:0] i_row,
    // Next cycle (M): the bit as the operation found it
    output logic                  o_owned,
    // Set bits, and a new sweep mismatch
    output logic [BANK_CNT_W-1:0] o_cnt,
    output logic                  o_audit_err
);

  localparam int WORDS = ROWS_PER_BANK / WORD_W;
  localparam int WADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int BIT_W = $clog2(WORD_W);
  localparam int POP_W = $clog2(WORD_W + 1);
  localparam int CORR_W = BANK_CNT_W + 1;

  typedef logic [WADDR_W-1:0] waddr_t;
  typedef logic [WORD_W-1:0] word_t;

  // Build clear
  logic [WADDR_W:0] clr_ptr_r;
  logic build_wr;
  // I stage
  logic op_valid;
  logic sweep_rd;
  logic rd_en;
  waddr_t rd_addr;
  waddr_t op_addr;
  waddr_t scan_r;
  // M stage
  logic m_set_r;
  logic m_clr_r;
  logic m_sweep_r;
  waddr_t m_addr_r;
  logic [BIT_W-1:0] m_bit_r;
  word_t rdata;
  word_t m_word;
  word_t m_mask;
  logic m_owned;
  logic m_change;
  // W stage and the write before it: the two writes a read issued one or two cycles ago
  // has not seen
  logic w_valid_r;
  waddr_t w_addr_r;
  word_t w_data_r;
  logic w2_valid_r;
  waddr_t w2_addr_r;
  word_t w2_data_r;
  logic ram_we;
  waddr_t ram_waddr;
  word_t ram_wdata;
  // Counts and sweep
  logic [BANK_CNT_W-1:0] cnt_r;
  logic [WADDR_W:0] swept_r;  // words of this pass counted
  logic [BANK_CNT_W-1:0] acc_r;
  logic signed [CORR_W-1:0] corr_r;  // changes at M on words already counted
  logic bad_r;  // the last pass mismatched: counted once
  logic audit_err_r;
  logic [POP_W-1:0] word_pop;
  logic sweep_last;
  logic sweep_mismatch;
  logic signed [CORR_W-1:0] sweep_total;

  function automatic waddr_t word_of(input logic [ROW_W-1:0] row);
    return waddr_t'(row >> BIT_W);
  endfunction

  // ---------------------------------------------------------------------------
  // I: one read a cycle, an operation first, else the next sweep word
  // ---------------------------------------------------------------------------
  assign o_ready  = (int'(clr_ptr_r) == WORDS);
  assign build_wr = i_build && !o_ready;
  assign op_valid = i_clr_valid || i_set_valid;
  assign sweep_rd = o_ready && !op_valid;
  assign op_addr  = word_of(i_row);
  assign rd_addr  = op_valid ? op_addr : scan_r;
  assign rd_en    = op_valid || sweep_rd;

  // A bank's bitmap of 32 words or more goes on a register-file macro: cheaper than its
  // flops with their read and write muxes, though under the wrappers' flop line
  localparam int OWN_FLOP_MAX_BITS = (WORDS >= 32) ? 0 : 4096;

  stf_ram_tp #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W),
      .FLOP_MAX_BITS(OWN_FLOP_MAX_BITS)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (rd_en),
      .i_raddr(rd_addr),
      .o_rdata(rdata),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata)
  );

  // ---------------------------------------------------------------------------
  // M: the word with the newest write forwarded, bit checked, word updated
  // ---------------------------------------------------------------------------
  always_comb begin
    if (w_valid_r && (w_addr_r == m_addr_r)) m_word = w_data_r;
    else if (w2_valid_r && (w2_addr_r == m_addr_r)) m_word = w2_data_r;
    else m_word = rdata;
  end

  assign m_mask   = word_t'(1) << m_bit_r;
  assign m_owned  = (m_word & m_mask) != '0;
  assign m_change = (m_set_r && !m_owned) || (m_clr_r && m_owned);

  // Build clears take the write port before any operation exists
  assign ram_we    = build_wr || w_valid_r;
  assign ram_waddr = build_wr ? waddr_t'(clr_ptr_r) : w_addr_r;
  assign ram_wdata = build_wr ? '0 : w_data_r;

  always_comb begin
    word_pop = '0;
    for (int i = 0; i < WORD_W; i++) word_pop = word_pop + POP_W'(m_word[i]);
  end

  // Sweep pass: the last word's count, plus the changes on words counted before it
  assign sweep_last = m_sweep_r && (int'(m_addr_r) == WORDS - 1);
  assign sweep_total = $signed(
      {1'b0, ((m_addr_r == '0) ? '0 : acc_r) + BANK_CNT_W'(word_pop)}
  ) + ((m_addr_r == '0) ? '0 : corr_r);
  assign sweep_mismatch = sweep_last && (sweep_total != $signed({1'b0, cnt_r}));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clr_ptr_r <= '0;
      scan_r <= '0;
      m_set_r <= 1'b0;
      m_clr_r <= 1'b0;
      m_sweep_r <= 1'b0;
      m_addr_r <= '0;
      m_bit_r <= '0;
      w_valid_r <= 1'b0;
      w_addr_r <= '0;
      w_data_r <= '0;
      w2_valid_r <= 1'b0;
      w2_addr_r <= '0;
      w2_data_r <= '0;
      cnt_r <= '0;
      swept_r <= '0;
      acc_r <= '0;
      corr_r <= '0;
      bad_r <= 1'b0;
      audit_err_r <= 1'b0;
    end else begin
      if (build_wr) clr_ptr_r <= clr_ptr_r + 1'b1;
      m_set_r <= i_set_valid;
      m_clr_r <= i_clr_valid;
      m_sweep_r <= sweep_rd;
      m_addr_r <= rd_addr;
      m_bit_r <= i_row[BIT_W-1:0];
      if (sweep_rd) scan_r <= (int'(scan_r) == WORDS - 1) ? '0 : scan_r + 1'b1;
      w_valid_r <= m_change;
      w_addr_r <= m_addr_r;
      w_data_r <= m_set_r ? (m_word | m_mask) : (m_word & ~m_mask);
      w2_valid_r <= w_valid_r;
      w2_addr_r <= w_addr_r;
      w2_data_r <= w_data_r;
      if (m_change) cnt_r <= m_set_r ? cnt_r + 1'b1 : cnt_r - 1'b1;
      // Sweep: the words are counted in order, each as it stands at its M
      if (m_sweep_r) begin
        if (sweep_last) begin
          swept_r <= '0;
        end else begin
          swept_r <= (WADDR_W + 1)'(m_addr_r) + 1'b1;
          acc_r <= ((m_addr_r == '0) ? '0 : acc_r) + BANK_CNT_W'(word_pop);
          corr_r <= (m_addr_r == '0) ? '0 : corr_r;
        end
      end else if (m_change && ((WADDR_W + 1)'(m_addr_r) < swept_r)) begin
        corr_r <= m_set_r ? corr_r + 1'b1 : corr_r - 1'b1;
      end
      audit_err_r <= sweep_mismatch && !bad_r;
      if (sweep_last) bad_r <= sweep_mismatch;
    end
  end

  assign o_owned = m_owned;
  assign o_cnt = cnt_r;
  assign o_audit_err = audit_err_r;

`ifndef SYNTHESIS
  a_one_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_clr_valid && i_set_valid));
  a_no_op_before_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) op_valid |-> o_ready);
  a_no_write_in_build_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(build_wr && w_valid_r));
  // A sweep pass starts at word 0, one word after the other
  a_sweep_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    m_sweep_r |-> (WADDR_W + 1)'(m_addr_r) == swept_r);
  a_cnt_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(cnt_r) <= ROWS_PER_BANK);
`endif

endmodule
