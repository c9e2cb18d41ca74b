// Property harness of stf_fcm for SymbiYosys and Verilator: legal free sources and pops
// built from free inputs, a shadow of the cells held outside the unit, and the checks.

module stf_fcm_fv
  import stf_pkg::*;
#(
    parameter bit FREE_UNIT_CELLS = 1'b0  // 1: sources may also free the unit's own cells
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  cell_ptr_t                 i_sym,       // symbolic cell, taken during reset
    input  logic      [NUM_PIPES-1:0] i_pop_req,
    input  logic      [NUM_PIPES-1:0] i_hold,
    input  logic      [NUM_PIPES-1:0] i_rd_req,
    input  cell_ptr_t [NUM_PIPES-1:0] i_rd_ptr,
    input  logic      [NUM_PIPES-1:0] i_ing_req,
    input  cell_ptr_t [NUM_PIPES-1:0] i_ing_ptr,
    input  logic      [NUM_PIPES-1:0] i_mcr_req,
    input  cell_ptr_t [NUM_PIPES-1:0] i_mcr_ptr,
    input  logic      [NUM_BANKS-1:0] i_rq_busy,
    output logic      [NUM_CELLS-1:0] o_held      // shadow, for the simulation driver
);

  localparam int SLOTS = 2 * NUM_PIPES;  // free slots, in the unit's order
  localparam int SLOT_CNT_W = $clog2(SLOTS + 1);

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  cfg_t cfg;
  logic init_done;
  logic [NUM_PIPES-1:0] pa_head_valid;
  cell_ptr_t [NUM_PIPES-1:0] pa_head;
  logic [NUM_PIPES-1:0] pa_next_valid;
  cell_ptr_t [NUM_PIPES-1:0] pa_next;
  logic [NUM_PIPES-1:0] pop;
  logic [NUM_PIPES-1:0] rd_valid;
  logic [NUM_PIPES-1:0] rd_ready;
  logic [NUM_PIPES-1:0] ing_valid;
  logic [NUM_PIPES-1:0] ing_ready;
  logic [NUM_PIPES-1:0] mcr_valid;
  logic [NUM_PIPES-1:0] mcr_ready;
  cell_ptr_t [NUM_PIPES-1:0] rd_ptr;
  cell_ptr_t [NUM_PIPES-1:0] ing_ptr;
  cell_ptr_t [NUM_PIPES-1:0] mcr_ptr;
  cnt_t [NUM_PIPES-1:0] held_zero;
  cnt_t held_cnt_r;
  fcm_evt_t evt;
  ecc_evt_t ecc_evt;
  logic leak_valid;
  cnt_t leak_cells;
  cnt_t leaked_r;  // LEAKED as stf_adm keeps it

  assign cfg = '0;  // no error injection
  assign held_zero = '0;

  stf_fcm u_fcm (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (cfg),
      .o_init_done     (init_done),
      .o_pa_head_valid (pa_head_valid),
      .o_pa_head       (pa_head),
      .o_pa_next_valid (pa_next_valid),
      .o_pa_next       (pa_next),
      .i_pa_pop        (pop),
      .i_pa_hold       (i_hold),
      .i_rd_free_valid (rd_valid),
      .i_rd_free       (rd_ptr),
      .o_rd_free_ready (rd_ready),
      .i_ing_free_valid(ing_valid),
      .i_ing_free      (ing_ptr),
      .o_ing_free_ready(ing_ready),
      .i_mcr_free_valid(mcr_valid),
      .i_mcr_free      (mcr_ptr),
      .o_mcr_free_ready(mcr_ready),
      .i_rq_busy       (i_rq_busy),
      .i_held_ing      (held_zero),
      .i_held_qm       (held_cnt_r),
      .i_held_rd       (held_zero),
      .i_held_mcr      ('0),
      .i_leaked        (leaked_r),
      .o_evt           (evt),
      .o_ecc_evt       (ecc_evt),
      .o_leak_valid    (leak_valid),
      .o_leak_cells    (leak_cells)
  );

`ifdef STF_FV_BANK_SPILL_TH
  // Stack build: the banks' spill and fill levels (stf_fcm_bank parameters) set low, so
  // that a bank of a few rows spills to its RAM stack and fills back (two banks)
  defparam u_fcm.g_bank[0].u_bank.SPILL_TH = `STF_FV_BANK_SPILL_TH;
  defparam u_fcm.g_bank[1].u_bank.SPILL_TH = `STF_FV_BANK_SPILL_TH;
  defparam u_fcm.g_bank[0].u_bank.FILL_TH = `STF_FV_BANK_FILL_TH;
  defparam u_fcm.g_bank[1].u_bank.FILL_TH = `STF_FV_BANK_FILL_TH;
`endif

  // ---------------------------------------------------------------------------
  // Neighbours. stf_ing pops only a valid head while holding. A source holds a free the
  // unit is not ready for (ready depends on the other slots' frees). Unless
  // FREE_UNIT_CELLS, no source starts a free of a cell the unit itself holds: one in a
  // pre-allocation FIFO, a bank's claimed candidate, or a claim in M (the bitmap marks
  // them allocated; the unit refuses such a free at S1).
  // ---------------------------------------------------------------------------
  function automatic logic unit_owned(input cell_ptr_t ptr);
    logic hit;
    hit = 1'b0;
    for (int q = 0; q < NUM_PIPES; q++) begin
      if (pa_head_valid[q] && (pa_head[q] == ptr)) hit = 1'b1;
      if (pa_next_valid[q] && (pa_next[q] == ptr)) hit = 1'b1;
    end
    for (int e = 0; e < 4; e++) begin
      if (u_fcm.held_cand_valid[ptr.bank][e] && (u_fcm.held_cand_row[ptr.bank][e] == ptr.row)) begin
        hit = 1'b1;
      end
    end
    if (u_fcm.held_claim_valid[ptr.bank] && (u_fcm.held_claim_row[ptr.bank] == ptr.row)) begin
      hit = 1'b1;
    end
    return hit && !FREE_UNIT_CELLS;
  endfunction

  // A source holds a free the unit did not take; a new one starts from a free input
  logic [NUM_PIPES-1:0] rd_hold_r;
  logic [NUM_PIPES-1:0] ing_hold_r;
  logic [NUM_PIPES-1:0] mcr_hold_r;
  cell_ptr_t [NUM_PIPES-1:0] rd_hold_ptr_r;
  cell_ptr_t [NUM_PIPES-1:0] ing_hold_ptr_r;
  cell_ptr_t [NUM_PIPES-1:0] mcr_hold_ptr_r;

  always_comb begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      pop[p]       = i_pop_req[p] && pa_head_valid[p] && i_hold[p];
      rd_valid[p]  = rd_hold_r[p] || (i_rd_req[p] && !unit_owned(i_rd_ptr[p]));
      rd_ptr[p]    = rd_hold_r[p] ? rd_hold_ptr_r[p] : i_rd_ptr[p];
      ing_valid[p] = ing_hold_r[p] || (i_ing_req[p] && !unit_owned(i_ing_ptr[p]));
      ing_ptr[p]   = ing_hold_r[p] ? ing_hold_ptr_r[p] : i_ing_ptr[p];
      mcr_valid[p] = mcr_hold_r[p] || (i_mcr_req[p] && !unit_owned(i_mcr_ptr[p]));
      mcr_ptr[p]   = mcr_hold_r[p] ? mcr_hold_ptr_r[p] : i_mcr_ptr[p];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_hold_r <= '0;
      ing_hold_r <= '0;
      mcr_hold_r <= '0;
      rd_hold_ptr_r <= '0;
      ing_hold_ptr_r <= '0;
      mcr_hold_ptr_r <= '0;
    end else begin
      rd_hold_r <= rd_valid & ~rd_ready;
      ing_hold_r <= ing_valid & ~ing_ready;
      mcr_hold_r <= mcr_valid & ~mcr_ready;
      rd_hold_ptr_r <= rd_ptr;
      ing_hold_ptr_r <= ing_ptr;
      mcr_hold_ptr_r <= mcr_ptr;
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow: cells popped and not yet freed; each free classified as the interface
  // specification asks (accepted once if held, else refused and counted)
  // ---------------------------------------------------------------------------
  cell_ptr_t sym_r;
  logic [NUM_CELLS-1:0] held_r;
  logic [NUM_CELLS-1:0] held_nxt;
  logic [SLOTS-1:0] hs;
  cell_ptr_t [SLOTS-1:0] hs_ptr;
  logic [SLOTS-1:0] ok;
  logic [SLOTS-1:0] refused;
  logic [SLOT_CNT_W-1:0] n_ok;
  logic [SLOT_CNT_W-1:0] n_pop;
  logic any_refused;
  logic [SLOT_CNT_W-1:0] n_refused;
  cell_ptr_t first_refused;

  always_comb begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      hs[p] = rd_valid[p] && rd_ready[p];
      hs_ptr[p] = rd_ptr[p];
      hs[NUM_PIPES+p] = (ing_valid[p] && ing_ready[p]) || (mcr_valid[p] && mcr_ready[p]);
      hs_ptr[NUM_PIPES+p] = ing_valid[p] ? ing_ptr[p] : mcr_ptr[p];
    end
    held_nxt = held_r;
    n_ok = '0;
    any_refused = 1'b0;
    n_refused = '0;
    first_refused = '0;
    for (int k = 0; k < SLOTS; k++) begin
      ok[k] = hs[k] && held_nxt[hs_ptr[k]];  // an earlier slot's free of it clears it
      refused[k] = hs[k] && !ok[k];
      if (ok[k]) held_nxt[hs_ptr[k]] = 1'b0;
      n_ok = n_ok + SLOT_CNT_W'(ok[k]);
      if (refused[k] && !any_refused) first_refused = hs_ptr[k];
      any_refused = any_refused || refused[k];
      n_refused = n_refused + SLOT_CNT_W'(refused[k]);
    end
    n_pop = '0;
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (pop[p]) held_nxt[pa_head[p]] = 1'b1;
      n_pop = n_pop + SLOT_CNT_W'(pop[p]);
    end
  end

  // Pre-allocated heads that left without a pop went back to the free path
  logic [NUM_PIPES-1:0] prev_head_valid_r;
  cell_ptr_t [NUM_PIPES-1:0] prev_head_r;
  logic [NUM_PIPES-1:0] prev_pop_r;
  logic [SLOT_CNT_W-1:0] n_ret;
  logic [SLOT_CNT_W-1:0] n_pa;

  always_comb begin
    n_ret = '0;
    n_pa  = '0;
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (prev_head_valid_r[p] && !prev_pop_r[p] &&
          (!pa_head_valid[p] || (pa_head[p] != prev_head_r[p]))) begin
        n_ret = n_ret + SLOT_CNT_W'(1);
      end
      n_pa = n_pa + SLOT_CNT_W'(pa_head_valid[p]) + SLOT_CNT_W'(pa_next_valid[p]);
    end
  end

  // Frees in flight: taken in the last three cycles, not yet in the free count
  logic [SLOT_CNT_W-1:0] n_ok_r;
  logic [SLOT_CNT_W:0] flight_a;
  logic [SLOT_CNT_W:0] flight_b_r;
  logic [SLOT_CNT_W:0] flight_c_r;
  // Refusal record expected three cycles after the handshake
  logic [SLOT_CNT_W-1:0] refused_1_r;  // refusals of a handshake cycle, delayed
  logic [SLOT_CNT_W-1:0] refused_2_r;
  logic [SLOT_CNT_W-1:0] refused_3_r;
  cell_ptr_t refused_ptr_1_r;
  cell_ptr_t refused_ptr_2_r;
  cell_ptr_t refused_ptr_3_r;

  assign flight_a = (SLOT_CNT_W + 1)'(n_ok_r) + (SLOT_CNT_W + 1)'(n_ret);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) leaked_r <= '0;
    else if (leak_valid) leaked_r <= leaked_r + leak_cells;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sym_r <= i_sym;
      held_r <= '0;
      held_cnt_r <= '0;
      prev_head_valid_r <= '0;
      prev_head_r <= '0;
      prev_pop_r <= '0;
      n_ok_r <= '0;
      flight_b_r <= '0;
      flight_c_r <= '0;
      refused_1_r <= '0;
      refused_2_r <= '0;
      refused_3_r <= '0;
      refused_ptr_1_r <= '0;
      refused_ptr_2_r <= '0;
      refused_ptr_3_r <= '0;
    end else begin
      held_r <= held_nxt;
      held_cnt_r <= held_cnt_r + cnt_t'(n_pop) - cnt_t'(n_ok);
      prev_head_valid_r <= pa_head_valid;
      prev_head_r <= pa_head;
      prev_pop_r <= pop;
      n_ok_r <= n_ok;
      flight_b_r <= flight_a;
      flight_c_r <= flight_b_r;
      refused_1_r <= n_refused;
      refused_2_r <= refused_1_r;
      refused_3_r <= refused_2_r;
      refused_ptr_1_r <= first_refused;
      refused_ptr_2_r <= refused_ptr_1_r;
      refused_ptr_3_r <= refused_ptr_2_r;
    end
  end

  assign o_held = held_r;

  // ---------------------------------------------------------------------------
  // Properties: one boolean each, for Yosys and Verilator alike
  // ---------------------------------------------------------------------------
  logic sym_out_held;
  logic [NUM_PIPES*2-1:0] sym_in_pa;
  int pa_sym_hits;

  always_comb begin
    pa_sym_hits = 0;
    for (int p = 0; p < NUM_PIPES; p++) begin
      sym_in_pa[2*p]   = pa_head_valid[p] && (pa_head[p] == sym_r);
      sym_in_pa[2*p+1] = pa_next_valid[p] && (pa_next[p] == sym_r);
      pa_sym_hits = pa_sym_hits + int'(sym_in_pa[2*p]) + int'(sym_in_pa[2*p+1]);
    end
  end
  assign sym_out_held = (sym_in_pa != '0) && held_r[sym_r];

  // The symbolic cell is never pre-allocated while a neighbour holds it
  p_fl_no_handout_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !sym_out_held);
  // ... nor sits in two pre-allocation entries at once
  p_fl_handout_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pa_sym_hits <= 1);
  // Refusal record: a free of a held cell is taken once, any other free is refused and
  // counted (two in one cycle count two), and the first refused pointer is logged
  p_fl_refusal_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (3'(evt.dbl_free) == 3'(refused_3_r)) &&
        ((refused_3_r == '0) || (evt.ptr == refused_ptr_3_r)));
  // Free count plus cells held outside the free list is the total
  p_fl_cells_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !init_done || (int'(evt.free_cells) + int'(held_cnt_r) + int'(n_pa) + int'(flight_a) +
        int'(flight_b_r) + int'(flight_c_r) == NUM_CELLS));
  // The unit's own double-allocation guard and audit never fire on legal traffic
  p_fl_no_dbl_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !evt.dbl_alloc);
  p_fl_audit_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !evt.audit_err);

  // Reachability within the bounded window, one trace: the symbolic cell popped and
  // freed, after a refused free and a pre-allocated cell returned
`ifdef STF_FV_BANK_SPILL_TH
  localparam bit STACK_BUILD = 1'b1;
`else
  localparam bit STACK_BUILD = 1'b0;
`endif
  logic sym_freed;
  logic sym_popped;
  logic seen_refused_r;
  logic seen_ret_r;
  logic sym_popped_r;  // the symbolic cell popped once ...
  logic sym_back_r;  // ... and freed since: the next pop has come round its list
  logic sym_unstacked_r;  // ... through its bank's RAM stack (filled back out of it)
  logic [NUM_BANKS-1:0] sym_fill;
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_sym_fill
    assign sym_fill[b] = (int'(sym_r.bank) == b) && u_fcm.g_bank[b].u_bank.fill_valid_r &&
        (u_fcm.g_bank[b].u_bank.fill_row_r == sym_r.row);
  end
  always_comb begin
    sym_freed = 1'b0;
    for (int k = 0; k < SLOTS; k++) sym_freed = sym_freed || (ok[k] && (hs_ptr[k] == sym_r));
    sym_popped = 1'b0;
    for (int p = 0; p < NUM_PIPES; p++) begin
      sym_popped = sym_popped || (pop[p] && (pa_head[p] == sym_r));
    end
  end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_refused_r <= 1'b0;
      seen_ret_r <= 1'b0;
      sym_unstacked_r <= 1'b0;
      sym_popped_r <= 1'b0;
      sym_back_r <= 1'b0;
    end else begin
      seen_refused_r <= seen_refused_r || any_refused;
      seen_ret_r <= seen_ret_r || (n_ret != '0);
      sym_popped_r <= sym_popped_r || sym_popped;
      sym_back_r <= sym_back_r || (sym_popped_r && sym_freed);
      sym_unstacked_r <= sym_unstacked_r || (sym_back_r && (sym_fill != '0));
    end
  end
  c_fl_traffic :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    sym_freed && seen_refused_r && seen_ret_r);
  // A cell allocated, freed and allocated again; on the stack build, after it was spilled
  // to its bank's RAM stack and filled back out
  c_fl_reuse :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    sym_back_r && sym_popped && (sym_unstacked_r || !STACK_BUILD));


  // ---------------------------------------------------------------------------
  // Invariants for the induction (also checked in simulation). Each built cell is in
  // exactly one place: its bank's cache, RAM stack, spill register, RAM read or fill
  // stage, claim in M, a candidate, the free path (S1 and M if accepted or returned, S2),
  // a pre-allocation entry or a neighbour. Its bitmap bit, with the write in W and the
  // operation in M applied, is set exactly while it is claimed or allocated. Each bank's
  // bitmap holds one word (ROWS_PER_BANK <= 32); the bitmap pipeline, the free path's
  // per-bank stages, the harness's delayed counts and the audits agree with the unit.
  // ---------------------------------------------------------------------------
  localparam int CACHE_DEPTH = 16;
`ifdef STF_FV_BANK_SPILL_TH
  localparam int SPILL_TH = `STF_FV_BANK_SPILL_TH;
  localparam int FILL_TH = `STF_FV_BANK_FILL_TH;
`else
  localparam int SPILL_TH = 8;  // stf_fcm's
  localparam int FILL_TH = 6;
`endif
  localparam int CAND_DEPTH = 4;
  localparam int CPTR_W = $clog2(CACHE_DEPTH);
  // Places a cell of a bank can be in
  localparam int FREE_PLACES = CACHE_DEPTH + ROWS_PER_BANK + 3;
  localparam int ALLOC_PLACES = 2 + CAND_DEPTH + 2 * NUM_PIPES + SLOTS;
  localparam int PATH_PLACES = 2 * SLOTS;

  logic [SLOTS-1:0] acc_1_r;  // S1 entry accepted or a returned cell
  logic [SLOTS-1:0] acc_2_r;  // M entry accepted or a returned cell
  logic [SLOTS-1:0] acc_0;

  always_comb begin
    acc_0 = ok;
    for (int p = 0; p < NUM_PIPES; p++) acc_0[NUM_PIPES+p] = ok[NUM_PIPES+p] || u_fcm.ret[p];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_1_r <= '0;
      acc_2_r <= '0;
    end else begin
      acc_1_r <= acc_0;
      acc_2_r <= acc_1_r;
    end
  end

  logic [NUM_BANKS-1:0][ROWS_PER_BANK-1:0] inv_cells_ok;  // the cell in one place
  logic [NUM_BANKS-1:0][ROWS_PER_BANK-1:0] inv_bits_ok;  // its bitmap bit as its place says
  logic [NUM_BANKS-1:0] inv_bank_ok;  // cache pointers, counts, clean RAM words
  logic [SLOTS-1:0] inv_slot_ok;  // the unit's check of each free as the harness's
  logic [NUM_BANKS-1:0][ROWS_PER_BANK-1:0] own_bits;  // each bank's own_eff

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_inv
    localparam int CODE_W = ROW_W + secded_check_bits(ROW_W);
    logic [CODE_W-1:0] ram_word[ROWS_PER_BANK];
    logic [ROWS_PER_BANK-1:0][ROW_W-1:0] ram_row;
    logic [ROWS_PER_BANK-1:0] ram_corr;
    logic [ROWS_PER_BANK-1:0] ram_uncorr;
    logic [ROWS_PER_BANK-1:0] own_word;
    logic [ROWS_PER_BANK-1:0] own_eff;  // the word with W's write and M's operation

`ifdef SYNTHESIS
    assign ram_word = u_fcm.g_bank[b].u_bank.u_ram.g_flops.mem_r;
    assign own_word = ROWS_PER_BANK'(u_fcm.g_bank[b].u_own.u_ram.g_flops.mem_r[0]);
`else
    assign ram_word = u_fcm.g_bank[b].u_bank.u_ram.mem_r;
    assign own_word = ROWS_PER_BANK'(u_fcm.g_bank[b].u_own.u_ram.mem_r[0]);
`endif

    for (genvar a = 0; a < ROWS_PER_BANK; a++) begin : g_row
      stf_secded_dec #(
          .DATA_W(ROW_W)
      ) u_dec (
          .i_code  (ram_word[a]),
          .o_data  (ram_row[a]),
          .o_corr  (ram_corr[a]),
          .o_uncorr(ram_uncorr[a])
      );
    end

    always_comb begin
      logic [ROWS_PER_BANK-1:0] word;
      word = u_fcm.g_bank[b].u_own.w_valid_r ?
          ROWS_PER_BANK'(u_fcm.g_bank[b].u_own.w_data_r) : own_word;
      if (u_fcm.g_bank[b].u_own.m_set_r) word[u_fcm.g_bank[b].u_own.m_bit_r] = 1'b1;
      if (u_fcm.g_bank[b].u_own.m_clr_r) word[u_fcm.g_bank[b].u_own.m_bit_r] = 1'b0;
      own_eff = word;
      own_bits[b] = word;
    end

    always_comb begin
      logic [CPTR_W-1:0] tail;
      logic [ROWS_PER_BANK-1:0] pw;  // the word as W leaves it, M not applied
      int ones;
      tail = u_fcm.g_bank[b].u_bank.head_r + CPTR_W'(u_fcm.g_bank[b].u_bank.cnt_r);
      pw = u_fcm.g_bank[b].u_own.w_valid_r ?
          ROWS_PER_BANK'(u_fcm.g_bank[b].u_own.w_data_r) : own_word;
      ones = $countones(pw);
      inv_bank_ok[b] = (int'(u_fcm.g_bank[b].u_bank.cnt_r) <= CACHE_DEPTH) &&
          (u_fcm.g_bank[b].u_bank.tail_r == tail) &&
          (int'(u_fcm.g_bank[b].u_bank.ram_cnt_r) <= ROWS_PER_BANK) &&
          (!u_fcm.g_bank[b].u_own.o_ready || (ones == int'(u_fcm.g_bank[b].u_own.cnt_r))) &&
          (!u_fcm.g_bank[b].u_bank.rd_pend_r ||
           (!u_fcm.g_bank[b].u_bank.dec_corr && !u_fcm.g_bank[b].u_bank.dec_uncorr)) &&
          (!u_fcm.g_bank[b].u_bank.fill_valid_r ||
           (!u_fcm.g_bank[b].u_bank.fill_corr_r && !u_fcm.g_bank[b].u_bank.fill_uncorr_r)) &&
          (u_fcm.g_bank[b].u_own.o_ready != (!u_fcm.init_done_r && (u_fcm.build_row_r == '0))) &&
          (((u_fcm.g_bank[b].u_bank.cand_valid_r + 1'b1) & u_fcm.g_bank[b].u_bank.cand_valid_r)
           == '0) &&
          // One bitmap word: every address is word 0
          (u_fcm.g_bank[b].u_own.m_addr_r == '0) && (u_fcm.g_bank[b].u_own.w_addr_r == '0) &&
          (u_fcm.g_bank[b].u_own.w2_addr_r == '0) && (u_fcm.g_bank[b].u_own.scan_r == '0) &&
          // The bank's free count is its cells on the free side
          (int'(u_fcm.g_bank[b].u_bank.free_cnt_r) == int'(u_fcm.g_bank[b].u_bank.cnt_r) +
           int'(u_fcm.g_bank[b].u_bank.ram_cnt_r) + $countones(u_fcm.g_bank[b].u_bank.cand_valid_r) +
           int'(u_fcm.g_bank[b].u_bank.claim_m_r) + int'(u_fcm.g_bank[b].u_bank.spill_valid_r) +
           int'(u_fcm.g_bank[b].u_bank.rd_pend_r) + int'(u_fcm.g_bank[b].u_bank.fill_valid_r));
      // Cells of the bank by side: free (cache, stack, spill, RAM read, fill), allocated
      // (bitmap bits set, W's write and M's operation applied) and on the free path past
      // the bitmap (M accepted, S2) add up to its built rows. The count keeps the solver
      // off pigeonhole arguments over the rows' places.
      ones = int'(u_fcm.g_bank[b].u_bank.cnt_r) + int'(u_fcm.g_bank[b].u_bank.ram_cnt_r) +
          int'(u_fcm.g_bank[b].u_bank.spill_valid_r) + int'(u_fcm.g_bank[b].u_bank.rd_pend_r) +
          int'(u_fcm.g_bank[b].u_bank.fill_valid_r) + $countones(own_eff);
      for (int k = 0; k < SLOTS; k++) begin
        if (u_fcm.m_valid_r[k] && acc_2_r[k] && (int'(u_fcm.m_ptr_r[k].bank) == b)) ones++;
        if (u_fcm.s2_valid_r[k] && (int'(u_fcm.s2_ptr_r[k].bank) == b)) ones++;
      end
      if (u_fcm.g_bank[b].u_own.o_ready &&
          (ones != (u_fcm.init_done_r ? ROWS_PER_BANK : int'(u_fcm.build_row_r)))) begin
        inv_bank_ok[b] = 1'b0;
      end
      // ... and the bits set are its claim in M, candidates, pre-allocated and held cells
      // and accepted frees in S1
      ones = int'(u_fcm.g_bank[b].u_bank.claim_m_r) +
          $countones(u_fcm.g_bank[b].u_bank.cand_valid_r);
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (pa_head_valid[p] && (int'(pa_head[p].bank) == b)) ones++;
        if (pa_next_valid[p] && (int'(pa_next[p].bank) == b)) ones++;
      end
      for (int k = 0; k < SLOTS; k++) begin
        if (u_fcm.s1_valid_r[k] && acc_1_r[k] && (int'(u_fcm.s1_ptr_r[k].bank) == b)) ones++;
      end
      for (int a = 0; a < ROWS_PER_BANK; a++) begin
        if (held_r[cell_ptr_t'{row: ROW_W'(a), bank: BANK_W'(b)}]) ones++;
      end
      if (u_fcm.g_bank[b].u_own.o_ready && (ones != $countones(own_eff))) inv_bank_ok[b] = 1'b0;
      // The first build cycle, before the bitmap clear: the bank as reset leaves it
      if (!u_fcm.g_bank[b].u_own.o_ready &&
          ((u_fcm.g_bank[b].u_own.cnt_r != '0) || u_fcm.g_bank[b].u_own.w_valid_r ||
           u_fcm.g_bank[b].u_own.w2_valid_r || u_fcm.g_bank[b].u_own.m_set_r ||
           u_fcm.g_bank[b].u_own.m_clr_r || u_fcm.g_bank[b].u_own.m_sweep_r ||
           (u_fcm.g_bank[b].u_own.swept_r != '0) || (u_fcm.g_bank[b].u_bank.cnt_r != '0) ||
           (u_fcm.g_bank[b].u_bank.ram_cnt_r != '0) || (u_fcm.g_bank[b].u_bank.free_cnt_r != '0) ||
           (u_fcm.g_bank[b].u_bank.cand_valid_r != '0) || u_fcm.g_bank[b].u_bank.claim_m_r ||
           u_fcm.g_bank[b].u_bank.spill_valid_r || u_fcm.g_bank[b].u_bank.rd_pend_r ||
           u_fcm.g_bank[b].u_bank.fill_valid_r)) begin
        inv_bank_ok[b] = 1'b0;
      end
      // A fill is issued below FILL_TH, so the cache is low while it is read ...
      if ((u_fcm.g_bank[b].u_bank.rd_pend_r &&
           (int'(u_fcm.g_bank[b].u_bank.cnt_r) + int'(u_fcm.g_bank[b].u_bank.fill_valid_r) >
            FILL_TH)) ||
          (u_fcm.g_bank[b].u_bank.fill_valid_r &&
           (int'(u_fcm.g_bank[b].u_bank.cnt_r) > FILL_TH + 1))) begin
        inv_bank_ok[b] = 1'b0;
      end
      // ... and a spill in flight left a cache above SPILL_TH, so no fill was issued with
      // it or in the cycle before
      if (u_fcm.g_bank[b].u_bank.spill_valid_r &&
          (u_fcm.g_bank[b].u_bank.rd_pend_r || u_fcm.g_bank[b].u_bank.fill_valid_r ||
           (int'(u_fcm.g_bank[b].u_bank.cnt_r) < SPILL_TH - 1))) begin
        inv_bank_ok[b] = 1'b0;
      end
      // No stack read during the build; one in flight is of the word just above the stack,
      // as the RAM holds it
      if (!u_fcm.init_done_r &&
          (u_fcm.g_bank[b].u_bank.rd_pend_r || u_fcm.g_bank[b].u_bank.fill_valid_r)) begin
        inv_bank_ok[b] = 1'b0;
      end
      if (u_fcm.g_bank[b].u_bank.rd_pend_r &&
          ((int'(u_fcm.g_bank[b].u_bank.rd_addr_r) != int'(u_fcm.g_bank[b].u_bank.ram_cnt_r)) ||
           (u_fcm.g_bank[b].u_bank.ram_rdata != ram_word[u_fcm.g_bank[b].u_bank.rd_addr_r]))) begin
        inv_bank_ok[b] = 1'b0;
      end
      // Bitmap pipeline: the last write is in the word, and M sees the word as W leaves it
      if (u_fcm.g_bank[b].u_own.w2_valid_r &&
          (ROWS_PER_BANK'(u_fcm.g_bank[b].u_own.w2_data_r) != own_word)) begin
        inv_bank_ok[b] = 1'b0;
      end
      if ((u_fcm.g_bank[b].u_own.m_set_r || u_fcm.g_bank[b].u_own.m_clr_r ||
           u_fcm.g_bank[b].u_own.m_sweep_r) &&
          (ROWS_PER_BANK'(u_fcm.g_bank[b].u_own.m_word) != pw)) begin
        inv_bank_ok[b] = 1'b0;
      end
      // The bitmap's M operation is the bank's claim in M or its checked free in M
      if (u_fcm.g_bank[b].u_own.m_set_r != u_fcm.g_bank[b].u_bank.claim_m_r) inv_bank_ok[b] = 1'b0;
      if (u_fcm.g_bank[b].u_own.m_set_r &&
          (u_fcm.g_bank[b].u_own.m_bit_r != u_fcm.g_bank[b].u_bank.claim_row_m_r)) begin
        inv_bank_ok[b] = 1'b0;
      end
      ones = 0;
      for (int k = 0; k < SLOTS; k++) begin
        if (u_fcm.m_valid_r[k] && !u_fcm.m_held_r[k] && (int'(u_fcm.m_ptr_r[k].bank) == b)) begin
          ones++;
          if (u_fcm.g_bank[b].u_own.m_bit_r != u_fcm.m_ptr_r[k].row) inv_bank_ok[b] = 1'b0;
        end
      end
      if (u_fcm.g_bank[b].u_own.m_clr_r != (ones != 0)) inv_bank_ok[b] = 1'b0;
      if (u_fcm.g_bank[b].u_own.m_set_r && u_fcm.g_bank[b].u_own.m_clr_r) inv_bank_ok[b] = 1'b0;
      // ... and a claim in M finds its bit clear and room among the candidates
      if ($countones(u_fcm.g_bank[b].u_bank.cand_valid_r) + int'(u_fcm.g_bank[b].u_bank.claim_m_r) >
          CAND_DEPTH) begin
        inv_bank_ok[b] = 1'b0;
      end
      if (u_fcm.g_bank[b].u_bank.claim_m_r && u_fcm.own_owned[b]) inv_bank_ok[b] = 1'b0;
      // One free of the bank in each stage of the free path
      if ((int'(u_fcm.bank_s1_hits[b]) > 1) || (int'(u_fcm.bank_m_hits[b]) > 1)) begin
        inv_bank_ok[b] = 1'b0;
      end
      ones = 0;
      for (int k = 0; k < SLOTS; k++) begin
        if (u_fcm.s2_valid_r[k] && (int'(u_fcm.s2_ptr_r[k].bank) == b)) ones++;
      end
      if (ones > 1) inv_bank_ok[b] = 1'b0;
      for (int a = 0; a < ROWS_PER_BANK; a++) begin
        if ((a < int'(u_fcm.g_bank[b].u_bank.ram_cnt_r)) && (ram_corr[a] || ram_uncorr[a])) begin
          inv_bank_ok[b] = 1'b0;
        end
      end
    end

    for (genvar r = 0; r < ROWS_PER_BANK; r++) begin : g_cell
      localparam cell_ptr_t CELL = '{row: ROW_W'(r), bank: BANK_W'(b)};
      logic built;
      logic [FREE_PLACES-1:0] at_free;  // cache, RAM stack, spill, RAM read, fill
      logic [ALLOC_PLACES-1:0] at_alloc;  // claim in M, candidates, pre-allocation, held, S1
      logic [PATH_PLACES-1:0] at_path;  // accepted frees past the bitmap clear (M, S2)
      logic one;  // in exactly one place
      logic none;

      assign built = u_fcm.init_done_r || (int'(u_fcm.build_row_r) > r);

      always_comb begin
        logic [FREE_PLACES+ALLOC_PLACES+PATH_PLACES-1:0] at;
        logic seen;
        logic dup;
        for (int i = 0; i < CACHE_DEPTH; i++) begin
          at_free[i] = ((CPTR_W'(i - int'(u_fcm.g_bank[b].u_bank.head_r)) <
                         u_fcm.g_bank[b].u_bank.cnt_r) ||
                        (int'(u_fcm.g_bank[b].u_bank.cnt_r) == CACHE_DEPTH)) &&
              (u_fcm.g_bank[b].u_bank.cache_r[i] == ROW_W'(r));
        end
        for (int a = 0; a < ROWS_PER_BANK; a++) begin
          at_free[CACHE_DEPTH+a] = (a < int'(u_fcm.g_bank[b].u_bank.ram_cnt_r)) &&
              (ram_row[a] == ROW_W'(r));
        end
        at_free[CACHE_DEPTH+ROWS_PER_BANK] = u_fcm.g_bank[b].u_bank.spill_valid_r &&
            (u_fcm.g_bank[b].u_bank.spill_row_r == ROW_W'(r));
        at_free[CACHE_DEPTH+ROWS_PER_BANK+1] = u_fcm.g_bank[b].u_bank.rd_pend_r &&
            (u_fcm.g_bank[b].u_bank.dec_row == ROW_W'(r));
        at_free[CACHE_DEPTH+ROWS_PER_BANK+2] = u_fcm.g_bank[b].u_bank.fill_valid_r &&
            (u_fcm.g_bank[b].u_bank.fill_row_r == ROW_W'(r));
        at_alloc[0] = u_fcm.g_bank[b].u_bank.claim_m_r &&
            (u_fcm.g_bank[b].u_bank.claim_row_m_r == ROW_W'(r));
        for (int e = 0; e < CAND_DEPTH; e++) begin
          at_alloc[1+e] = u_fcm.g_bank[b].u_bank.cand_valid_r[e] &&
              (u_fcm.g_bank[b].u_bank.cand_row_r[e] == ROW_W'(r));
        end
        for (int p = 0; p < NUM_PIPES; p++) begin
          at_alloc[1+CAND_DEPTH+2*p] = pa_head_valid[p] && (pa_head[p] == CELL);
          at_alloc[2+CAND_DEPTH+2*p] = pa_next_valid[p] && (pa_next[p] == CELL);
        end
        at_alloc[1+CAND_DEPTH+2*NUM_PIPES] = held_r[CELL];
        for (int k = 0; k < SLOTS; k++) begin
          at_alloc[2+CAND_DEPTH+2*NUM_PIPES+k] = u_fcm.s1_valid_r[k] && acc_1_r[k] &&
              (u_fcm.s1_ptr_r[k] == CELL);
          at_path[k] = u_fcm.m_valid_r[k] && acc_2_r[k] && (u_fcm.m_ptr_r[k] == CELL);
          at_path[SLOTS+k] = u_fcm.s2_valid_r[k] && (u_fcm.s2_ptr_r[k] == CELL);
        end
        // Exactly one: a chain rather than a sum, cheaper for the solver
        at = {at_path, at_alloc, at_free};
        seen = 1'b0;
        dup = 1'b0;
        for (int i = 0; i < $bits(at); i++) begin
          dup  = dup || (seen && at[i]);
          seen = seen || at[i];
        end
        one  = seen && !dup;
        none = !seen;
      end

      assign inv_cells_ok[b][r] = built ? one : none;
      // The bitmap words are cleared in the first build cycle
      assign inv_bits_ok[b][r] = !u_fcm.g_bank[b].u_own.o_ready ||
          (own_eff[r] == (at_alloc != '0));
    end
  end

  // The unit's M check of each free is the harness's: accepted or returned cells are
  // found set, and refused frees are refused
  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      inv_slot_ok[k] = !u_fcm.m_valid_r[k] || (u_fcm.m_ok[k] == acc_2_r[k]);
      // S1: an accepted or returned cell is not one the unit holds; a refused one the unit
      // does not hold has its bit clear, so M refuses it
      if (u_fcm.s1_valid_r[k] && acc_1_r[k] && u_fcm.s1_held[k]) inv_slot_ok[k] = 1'b0;
      if (u_fcm.s1_valid_r[k] && !acc_1_r[k] && !u_fcm.s1_held[k] &&
          own_bits[u_fcm.s1_ptr_r[k].bank][u_fcm.s1_ptr_r[k].row]) begin
        inv_slot_ok[k] = 1'b0;
      end
    end
  end

  // The refusal record in flight: S1 and M hold the refusals the harness delayed
  logic inv_refused_ok;
  always_comb begin
    logic found_1;
    logic found_2;
    found_1 = 1'b0;
    found_2 = 1'b0;
    inv_refused_ok =
        (int'(refused_1_r) == $countones(u_fcm.s1_valid_r & ~acc_1_r)) &&
        (int'(refused_2_r) == $countones(u_fcm.m_valid_r & ~acc_2_r)) &&
        // ... and the frees in flight the harness counts are those S1, M and S2 hold
        (int'(flight_a) == $countones(u_fcm.s1_valid_r & acc_1_r)) &&
        (int'(flight_b_r) == $countones(u_fcm.m_valid_r & acc_2_r)) &&
        (int'(flight_c_r) == $countones(u_fcm.s2_valid_r));
    for (int k = 0; k < SLOTS; k++) begin
      if (u_fcm.s1_valid_r[k] && !acc_1_r[k] && !found_1) begin
        found_1 = 1'b1;
        if (u_fcm.s1_ptr_r[k] != refused_ptr_1_r) inv_refused_ok = 1'b0;
      end
      if (u_fcm.m_valid_r[k] && !acc_2_r[k] && !found_2) begin
        found_2 = 1'b1;
        if (u_fcm.m_ptr_r[k] != refused_ptr_2_r) inv_refused_ok = 1'b0;
      end
    end
  end

  // Counts: the harness's held count, the unit's free total, nothing leaked or injected
  localparam int AUDIT_W = CNT_W + 4;  // stf_fcm's HELD_W
  logic inv_counts_ok;
  logic [NUM_BANKS-1:0] sweep_bad;
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_sweep
    assign sweep_bad[b] = u_fcm.g_bank[b].u_own.bad_r;
  end
  always_comb begin
    int free_sum;
    free_sum = 0;
    for (int b = 0; b < NUM_BANKS; b++) free_sum += int'(u_fcm.bank_free_cnt[b]);
    inv_counts_ok = (int'(held_cnt_r) == $countones(held_r)) &&
        (int'(u_fcm.free_total_r) == free_sum) && (leaked_r == '0) &&
        (u_fcm.uncorr_lost_r == '0) && !u_fcm.inj_pend_r && !u_fcm.leak_valid_r &&
        // Audits: the holders' sum matches and no sweep has mismatched
        !u_fcm.held_mis && !u_fcm.held_err_r;
    if ((u_fcm.own_audit_err != '0) || (sweep_bad != '0)) inv_counts_ok = 1'b0;
    // The holders' snapshot in flight sums to its allocated count (no mismatch next cycle)
    if (u_fcm.snap_valid_r && ((u_fcm.snap_ext_b_r != '0) || (u_fcm.snap_leak_r != '0) ||
        (u_fcm.snap_alloc_r != u_fcm.snap_ext_a_r + u_fcm.snap_own_r +
         AUDIT_W'(u_fcm.n_m_ok)))) begin
      inv_counts_ok = 1'b0;
    end
  end

  // Pre-allocation FIFOs: filled from the head, each pipe's banks apart from the other's;
  // the steering rank
  logic inv_pa_ok;
  always_comb begin
    inv_pa_ok = 1'b1;
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (pa_next_valid[p] && !pa_head_valid[p]) inv_pa_ok = 1'b0;
      if (u_fcm.ret_pri_r[p] && !pa_head_valid[p]) inv_pa_ok = 1'b0;
      for (int q = p + 1; q < NUM_PIPES; q++) begin
        if ((u_fcm.held_bank[p] & u_fcm.held_bank[q]) != '0) inv_pa_ok = 1'b0;
      end
    end
    // The steering rank is an order (from the cycle after reset), so each pick is one bank
    for (int i = 0; i < NUM_BANKS; i++) begin
      for (int j = 0; j < NUM_BANKS; j++) begin
        if (u_fcm.init_done_r && (i != j) && (u_fcm.better_r[i][j] == u_fcm.better_r[j][i])) begin
          inv_pa_ok = 1'b0;
        end
        for (int k = 0; k < NUM_BANKS; k++) begin
          if (u_fcm.init_done_r && (i != k) && u_fcm.better_r[i][j] && u_fcm.better_r[j][k] &&
              !u_fcm.better_r[i][k]) begin
            inv_pa_ok = 1'b0;
          end
        end
      end
    end
  end

  // Build: no free, return or pre-allocation before init; the bitmap clear pointer stops
  // at its one word
  logic inv_build_ok;
  logic [NUM_BANKS-1:0] clr_ptr_ok;
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_clr_ptr
    assign clr_ptr_ok[b] = int'(u_fcm.g_bank[b].u_own.clr_ptr_r) <= 1;
  end
  assign inv_build_ok = (clr_ptr_ok == '1) && (u_fcm.init_done_r ||
      (!u_fcm.room_r && (u_fcm.s1_valid_r == '0) && (u_fcm.m_valid_r == '0) &&
       (u_fcm.s2_valid_r == '0) && (pa_head_valid == '0) && (u_fcm.ret_pri_r == '0)));

  p_fl_inv_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_build_ok);
  p_fl_inv_pa :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_pa_ok);
  p_fl_inv_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_counts_ok);
  p_fl_inv_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_cells_ok == '1);
  p_fl_inv_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_bits_ok == '1);
  p_fl_inv_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_bank_ok == '1);
  p_fl_inv_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_slot_ok == '1);
  p_fl_inv_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_refused_ok);

`ifdef FORMAL
  // Reset in the first cycle; free afterwards (reset under traffic)
  logic fv_first_r = 1'b1;
  always_ff @(posedge i_clk) fv_first_r <= 1'b0;
  m_reset_first :
  assume property (@(posedge i_clk) !fv_first_r || !i_rst_n);
`endif

  logic unused;
  assign unused = ^{ecc_evt, leak_valid, leak_cells, evt.inj_done};

endmodule
