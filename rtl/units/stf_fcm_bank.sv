// Free list of one bank for stf_fcm: a free-pointer RAM used as a stack (SECDED words)
// behind a flop FIFO cache, and two claimed allocation candidates taken from its head.

module stf_fcm_bank
  import stf_pkg::*;
#(
    parameter int CACHE_DEPTH = 16,  // power of two
    parameter int SPILL_TH = 8,  // spill one entry a cycle above this level
    parameter int FILL_TH = 6,  // fill one entry a cycle below this level
    parameter int PUSH_PORTS = 1,
    localparam int CACHE_CNT_W = $clog2(CACHE_DEPTH + 1),
    localparam int ADD_W = $clog2(PUSH_PORTS + 1),
    parameter int CAND_DEPTH = 4,
    parameter int CAND_LOW = 3,
    localparam int CAND_CNT_W = $clog2(CAND_DEPTH + 2)
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // Build after reset: one row a cycle, to the RAM or (the last rows) to the cache
    input  logic                             i_build_ram,
    input  logic                             i_build_cache,
    input  logic [     ROW_W-1:0]            i_build_row,
    // Frees that passed the ownership check, one per free port
    input  logic [PUSH_PORTS-1:0]            i_push_valid,
    input  logic [PUSH_PORTS-1:0][ROW_W-1:0] i_push_row,
    // Allocation candidate: the older of the two claimed
    output logic                             o_cand_valid,
    output logic [     ROW_W-1:0]            o_cand_row,
    input  logic                             i_take,
    // Claim: the cache head goes to the ownership bitmap (I) when the bank's bitmap slot
    // is free, and becomes a candidate unless its bit was already set (M)
    input  logic                             i_claim_grant,
    output logic                             o_claim_want,
    output logic                             o_claim_low,     // few candidates next cycle
    output logic                             o_claim,
    output logic [     ROW_W-1:0]            o_claim_row,
    input  logic                             i_claim_owned,
    output logic                             o_dbl_alloc,
    output logic [     ROW_W-1:0]            o_dbl_row,
    // Rows claimed and not taken: the candidates and the claim in M
    output logic [CAND_DEPTH-1:0]            o_held_cand_valid,
    output logic [CAND_DEPTH-1:0][ROW_W-1:0] o_held_cand_row,
    output logic                             o_held_claim_valid,
    output logic [     ROW_W-1:0]            o_held_claim_row,
    // Error injection into this cycle's RAM write
    output logic                             o_ram_wr,
    input  logic                             i_inj_en,
    input  logic [SECDED_MAX-1:0]            i_inj_mask,
    // Status
    output logic [ CACHE_CNT_W:0]            o_level_nxt,    // cache level bound, next cycle
    output cnt_t                             o_free_cnt,
    output logic                             o_corr,
    output logic                             o_uncorr,
    output logic [     ROW_W-1:0]            o_err_addr
);

  localparam int CHK_W = secded_check_bits(ROW_W);
  localparam int CODE_W = ROW_W + CHK_W;
  localparam int CPTR_W = $clog2(CACHE_DEPTH);
  localparam int RAM_CNT_W = ROW_W + 1;

  // Cache FIFO
  logic [ROW_W-1:0] cache_r[CACHE_DEPTH];
  logic [CPTR_W-1:0] head_r;
  logic [CPTR_W-1:0] tail_r;
  logic [CACHE_CNT_W-1:0] cnt_r;
  // Candidates (entry 0 is the older) and the claim in M
  logic [CAND_DEPTH-1:0] cand_valid_r;
  logic [CAND_DEPTH-1:0][ROW_W-1:0] cand_row_r;
  logic [CAND_DEPTH-1:0] cand_valid_nxt;
  logic [CAND_DEPTH-1:0][ROW_W-1:0] cand_row_nxt;
  logic claim_m_r;
  logic [ROW_W-1:0] claim_row_m_r;
  logic claim_ok;
  logic [CAND_CNT_W-1:0] cand_used;
  // Spill register: the RAM write of the next cycle
  logic spill_valid_r;
  logic [ROW_W-1:0] spill_row_r;
  // RAM stack and fill pipeline
  logic [RAM_CNT_W-1:0] ram_cnt_r;
  logic rd_pend_r;
  logic [ROW_W-1:0] rd_addr_r;
  logic fill_valid_r;
  logic fill_corr_r;
  logic fill_uncorr_r;
  logic [ROW_W-1:0] fill_row_r;
  logic [ROW_W-1:0] fill_addr_r;
  cnt_t free_cnt_r;

  logic [ROW_W-1:0] head_row;
  logic [ROW_W-1:0] head_row_second;
  logic load;
  logic spill;
  logic [ADD_W-1:0] npush;
  logic [PUSH_PORTS-1:0][CPTR_W-1:0] push_pos;
  logic extra_valid;
  logic [ROW_W-1:0] extra_row;
  logic [CPTR_W-1:0] extra_pos;
  logic ram_wr;
  logic fill_issue;
  logic [ROW_W-1:0] ram_addr;
  logic [ROW_W-1:0] wr_row;
  logic [CODE_W-1:0] wr_code;
  logic [CODE_W-1:0] ram_wdata;
  logic [CODE_W-1:0] ram_rdata;
  logic [ROW_W-1:0] dec_row;
  logic dec_corr;
  logic dec_uncorr;
  logic discard;
  logic [CACHE_CNT_W+1:0] fill_level;
  logic [CACHE_CNT_W:0] cnt_grow;

  // ---------------------------------------------------------------------------
  // Cache reads: a claim takes the head, a spill the entry after it. A claim is issued
  // while the candidates, the claim in M and this cycle's take leave an entry free, so
  // the bank gives a cell a cycle.
  // ---------------------------------------------------------------------------
  assign head_row = cache_r[head_r];
  assign head_row_second = cache_r[head_r+CPTR_W'(1)];
  assign cand_used = CAND_CNT_W'($countones(cand_valid_r)) + CAND_CNT_W'(claim_m_r) -
      CAND_CNT_W'(i_take);
  assign o_claim_want = (cnt_r != '0) && (int'(cand_used) < CAND_DEPTH);
  assign load = o_claim_want && i_claim_grant;
  // Next cycle's candidates and claim at or below CAND_LOW: the bank's bitmap slot is
  // kept for claims until the candidates recover
  assign o_claim_low = (cnt_r != '0) &&
      (int'($countones(cand_valid_nxt)) + int'(load) <= CAND_LOW);
  // A row already owned (a duplicate made by a corrupted word) never becomes a candidate
  assign claim_ok = claim_m_r && !i_claim_owned;
  assign spill = (int'(cnt_r) > SPILL_TH);

  // Candidates shift down on a take; a claim that finds its bit clear joins behind them
  always_comb begin
    logic placed;
    cand_valid_nxt = cand_valid_r;
    cand_row_nxt   = cand_row_r;
    if (i_take) begin
      cand_valid_nxt = cand_valid_r >> 1;
      for (int e = 0; e < CAND_DEPTH - 1; e++) cand_row_nxt[e] = cand_row_r[e+1];
    end
    placed = 1'b0;
    for (int e = 0; e < CAND_DEPTH; e++) begin
      if (claim_ok && !placed && !cand_valid_nxt[e]) begin
        cand_valid_nxt[e] = 1'b1;
        cand_row_nxt[e] = claim_row_m_r;
        placed = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cache writes: checked frees packed from the tail, then a fill or build row
  // ---------------------------------------------------------------------------
  always_comb begin
    logic [ADD_W-1:0] count;
    count = '0;
    for (int k = 0; k < PUSH_PORTS; k++) begin
      push_pos[k] = tail_r + CPTR_W'(count);
      count = count + ADD_W'(i_push_valid[k]);
    end
    npush = count;
  end

  assign discard = fill_valid_r && fill_uncorr_r;  // uncorrectable word: the pointer leaks
  assign extra_valid = i_build_cache || (fill_valid_r && !fill_uncorr_r);
  assign extra_row = i_build_cache ? i_build_row : fill_row_r;
  assign extra_pos = tail_r + CPTR_W'(npush);

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < PUSH_PORTS; k++) begin
      if (i_push_valid[k]) cache_r[push_pos[k]] <= i_push_row[k];
    end
    if (extra_valid) cache_r[extra_pos] <= extra_row;
  end

  // ---------------------------------------------------------------------------
  // RAM: one operation a cycle; a spill write wins over a fill read
  // ---------------------------------------------------------------------------
  assign ram_wr = spill_valid_r || i_build_ram;
  assign wr_row = i_build_ram ? i_build_row : spill_row_r;
  // Frees in flight are not counted: they may land after the entries the candidate needs
  assign fill_level = (CACHE_CNT_W + 2)'(cnt_r) + (CACHE_CNT_W + 2)'(rd_pend_r) +
      (CACHE_CNT_W + 2)'(fill_valid_r);
  assign fill_issue = !ram_wr && !i_build_cache && (ram_cnt_r != '0) &&
      (int'(fill_level) < FILL_TH);
  assign ram_addr = ram_wr ? ram_cnt_r[ROW_W-1:0] : ROW_W'(ram_cnt_r - RAM_CNT_W'(1));

  stf_secded_enc #(
      .DATA_W(ROW_W)
  ) u_enc (
      .i_data(wr_row),
      .o_code(wr_code)
  );

  assign ram_wdata = wr_code ^ (i_inj_en ? CODE_W'(i_inj_mask) : '0);

  stf_ram_sp #(
      .DEPTH(ROWS_PER_BANK),
      .WIDTH(CODE_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_wr || fill_issue),
      .i_we   (ram_wr),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  stf_secded_dec #(
      .DATA_W(ROW_W)
  ) u_dec (
      .i_code  (ram_rdata),
      .o_data  (dec_row),
      .o_corr  (dec_corr),
      .o_uncorr(dec_uncorr)
  );

  // ---------------------------------------------------------------------------
  // Control state
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      tail_r <= '0;
      cnt_r <= '0;
      cand_valid_r <= '0;
      cand_row_r <= '0;
      claim_m_r <= 1'b0;
      claim_row_m_r <= '0;
      spill_valid_r <= 1'b0;
      spill_row_r <= '0;
      ram_cnt_r <= '0;
      rd_pend_r <= 1'b0;
      rd_addr_r <= '0;
      fill_valid_r <= 1'b0;
      fill_corr_r <= 1'b0;
      fill_uncorr_r <= 1'b0;
      fill_row_r <= '0;
      fill_addr_r <= '0;
      free_cnt_r <= '0;
    end else begin
      head_r <= head_r + CPTR_W'(load) + CPTR_W'(spill);
      tail_r <= tail_r + CPTR_W'(npush) + CPTR_W'(extra_valid);
      cnt_r <= cnt_r + CACHE_CNT_W'(npush) + CACHE_CNT_W'(extra_valid) -
          CACHE_CNT_W'(load) - CACHE_CNT_W'(spill);
      cand_valid_r <= cand_valid_nxt;
      cand_row_r <= cand_row_nxt;
      claim_m_r <= load;
      if (load) claim_row_m_r <= head_row;
      spill_valid_r <= spill;
      spill_row_r <= load ? head_row_second : head_row;
      ram_cnt_r <= ram_cnt_r + RAM_CNT_W'(ram_wr) - RAM_CNT_W'(fill_issue);
      rd_pend_r <= fill_issue;
      if (fill_issue) rd_addr_r <= ram_addr;
      fill_valid_r <= rd_pend_r;
      fill_corr_r <= rd_pend_r && dec_corr;
      fill_uncorr_r <= rd_pend_r && dec_uncorr;
      fill_row_r <= dec_row;
      fill_addr_r <= rd_addr_r;
      free_cnt_r <= free_cnt_r + cnt_t'(npush) + cnt_t'(i_build_ram || i_build_cache) -
          cnt_t'(i_take) - cnt_t'(discard) - cnt_t'(o_dbl_alloc);
    end
  end

  // Cache level once the fills in flight land, loads not counted. Fills stop at FILL_TH,
  // so max(level, FILL_TH) plus the frees in flight bounds the cache.
  assign cnt_grow = (CACHE_CNT_W + 1)'(cnt_r) + (CACHE_CNT_W + 1)'(npush) +
      (CACHE_CNT_W + 1)'(extra_valid) - (CACHE_CNT_W + 1)'(spill);
  assign o_level_nxt = cnt_grow + (CACHE_CNT_W + 1)'(fill_issue) + (CACHE_CNT_W + 1)'(rd_pend_r);

  assign o_cand_valid = cand_valid_r[0];
  assign o_cand_row = cand_row_r[0];
  assign o_claim = load;
  assign o_claim_row = head_row;
  assign o_dbl_alloc = claim_m_r && i_claim_owned;
  assign o_dbl_row = claim_row_m_r;
  assign o_held_cand_valid = cand_valid_r;
  assign o_held_cand_row = cand_row_r;
  assign o_held_claim_valid = claim_m_r;
  assign o_held_claim_row = claim_row_m_r;
  assign o_ram_wr = ram_wr;
  assign o_free_cnt = free_cnt_r;
  assign o_corr = fill_valid_r && fill_corr_r;
  assign o_uncorr = fill_valid_r && fill_uncorr_r;
  assign o_err_addr = fill_addr_r;

`ifndef SYNTHESIS
  a_cache_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(cnt_r) <= CACHE_DEPTH);
  a_cache_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(cnt_r) + int'(npush) + int'(extra_valid) <= CACHE_DEPTH + int'(load) + int'(spill));
  a_ram_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(ram_cnt_r) <= ROWS_PER_BANK && !(ram_wr && int'(ram_cnt_r) == ROWS_PER_BANK));
  a_ram_one_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ram_wr && fill_issue));
  a_take_cand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> cand_valid_r[0]);
  a_cand_compact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((cand_valid_r + 1'b1) & cand_valid_r) == '0);
  a_cand_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    claim_ok |-> !(cand_valid_r[CAND_DEPTH-1] && !i_take));
  a_free_cnt_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(free_cnt_r) <= ROWS_PER_BANK);
  // Every cell counted free is in exactly one place of this bank's list
  a_free_cnt_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(free_cnt_r) == int'(cnt_r) + int'(ram_cnt_r) + $countones(cand_valid_r) + int'(claim_m_r) +
        int'(spill_valid_r) + int'(rd_pend_r) + int'(fill_valid_r));
`endif

endmodule
