// Free-cell manager: per-bank free lists behind prefetch caches, per-pipe
// pre-allocation FIFOs with bank steering, ownership bitmap and audit.

module stf_fcm
  import stf_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  cfg_t                      i_cfg,
    output logic                      o_init_done,
    // Pre-allocation FIFOs, one per ingress pipe
    output logic      [NUM_PIPES-1:0] o_pa_head_valid,
    output cell_ptr_t [NUM_PIPES-1:0] o_pa_head,
    output logic      [NUM_PIPES-1:0] o_pa_next_valid,
    output cell_ptr_t [NUM_PIPES-1:0] o_pa_next,
    input  logic      [NUM_PIPES-1:0] i_pa_pop,
    input  logic      [NUM_PIPES-1:0] i_pa_hold,
    // Free ports 0/1: stf_rd
    input  logic      [NUM_PIPES-1:0] i_rd_free_valid,
    input  cell_ptr_t [NUM_PIPES-1:0] i_rd_free,
    output logic      [NUM_PIPES-1:0] o_rd_free_ready,
    // Free ports 2/3: stf_ing rollback, shared with the stf_mcr reclaim walker
    input  logic      [NUM_PIPES-1:0] i_ing_free_valid,
    input  cell_ptr_t [NUM_PIPES-1:0] i_ing_free,
    output logic      [NUM_PIPES-1:0] o_ing_free_ready,
    input  logic      [NUM_PIPES-1:0] i_mcr_free_valid,
    input  cell_ptr_t [NUM_PIPES-1:0] i_mcr_free,
    output logic      [NUM_PIPES-1:0] o_mcr_free_ready,
    // Steering: banks with queued reads (stf_buf)
    input  logic      [NUM_BANKS-1:0] i_rq_busy,
    // Audit: cells held by each unit
    input  cnt_t      [NUM_PIPES-1:0] i_held_ing,
    input  cnt_t                      i_held_qm,
    input  cnt_t      [NUM_PIPES-1:0] i_held_rd,
    input  cnt_t                      i_held_mcr,
    input  cnt_t                      i_leaked,          // LEAKED (stf_adm), this unit's too
    output fcm_evt_t                  o_evt,
    output ecc_evt_t                  o_ecc_evt,
    // Free cells discarded for an uncorrectable free-list word (to LEAKED)
    output logic                      o_leak_valid,
    output cnt_t                      o_leak_cells
);

  // Timing at the ports (cycle c):
  //   i_pa_pop[p] in c          -> o_pa_head = old next, o_pa_next = new cell in c+1
  //   free handshake in c       -> unit's own cells checked and bitmap read in c+1 (S1),
  //                                bit checked and cleared in c+2 (M), o_evt.dbl_free in
  //                                c+3, pushed to its cache in c+3 (S2), free_cells in c+4
  //   i_held_* in c             -> counts after the handshakes of c-1; compared with the
  //                                allocated count every cycle
  // Free slots: slot p is i_rd_free[p]; slot NUM_PIPES+p is i_ing_free[p], else the
  // pipe's returned pre-allocated cell, else i_mcr_free[p]. A bank's bitmap takes one
  // operation a cycle, so a slot is not ready while a lower slot frees into its bank.

  localparam int FREE_PORTS = 2 * NUM_PIPES;
  localparam int CACHE_DEPTH = 16;
  localparam int SPILL_TH = 8;
  localparam int FILL_TH = 6;
  localparam int BUILD_CACHE = FILL_TH;  // rows built straight into each cache
  localparam int BUILD_RAM_ROWS = ROWS_PER_BANK - BUILD_CACHE;
  localparam int CACHE_CNT_W = $clog2(CACHE_DEPTH + 1);
  localparam int PEND_W = $clog2(2 * FREE_PORTS + 1);
  localparam int ADD_W = $clog2(FREE_PORTS + 1);
  localparam int ROOM_TH = CACHE_DEPTH - FREE_PORTS;
  localparam int HELD_W = CNT_W + 4;  // sum of eight cell counts and LEAKED
  // A holders' mismatch counts once it has stood this long with one value: leak reports
  // reach LEAKED a few cycles after the holders drop the cells
  localparam int AUDIT_SETTLE = 8;
  localparam int AUDIT_AGE_W = $clog2(AUDIT_SETTLE + 1);
  localparam int ECC_CNT_W = 4;
  localparam int ALLOC_W = $clog2(NUM_PIPES + 1);
  localparam int CAND_DEPTH = 4;  // claimed candidates a bank holds
  localparam int SLOT_W = $clog2(FREE_PORTS);
  localparam int KEPT_LAG = 4;  // steering: free cells a bank whose frees wait gives up
  localparam int RANK_W = CNT_W + 1;
  localparam int BANK_CNT_W = ROW_W + 1;
  // Cells held here and counted allocated: pre-allocated, candidates, frees in S1 and M
  localparam int OWN_W = $clog2(2 * NUM_PIPES + CAND_DEPTH * NUM_BANKS + 2 * FREE_PORTS + 1);

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  // Build
  logic init_done_r;
  logic [ROW_W-1:0] build_row_r;
  logic build_ram;
  logic build_cache;
  logic build_last;

  // Free path: S1 = accepted, bitmap read; M = bit checked; S2 = pushed into the caches
  logic room_r;
  logic room_nxt;
  logic [NUM_PIPES-1:0] ret_pri_r;
  logic [NUM_PIPES-1:0] ret;
  logic [NUM_PIPES-1:0] ret_wait;
  logic [NUM_PIPES-1:0] ret_cand;  // a return would take the slot, banks aside
  logic [FREE_PORTS-1:0] pres;  // slot presents a free
  cell_ptr_t [FREE_PORTS-1:0] pres_ptr;
  logic [FREE_PORTS-1:0] slot_ok;
  logic [FREE_PORTS-1:0] slot_ret;  // the slot presents a return
  logic [SLOT_W-1:0] slot_rot_r;  // first slot of the rotating order
  logic [NUM_PIPES-1:0] ret_wait_r;  // a return lost its bank to a lower slot
  logic [NUM_PIPES-1:0] rd_ready;
  logic [NUM_PIPES-1:0] ing_ready;
  logic [NUM_PIPES-1:0] mcr_ready;
  logic [FREE_PORTS-1:0] s1_valid_nxt;
  cell_ptr_t [FREE_PORTS-1:0] s1_ptr_nxt;
  logic [FREE_PORTS-1:0] s1_valid_r;
  cell_ptr_t [FREE_PORTS-1:0] s1_ptr_r;
  logic [FREE_PORTS-1:0] s1_held;  // a cell this unit holds: refused without a lookup
  logic [FREE_PORTS-1:0] s1_chk;
  logic [FREE_PORTS-1:0] m_valid_r;
  logic [FREE_PORTS-1:0] m_held_r;
  cell_ptr_t [FREE_PORTS-1:0] m_ptr_r;
  logic [FREE_PORTS-1:0] m_ok;
  logic [FREE_PORTS-1:0] m_dbl;
  logic [FREE_PORTS-1:0] s2_valid_r;
  cell_ptr_t [FREE_PORTS-1:0] s2_ptr_r;

  // Pre-allocation FIFOs
  logic [NUM_PIPES-1:0] pa_head_valid_r;
  logic [NUM_PIPES-1:0] popped_valid_r;  // head popped in the handshake cycle of S1
  cell_ptr_t [NUM_PIPES-1:0] popped_r;
  cell_ptr_t [NUM_PIPES-1:0] pa_head_r;
  logic [NUM_PIPES-1:0] pa_next_valid_r;
  cell_ptr_t [NUM_PIPES-1:0] pa_next_r;
  logic [NUM_PIPES-1:0] pa_head_valid_nxt;
  cell_ptr_t [NUM_PIPES-1:0] pa_head_nxt;
  logic [NUM_PIPES-1:0] pa_next_valid_nxt;
  cell_ptr_t [NUM_PIPES-1:0] pa_next_nxt;
  logic [NUM_PIPES-1:0] pop;
  logic [NUM_PIPES-1:0][NUM_BANKS-1:0] held_bank;

  // Steering
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0] better_r;  // [i][j]: bank i ranks above bank j
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0] better_nxt;
  logic [NUM_PIPES-1:0][NUM_BANKS-1:0] eligible;
  logic [NUM_PIPES-1:0][NUM_BANKS-1:0] pick;
  logic [NUM_PIPES-1:0] want;
  logic [NUM_PIPES-1:0] alloc;
  cell_ptr_t [NUM_PIPES-1:0] alloc_ptr;
  logic [NUM_BANKS-1:0] take;

  // Banks
  logic [NUM_BANKS-1:0] bank_push_valid;
  logic [NUM_BANKS-1:0][ROW_W-1:0] bank_push_row;
  logic [NUM_BANKS-1:0][PEND_W-1:0] bank_s1_hits;
  logic [NUM_BANKS-1:0][PEND_W-1:0] bank_m_hits;
  logic [NUM_BANKS-1:0][PEND_W-1:0] bank_s1_hits_nxt;
  logic [NUM_BANKS-1:0] cand_valid;
  logic [NUM_BANKS-1:0][ROW_W-1:0] cand_row;
  logic [NUM_BANKS-1:0] bank_dbl_alloc;
  logic [NUM_BANKS-1:0][ROW_W-1:0] bank_dbl_row;
  logic [NUM_BANKS-1:0] claim;
  logic [NUM_BANKS-1:0][ROW_W-1:0] claim_row;
  logic [NUM_BANKS-1:0] claim_grant;
  logic [NUM_BANKS-1:0] claim_want;
  logic [NUM_BANKS-1:0] claim_wait_r;  // a claim lost its slot to a free: frees wait a cycle
  logic [NUM_BANKS-1:0] claim_low;
  logic [NUM_BANKS-1:0] claim_low_r;  // few candidates: frees wait
  logic [NUM_BANKS-1:0] kept_nxt;  // frees of the bank wait next cycle
  logic [NUM_BANKS-1:0][RANK_W-1:0] rank_cnt;
  logic [NUM_BANKS-1:0][CAND_DEPTH-1:0] held_cand_valid;
  logic [NUM_BANKS-1:0][CAND_DEPTH-1:0][ROW_W-1:0] held_cand_row;
  logic [NUM_BANKS-1:0] held_claim_valid;
  logic [NUM_BANKS-1:0][ROW_W-1:0] held_claim_row;
  logic [NUM_BANKS-1:0] held_claim_ok;
  // Ownership bitmap, one per bank
  logic [NUM_BANKS-1:0] own_ready;
  logic [NUM_BANKS-1:0] own_clr;
  logic [NUM_BANKS-1:0][ROW_W-1:0] own_clr_row;
  logic [NUM_BANKS-1:0][ROW_W-1:0] own_row;
  logic [NUM_BANKS-1:0] own_owned;
  logic [NUM_BANKS-1:0][BANK_CNT_W-1:0] own_cnt_bank;
  logic [NUM_BANKS-1:0] own_audit_err;
  logic [NUM_BANKS-1:0] bank_ram_wr;
  logic [NUM_BANKS-1:0] bank_inj_en;
  logic [NUM_BANKS-1:0][CACHE_CNT_W:0] bank_level_nxt;
  cnt_t [NUM_BANKS-1:0] bank_free_cnt;
  logic [NUM_BANKS-1:0] bank_corr;
  logic [NUM_BANKS-1:0] bank_uncorr;
  logic [NUM_BANKS-1:0][ROW_W-1:0] bank_err_addr;

  // Counts and audit
  cnt_t free_total_r;
  cnt_t alloc_cnt;
  logic sweep_err;
  logic [ADD_W-1:0] n_free_s2;
  logic [ALLOC_W-1:0] n_alloc;
  logic [ECC_CNT_W-1:0] n_corr;
  logic [ECC_CNT_W-1:0] n_uncorr;
  logic [ECC_CNT_W-1:0] n_dbl_alloc;
  logic [OWN_W-1:0] own_cnt;
  logic [ADD_W-1:0] n_m_ok;
  logic [HELD_W-1:0] snap_ext_a_r;
  logic [HELD_W-1:0] snap_ext_b_r;
  logic [HELD_W-1:0] snap_alloc_r;
  logic [HELD_W-1:0] snap_own_r;
  logic [HELD_W-1:0] held_sum_r;
  logic [HELD_W-1:0] held_alloc_r;
  logic snap_valid_r;
  logic sum_valid_r;
  logic held_err_r;
  logic [HELD_W-1:0] snap_leak_r;
  cnt_t uncorr_lost_r;  // cells this unit discarded and reported to LEAKED
  logic [HELD_W-1:0] held_diff;
  logic [HELD_W-1:0] mis_diff_r;  // the mismatch being timed
  logic [AUDIT_AGE_W-1:0] mis_age_r;
  logic mis_counted_r;  // that mismatch has been counted
  logic held_mis;

  // Injection and events
  logic inj_pend_r;
  logic [SECDED_MAX-1:0] inj_mask_r;
  logic inj_apply;
  logic [2:0] evt_dbl_free_r;  // refusals this cycle: every one is counted
  logic [BANK_W:0] evt_dbl_alloc_r;
  cell_ptr_t evt_ptr_r;
  logic evt_inj_done_r;
  ecc_evt_t ecc_evt_r;
  logic unused_cfg;

  // ---------------------------------------------------------------------------
  // Build: row r of every bank in cycle r; the last rows go straight to the caches
  // ---------------------------------------------------------------------------
  assign build_ram   = !init_done_r && (int'(build_row_r) < BUILD_RAM_ROWS);
  assign build_cache = !init_done_r && (int'(build_row_r) >= BUILD_RAM_ROWS);
  assign build_last  = !init_done_r && (build_row_r == ROW_W'(ROWS_PER_BANK - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      build_row_r <= '0;
    end else if (!init_done_r) begin
      build_row_r <= build_row_r + ROW_W'(1);
      init_done_r <= build_last;
    end
  end

  // ---------------------------------------------------------------------------
  // Free ports. room_r is one flop: every cache can take FREE_PORTS more cells on top
  // of everything in flight. A bank's bitmap takes one operation a cycle, so of the slots
  // that present frees of one bank only the first in a rotating order is ready; and a
  // bank's frees wait while its claims have the bitmap (few candidates, or a claim lost
  // its slot last cycle), so a bank keeps a candidate while it is allocated every cycle.
  // A source holds its free.
  // ---------------------------------------------------------------------------
  assign o_rd_free_ready  = rd_ready;
  assign o_ing_free_ready = ing_ready;
  assign o_mcr_free_ready = mcr_ready;

  // What each slot presents, before any ready: ing, else a pending return, else mcr
  always_comb begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      ret_cand[p] = ret_pri_r[p] && !i_pa_hold[p] && !i_ing_free_valid[p] && !i_pa_pop[p] &&
          pa_head_valid_r[p];
      pres[p] = i_rd_free_valid[p];
      pres_ptr[p] = i_rd_free[p];
      slot_ret[p] = 1'b0;
      slot_ret[NUM_PIPES+p] = ret_pri_r[p] && !i_ing_free_valid[p];
      if (i_ing_free_valid[p]) begin
        pres[NUM_PIPES+p] = 1'b1;
        pres_ptr[NUM_PIPES+p] = i_ing_free[p];
      end else if (ret_pri_r[p]) begin
        pres[NUM_PIPES+p] = ret_cand[p];
        pres_ptr[NUM_PIPES+p] = pa_head_r[p];
      end else begin
        pres[NUM_PIPES+p] = i_mcr_free_valid[p];
        pres_ptr[NUM_PIPES+p] = i_mcr_free[p];
      end
    end
  end

  always_comb begin
    logic [NUM_BANKS-1:0] kept;  // banks kept for their claims or a waiting return
    kept = claim_wait_r | claim_low_r;
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (ret_wait_r[p]) kept[pa_head_r[p].bank] = 1'b1;
    end
    for (int k = 0; k < FREE_PORTS; k++) begin
      logic first;
      first = 1'b1;
      for (int j = 0; j < FREE_PORTS; j++) begin
        // A return goes first (hold low: the pipe's cells go back), then the slot nearer
        // the start of the rotation
        if (j != k && pres[j] && (pres_ptr[j].bank == pres_ptr[k].bank) &&
            ((slot_ret[j] && !slot_ret[k]) || ((slot_ret[j] == slot_ret[k]) &&
            (SLOT_W'(j - int'(slot_rot_r)) < SLOT_W'(k - int'(slot_rot_r)))))) begin
          first = 1'b0;
        end
      end
      // A return also goes ahead of the bank's claims
      slot_ok[k] = room_r && first && (!kept[pres_ptr[k].bank] || slot_ret[k]);
      s1_valid_nxt[k] = pres[k] && slot_ok[k];
      s1_ptr_nxt[k] = pres_ptr[k];
    end
    for (int p = 0; p < NUM_PIPES; p++) begin
      rd_ready[p] = slot_ok[p];
      ing_ready[p] = slot_ok[NUM_PIPES+p];
      mcr_ready[p] = slot_ok[NUM_PIPES+p] && !i_ing_free_valid[p] && !ret_pri_r[p];
      ret[p] = ret_cand[p] && slot_ok[NUM_PIPES+p];
      ret_wait[p] = ret_cand[p] && room_r && !slot_ok[NUM_PIPES+p];
    end
  end

  // S1: a cell this unit holds at the handshake is a double free: in a pre-allocation
  // FIFO or popped in that cycle (a returned cell has left its FIFO by S1), a bank's
  // candidate, or its claim in M that finds the bit clear. Any other free reads its
  // bank's bitmap; a claim of that bank waits, so M sees the bit as it was at the
  // handshake.
  always_comb begin
    for (int k = 0; k < FREE_PORTS; k++) begin
      logic hit;
      hit = 1'b0;
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (pa_head_valid_r[p] && (pa_head_r[p] == s1_ptr_r[k])) hit = 1'b1;
        if (pa_next_valid_r[p] && (pa_next_r[p] == s1_ptr_r[k])) hit = 1'b1;
        if (popped_valid_r[p] && (popped_r[p] == s1_ptr_r[k])) hit = 1'b1;
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (int'(s1_ptr_r[k].bank) == b) begin
          for (int e = 0; e < CAND_DEPTH; e++) begin
            if (held_cand_valid[b][e] && (held_cand_row[b][e] == s1_ptr_r[k].row)) hit = 1'b1;
          end
          if (held_claim_ok[b] && (held_claim_row[b] == s1_ptr_r[k].row)) hit = 1'b1;
        end
      end
      s1_held[k] = s1_valid_r[k] && hit;
      s1_chk[k]  = s1_valid_r[k] && !hit;
    end
  end

  // M: the bit of a checked free must be set
  always_comb begin
    for (int k = 0; k < FREE_PORTS; k++) begin
      m_ok[k]  = m_valid_r[k] && !m_held_r[k] && own_owned[m_ptr_r[k].bank];
      m_dbl[k] = m_valid_r[k] && !m_ok[k];
    end
  end

  // Per-bank views of the free path: at most one free a bank in each stage
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_s1_hits[b] = '0;
      bank_m_hits[b] = '0;
      bank_s1_hits_nxt[b] = '0;
      bank_push_valid[b] = 1'b0;
      bank_push_row[b] = '0;
      own_clr[b] = 1'b0;
      own_clr_row[b] = '0;
      for (int k = 0; k < FREE_PORTS; k++) begin
        if (s2_valid_r[k] && (int'(s2_ptr_r[k].bank) == b)) begin
          bank_push_valid[b] = 1'b1;
          bank_push_row[b]   = bank_push_row[b] | s2_ptr_r[k].row;
        end
        if (s1_chk[k] && (int'(s1_ptr_r[k].bank) == b)) begin
          own_clr[b] = 1'b1;
          own_clr_row[b] = own_clr_row[b] | s1_ptr_r[k].row;
        end
        if (s1_valid_r[k] && (int'(s1_ptr_r[k].bank) == b)) begin
          bank_s1_hits[b] = bank_s1_hits[b] + PEND_W'(1);
        end
        if (m_valid_r[k] && (int'(m_ptr_r[k].bank) == b)) begin
          bank_m_hits[b] = bank_m_hits[b] + PEND_W'(1);
        end
        if (s1_valid_nxt[k] && (int'(s1_ptr_nxt[k].bank) == b)) begin
          bank_s1_hits_nxt[b] = bank_s1_hits_nxt[b] + PEND_W'(1);
        end
      end
      // Frees first; a claim takes the bank's bitmap slot when no free does
      claim_grant[b] = own_ready[b] && !own_clr[b];
      own_row[b] = own_clr[b] ? own_clr_row[b] : claim_row[b];
    end
  end

  always_comb begin
    room_nxt = init_done_r;
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic [CACHE_CNT_W:0] level;
      level = (int'(bank_level_nxt[b]) > FILL_TH) ? bank_level_nxt[b] : (CACHE_CNT_W + 1)'(FILL_TH);
      if (int'(level) + int'(bank_s1_hits[b]) + int'(bank_m_hits[b]) + int'(bank_s1_hits_nxt[b]) >
          ROOM_TH) begin
        room_nxt = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      room_r <= 1'b0;
      claim_wait_r <= '0;
      claim_low_r <= '0;
      slot_rot_r <= '0;
      ret_wait_r <= '0;
      s1_valid_r <= '0;
      s1_ptr_r <= '0;
      m_valid_r <= '0;
      m_held_r <= '0;
      m_ptr_r <= '0;
      s2_valid_r <= '0;
      s2_ptr_r <= '0;
    end else begin
      room_r <= room_nxt;
      claim_wait_r <= claim_want & own_clr;
      claim_low_r <= claim_low;
      if (s1_valid_nxt != '0) slot_rot_r <= slot_rot_r + 1'b1;  // turns move on a free taken
      ret_wait_r <= ret_wait;
      s1_valid_r <= s1_valid_nxt;
      s1_ptr_r <= s1_ptr_nxt;
      m_valid_r <= s1_valid_r;
      m_held_r <= s1_held;
      m_ptr_r <= s1_ptr_r;
      s2_valid_r <= m_ok;
      s2_ptr_r <= m_ptr_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Pre-allocation FIFOs and steering
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      held_bank[p] = '0;
      if (pa_head_valid_r[p]) held_bank[p][pa_head_r[p].bank] = 1'b1;
      if (pa_next_valid_r[p]) held_bank[p][pa_next_r[p].bank] = 1'b1;
    end
  end

  // Rank for the next cycle: banks without queued reads first, then most free cells, with
  // a bank whose frees wait counted KEPT_LAG cells lower (a bank allocated every cycle cannot
  // refill its candidates, so its frees would wait as long as it stays first)
  assign kept_nxt = claim_low | (claim_want & own_clr);

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      rank_cnt[b] = RANK_W'(bank_free_cnt[b]) + (kept_nxt[b] ? '0 : RANK_W'(KEPT_LAG));
    end
    for (int i = 0; i < NUM_BANKS; i++) begin
      for (int j = 0; j < NUM_BANKS; j++) begin
        if (i_rq_busy[i] != i_rq_busy[j]) better_nxt[i][j] = !i_rq_busy[i];
        else if (rank_cnt[i] != rank_cnt[j]) begin
          better_nxt[i][j] = rank_cnt[i] > rank_cnt[j];
        end else better_nxt[i][j] = (i < j);
      end
    end
  end

  // One-hot best of a mask by the registered rank
  function automatic logic [NUM_BANKS-1:0] best_bank(
      input logic [NUM_BANKS-1:0] mask, input logic [NUM_BANKS-1:0][NUM_BANKS-1:0] rank);
    logic [NUM_BANKS-1:0] onehot;
    for (int i = 0; i < NUM_BANKS; i++) begin
      onehot[i] = mask[i];
      for (int j = 0; j < NUM_BANKS; j++) begin
        if (j != i && mask[j] && !rank[i][j]) onehot[i] = 1'b0;
      end
    end
    return onehot;
  endfunction

  function automatic cell_ptr_t bank_cell(input logic [NUM_BANKS-1:0] onehot,
                                          input logic [NUM_BANKS-1:0][ROW_W-1:0] rows);
    cell_ptr_t ptr;
    ptr = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (onehot[b]) begin
        ptr.row  = ptr.row | rows[b];
        ptr.bank = ptr.bank | BANK_W'(b);
      end
    end
    return ptr;
  endfunction

  always_comb begin
    logic [NUM_BANKS-1:0] taken;
    taken = '0;
    for (int p = 0; p < NUM_PIPES; p++) begin
      logic [NUM_BANKS-1:0] others;
      logic keep_head_valid;
      cell_ptr_t keep_head;
      logic keep_next_valid;
      pop[p] = i_pa_pop[p] && pa_head_valid_r[p];
      // Hard rule: not a bank held by another pipe or taken by a lower pipe this cycle
      others = taken;
      for (int q = 0; q < NUM_PIPES; q++) begin
        if (q != p) others = others | held_bank[q];
      end
      eligible[p] = cand_valid & ~others;
      pick[p] = best_bank(eligible[p], better_r);
      alloc_ptr[p] = bank_cell(pick[p], cand_row);
      if (pop[p] || ret[p]) begin
        keep_head_valid = pa_next_valid_r[p];
        keep_head = pa_next_r[p];
        keep_next_valid = 1'b0;
      end else begin
        keep_head_valid = pa_head_valid_r[p];
        keep_head = pa_head_r[p];
        keep_next_valid = pa_next_valid_r[p];
      end
      want[p]  = init_done_r && i_pa_hold[p] && !keep_next_valid;
      alloc[p] = want[p] && (eligible[p] != '0);
      if (alloc[p]) taken = taken | pick[p];
      if (keep_head_valid) begin
        pa_head_valid_nxt[p] = 1'b1;
        pa_head_nxt[p] = keep_head;
        pa_next_valid_nxt[p] = keep_next_valid || alloc[p];
        pa_next_nxt[p] = keep_next_valid ? pa_next_r[p] : alloc_ptr[p];
      end else begin
        pa_head_valid_nxt[p] = alloc[p];
        pa_head_nxt[p] = alloc_ptr[p];
        pa_next_valid_nxt[p] = 1'b0;
        pa_next_nxt[p] = pa_next_r[p];
      end
    end
    take = taken;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pa_head_valid_r <= '0;
      popped_valid_r <= '0;
      pa_head_r <= '0;
      pa_next_valid_r <= '0;
      pa_next_r <= '0;
      ret_pri_r <= '0;
      better_r <= '0;
    end else begin
      pa_head_valid_r <= pa_head_valid_nxt;
      popped_valid_r <= i_pa_pop & pa_head_valid_r;
      pa_head_r <= pa_head_nxt;
      pa_next_valid_r <= pa_next_valid_nxt;
      pa_next_r <= pa_next_nxt;
      ret_pri_r <= ~i_pa_hold & pa_head_valid_nxt;
      better_r <= better_nxt;
    end
  end

  // Popped head, data only: compared while popped_valid_r is set
  always_ff @(posedge i_clk) popped_r <= pa_head_r;

  assign o_pa_head_valid = pa_head_valid_r;
  assign o_pa_head = pa_head_r;
  assign o_pa_next_valid = pa_next_valid_r;
  assign o_pa_next = pa_next_r;
  assign o_init_done = init_done_r;

  // ---------------------------------------------------------------------------
  // Banks and the ownership bitmap
  // ---------------------------------------------------------------------------
  always_comb begin
    logic found;
    found = 1'b0;
    bank_inj_en = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (inj_pend_r && bank_ram_wr[b] && !found) begin
        bank_inj_en[b] = 1'b1;
        found = 1'b1;
      end
    end
    inj_apply = found;
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    stf_fcm_bank #(
        .CACHE_DEPTH(CACHE_DEPTH),
        .SPILL_TH   (SPILL_TH),
        .FILL_TH    (FILL_TH),
        .PUSH_PORTS (1),
        .CAND_DEPTH (CAND_DEPTH)
    ) u_bank (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_build_ram       (build_ram),
        .i_build_cache     (build_cache),
        .i_build_row       (build_row_r),
        .i_push_valid      (bank_push_valid[b]),
        .i_push_row        (bank_push_row[b]),
        .o_cand_valid      (cand_valid[b]),
        .o_cand_row        (cand_row[b]),
        .i_take            (take[b]),
        .i_claim_grant     (claim_grant[b]),
        .o_claim_want      (claim_want[b]),
        .o_claim_low       (claim_low[b]),
        .o_claim           (claim[b]),
        .o_claim_row       (claim_row[b]),
        .i_claim_owned     (own_owned[b]),
        .o_dbl_alloc       (bank_dbl_alloc[b]),
        .o_dbl_row         (bank_dbl_row[b]),
        .o_held_cand_valid (held_cand_valid[b]),
        .o_held_cand_row   (held_cand_row[b]),
        .o_held_claim_valid(held_claim_valid[b]),
        .o_held_claim_row  (held_claim_row[b]),
        .o_ram_wr          (bank_ram_wr[b]),
        .i_inj_en          (bank_inj_en[b]),
        .i_inj_mask        (inj_mask_r),
        .o_level_nxt       (bank_level_nxt[b]),
        .o_free_cnt        (bank_free_cnt[b]),
        .o_corr            (bank_corr[b]),
        .o_uncorr          (bank_uncorr[b]),
        .o_err_addr        (bank_err_addr[b])
    );

    stf_fcm_own u_own (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_build    (build_ram || build_cache),
        .o_ready    (own_ready[b]),
        .i_clr_valid(own_clr[b]),
        .i_set_valid(claim[b]),
        .i_row      (own_row[b]),
        .o_owned    (own_owned[b]),
        .o_cnt      (own_cnt_bank[b]),
        .o_audit_err(own_audit_err[b])
    );

    // The claim in M holds its row only if it finds the bit clear
    assign held_claim_ok[b] = held_claim_valid[b] && !own_owned[b];
  end

  always_comb begin
    alloc_cnt = '0;
    for (int b = 0; b < NUM_BANKS; b++) alloc_cnt = alloc_cnt + cnt_t'(own_cnt_bank[b]);
  end
  assign sweep_err = |own_audit_err;

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------
  // Freed cells count as free from S2, off the ownership lookup's path
  always_comb begin
    n_free_s2 = '0;
    for (int k = 0; k < FREE_PORTS; k++) begin
      n_free_s2 = n_free_s2 + ADD_W'(s2_valid_r[k]);
    end
    n_alloc = '0;
    for (int p = 0; p < NUM_PIPES; p++) n_alloc = n_alloc + ALLOC_W'(alloc[p]);
    n_corr = '0;
    n_uncorr = '0;
    n_dbl_alloc = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      n_corr = n_corr + ECC_CNT_W'(bank_corr[b]);
      n_uncorr = n_uncorr + ECC_CNT_W'(bank_uncorr[b]);
      n_dbl_alloc = n_dbl_alloc + ECC_CNT_W'(bank_dbl_alloc[b]);
    end
    // Cells this unit holds and the bitmap counts: pre-allocated, candidates, and frees
    // not yet cleared: those in M, and those in S1 that M finds set (n_m_ok, added to the
    // sum one cycle later)
    own_cnt = '0;
    n_m_ok  = '0;
    for (int k = 0; k < FREE_PORTS; k++) begin
      own_cnt = own_cnt + OWN_W'(m_ok[k]);
      n_m_ok  = n_m_ok + ADD_W'(m_ok[k]);
    end
    for (int p = 0; p < NUM_PIPES; p++) begin
      own_cnt = own_cnt + OWN_W'(pa_head_valid_r[p]) + OWN_W'(pa_next_valid_r[p]);
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      own_cnt = own_cnt + OWN_W'($countones(held_cand_valid[b]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_total_r <= '0;
    end else begin
      free_total_r <= free_total_r + cnt_t'(n_free_s2) - cnt_t'(n_alloc) - cnt_t'(n_uncorr) -
          cnt_t'(n_dbl_alloc) + ((build_ram || build_cache) ? cnt_t'(NUM_BANKS) : '0);
    end
  end

  // Holders' audit: free + held + LEAKED = cells. Snapshot, partial sums, compare; a
  // mismatch is counted once, when it has stood AUDIT_SETTLE cycles with one value
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_ext_a_r <= '0;
      snap_ext_b_r <= '0;
      snap_alloc_r <= '0;
      snap_own_r <= '0;
      snap_leak_r <= '0;
      snap_valid_r <= 1'b0;
      held_sum_r <= '0;
      held_alloc_r <= '0;
      sum_valid_r <= 1'b0;
      uncorr_lost_r <= '0;
    end else begin
      snap_ext_a_r <= HELD_W'(i_held_ing[0]) + HELD_W'(i_held_ing[1]) + HELD_W'(i_held_qm);
      snap_ext_b_r <= HELD_W'(i_held_rd[0]) + HELD_W'(i_held_rd[1]) + HELD_W'(i_held_mcr);
      snap_alloc_r <= HELD_W'(alloc_cnt);
      snap_own_r <= HELD_W'(own_cnt);
      // Cells discarded here are in LEAKED but not allocated (modulo arithmetic)
      snap_leak_r <= HELD_W'(i_leaked) - HELD_W'(uncorr_lost_r);
      snap_valid_r <= init_done_r;
      held_sum_r <= snap_ext_a_r + snap_ext_b_r + snap_own_r + snap_leak_r + HELD_W'(n_m_ok);
      held_alloc_r <= snap_alloc_r;
      sum_valid_r <= snap_valid_r;
      uncorr_lost_r <= uncorr_lost_r + cnt_t'(n_uncorr);
    end
  end

  assign held_diff = held_alloc_r - held_sum_r;
  assign held_mis  = sum_valid_r && (held_diff != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mis_diff_r <= '0;
      mis_age_r <= '0;
      mis_counted_r <= 1'b0;
      held_err_r <= 1'b0;
    end else begin
      held_err_r <= 1'b0;
      if (!held_mis) begin
        mis_age_r <= '0;
        mis_counted_r <= 1'b0;
      end else if (held_diff != mis_diff_r) begin
        mis_diff_r <= held_diff;  // a new value: time it again
        mis_age_r <= '0;
        mis_counted_r <= 1'b0;
      end else if (int'(mis_age_r) < AUDIT_SETTLE) begin
        mis_age_r <= mis_age_r + 1'b1;
      end else if (!mis_counted_r) begin
        held_err_r <= 1'b1;
        mis_counted_r <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Error injection and events
  // ---------------------------------------------------------------------------
  assign unused_cfg = ^i_cfg;  // only the injector fields are used here

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_pend_r <= 1'b0;
      inj_mask_r <= '0;
    end else if (i_cfg.inj_arm && (i_cfg.inj_mem == MEM_FREE)) begin
      inj_pend_r <= 1'b1;
      inj_mask_r <= i_cfg.inj_mask;
    end else if (inj_apply) begin
      inj_pend_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_dbl_free_r <= '0;
      evt_dbl_alloc_r <= '0;
      evt_ptr_r <= '0;
      evt_inj_done_r <= 1'b0;
      ecc_evt_r <= '0;
    end else begin
      logic found;
      evt_dbl_free_r  <= 3'($countones(m_dbl));
      evt_dbl_alloc_r <= (BANK_W + 1)'($countones(bank_dbl_alloc));
      evt_inj_done_r  <= inj_apply;
      // One pointer a cycle: the first refused free, else the lowest bank's refusal
      found = 1'b0;
      for (int k = 0; k < FREE_PORTS; k++) begin
        if (m_dbl[k] && !found) begin
          evt_ptr_r <= m_ptr_r[k];
          found = 1'b1;
        end
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (bank_dbl_alloc[b] && !found) begin
          evt_ptr_r <= '{row: bank_dbl_row[b], bank: BANK_W'(b)};
          found = 1'b1;
        end
      end
      ecc_evt_r.corr   <= n_corr;
      ecc_evt_r.uncorr <= n_uncorr;
      found = 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if ((bank_corr[b] || bank_uncorr[b]) && !found) begin
          ecc_evt_r.addr <= NODE_W'({bank_err_addr[b], BANK_W'(b)});
          found = 1'b1;
        end
      end
    end
  end

  always_comb begin
    o_evt = '0;
    o_evt.dbl_free = evt_dbl_free_r;
    o_evt.dbl_alloc = evt_dbl_alloc_r;
    o_evt.ptr = evt_ptr_r;
    o_evt.audit_err = sweep_err || held_err_r;
    o_evt.inj_done = evt_inj_done_r;
    o_evt.free_cells = free_total_r;
  end
  assign o_ecc_evt = ecc_evt_r;

  logic leak_valid_r;
  cnt_t leak_cells_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      leak_valid_r <= 1'b0;
      leak_cells_r <= '0;
    end else begin
      leak_valid_r <= (n_uncorr != '0);
      leak_cells_r <= cnt_t'(n_uncorr);
    end
  end
  assign o_leak_valid = leak_valid_r;
  assign o_leak_cells = leak_cells_r;

`ifndef SYNTHESIS
  cnt_t lost_r;  // pointers dropped: uncorrectable words and refused duplicates
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) lost_r <= '0;
    else lost_r <= lost_r + cnt_t'(n_uncorr) + cnt_t'(n_dbl_alloc);
  end

  a_banks_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (held_bank[0] & held_bank[1]) == '0);
  a_alloc_banks_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    alloc[0] && alloc[1] |-> alloc_ptr[0].bank != alloc_ptr[1].bank);
  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_pipe_chk
    a_pa_compact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pa_next_valid_r[p] |-> pa_head_valid_r[p]);
    a_pa_distinct :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pa_head_valid_r[p] && pa_next_valid_r[p] |-> pa_head_r[p] != pa_next_r[p]);
    // Input side: stf_ing pops only a valid head, and only while holding
    a_pop_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pa_pop[p] |-> pa_head_valid_r[p] && i_pa_hold[p]);
    // Sources hold a refused free
    a_rd_free_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_free_valid[p] && !o_rd_free_ready[p] |=> i_rd_free_valid[p] &&
          $stable(
        i_rd_free[p]
    ));
    a_ing_free_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ing_free_valid[p] && !o_ing_free_ready[p] |=> i_ing_free_valid[p] &&
          $stable(
        i_ing_free[p]
    ));
    a_mcr_free_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mcr_free_valid[p] && !o_mcr_free_ready[p] |=> i_mcr_free_valid[p] &&
          $stable(
        i_mcr_free[p]
    ));
    a_mcr_shares :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mcr_free_ready[p] |-> !i_ing_free_valid[p]);
    a_ret_only_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ret[p] |-> !i_pa_hold[p] && !alloc[p]);
  end
  a_no_free_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !init_done_r |-> !room_r && (s1_valid_r == '0) && (pa_head_valid_r == '0));
  // Free plus allocated is the total, less the dropped pointers and the frees in S2;
  // the candidates are claimed (allocated) and still counted free
  a_cells_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    init_done_r |-> int'(free_total_r) + int'(alloc_cnt) + int'(lost_r) + int'(n_free_s2) ==
        NUM_CELLS + cand_total());
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_chk
    // One bitmap operation a bank a cycle
    a_one_free_a_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(bank_s1_hits_nxt[b]) <= 1);
    a_claim_after_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(claim[b] && own_clr[b]));
  end
  a_free_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(free_total_r) == sum_free_cnt());
  a_inj_one_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(bank_inj_en) <= 1);

  function automatic int cand_total();
    int sum;
    sum = 0;
    for (int b = 0; b < NUM_BANKS; b++) sum += $countones(held_cand_valid[b]);
    return sum;
  endfunction

  function automatic int sum_free_cnt();
    int sum;
    sum = 0;
    for (int b = 0; b < NUM_BANKS; b++) sum += int'(bank_free_cnt[b]);
    return sum;
  endfunction
`endif

endmodule
