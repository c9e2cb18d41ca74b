// Unit testbench of stf_fcm: both pipes allocating at full rate and random frees on all
// four ports, checked every cycle against a cell-ownership model.

module tb_stf_fcm;
  import stf_pkg::*;

  localparam int FREE_SRC = 3 * NUM_PIPES;  // rd[p], ing[p], mcr[p]
  localparam int SRC_RD = 0;
  localparam int SRC_ING = NUM_PIPES;
  localparam int SRC_MCR = 2 * NUM_PIPES;
  localparam int SETTLE = 16;  // a cell_idx freed this long ago must be allocatable
  localparam int SETTLED_MIN = 4;  // cells a bank needs to count as able to allocate
  localparam int REFILL_BOUND = 4;  // cycles from hold rising to both entries valid
  localparam int RETURN_BOUND = 5;  // cycles of hold low until both entries returned
  localparam int RANK_TOL = 12;  // free-count lag between model and the rank
  localparam int SWEEP = NUM_CELLS / 64;
  localparam int TIMEOUT = 600000;
  localparam int AUDIT_HOLD = 200;  // cycles a holder count is kept off
  localparam int STORM_CYCLES = 2000;
  localparam int STORM_USE_PCT = 90;
  localparam logic [SECDED_MAX-1:0] MASK_CORR = 8'h01;
  localparam logic [SECDED_MAX-1:0] MASK_UNCORR = 8'h03;
  // Code word of data bit 3 alone (Hamming positions 1, 2, 4, 7, overall parity 0): the
  // spilled word decodes clean as row ^ 8, a duplicate on that bank's list
  localparam logic [SECDED_MAX-1:0] MASK_DUP = 8'h4B;

  typedef enum logic [1:0] {
    C_FREE,  // on the free lists (or in flight to them)
    C_PA,    // in a pre-allocation FIFO
    C_HELD,  // popped, held by the testbench
    C_OUT    // presented on a free port
  } cell_state_e;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic init_done;
  logic [NUM_PIPES-1:0] pa_head_valid;
  cell_ptr_t [NUM_PIPES-1:0] pa_head;
  logic [NUM_PIPES-1:0] pa_next_valid;
  cell_ptr_t [NUM_PIPES-1:0] pa_next;
  logic [NUM_PIPES-1:0] pa_pop;
  logic [NUM_PIPES-1:0] pa_hold;
  logic [NUM_PIPES-1:0] rd_free_valid;
  cell_ptr_t [NUM_PIPES-1:0] rd_free;
  logic [NUM_PIPES-1:0] rd_free_ready;
  logic [NUM_PIPES-1:0] ing_free_valid;
  cell_ptr_t [NUM_PIPES-1:0] ing_free;
  logic [NUM_PIPES-1:0] ing_free_ready;
  logic [NUM_PIPES-1:0] mcr_free_valid;
  cell_ptr_t [NUM_PIPES-1:0] mcr_free;
  logic [NUM_PIPES-1:0] mcr_free_ready;
  logic [NUM_BANKS-1:0] rq_busy;
  cnt_t [NUM_PIPES-1:0] held_ing;
  cnt_t held_qm;
  cnt_t [NUM_PIPES-1:0] held_rd;
  cnt_t held_mcr;
  fcm_evt_t evt;
  ecc_evt_t ecc_evt;

  stf_fcm dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .o_init_done     (init_done),
      .o_pa_head_valid (pa_head_valid),
      .o_pa_head       (pa_head),
      .o_pa_next_valid (pa_next_valid),
      .o_pa_next       (pa_next),
      .i_pa_pop        (pa_pop),
      .i_pa_hold       (pa_hold),
      .i_rd_free_valid (rd_free_valid),
      .i_rd_free       (rd_free),
      .o_rd_free_ready (rd_free_ready),
      .i_ing_free_valid(ing_free_valid),
      .i_ing_free      (ing_free),
      .o_ing_free_ready(ing_free_ready),
      .i_mcr_free_valid(mcr_free_valid),
      .i_mcr_free      (mcr_free),
      .o_mcr_free_ready(mcr_free_ready),
      .i_rq_busy       (rq_busy),
      .i_held_ing      (held_ing),
      .i_held_qm       (held_qm),
      .i_held_rd       (held_rd),
      .i_held_mcr      (held_mcr),
      .i_leaked        (leaked),
      .o_evt           (evt),
      .o_ecc_evt       (ecc_evt),
      .o_leak_valid    (leak_valid),
      .o_leak_cells    (leak_cells)
  );

  // LEAKED as stf_adm keeps it: the sum of the leak reports
  logic leak_valid;
  cnt_t leak_cells;
  cnt_t leaked;
  always_ff @(posedge clk) begin
    if (!rst_n) leaked <= '0;
    else if (leak_valid) leaked <= leaked + leak_cells;
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  cell_state_e cstate[NUM_CELLS];
  int freed_at[NUM_CELLS];
  bit settled[NUM_CELLS];
  int settled_cnt[NUM_BANKS];
  int bank_free[NUM_BANKS];
  int pool[NUM_CELLS];  // held cells, not presented
  int pool_pos[NUM_CELLS];
  int pool_n;
  int recent_cell[$];  // freed cells not yet settled, in free order
  int recent_time[$];
  int n_notfree;
  int held_total;
  int lost;
  int frees_prev;  // legit frees and returns of cycles t-1 to t-3: not yet counted free
  int frees_prev2;
  int frees_prev3;
  int returned_prev;
  int returned_prev2;
  int cycle;
  bit model_on;

  // Previous cycle's FIFOs and inputs
  int prev_cells[NUM_PIPES][$];
  bit [NUM_PIPES-1:0] prev_pop;
  bit [NUM_PIPES-1:0] prev_hold;
  bit [NUM_PIPES-1:0][REFILL_BOUND-1:0] hold_hist;
  bit [NUM_PIPES-1:0][RETURN_BOUND-1:0] idle_hist;
  bit [NUM_PIPES-1:0][REFILL_BOUND-1:0] short_pop_hist;  // popped without a next
  logic [1:0][NUM_BANKS-1:0] busy_hist;

  // Free sources
  bit src_valid[FREE_SRC];
  int src_cell[FREE_SRC];

  // Knobs
  int pop_prob;
  int free_prob_lo;
  int free_prob_hi;
  int pool_target;
  bit frees_on;
  bit [NUM_PIPES-1:0] hold_knob;
  bit [NUM_PIPES-1:0] pop_force;
  bit [NUM_PIPES-1:0] pop_forced;
  int busy_mode;
  int busy_left;
  int held_offset;
  bit audit_allow;
  bit dup_allow;
  bit ecc_allow;
  int storm_bank;  // >= 0: every free port presents a cell of this bank
  int n_storm_frees;
  int n_storm_allocs;
  int src_taken[FREE_SRC];  // frees taken from each source

  // Expected and seen events
  int exp_dbl_free_cycle[$];
  int exp_dbl_free_cell[$];
  int last_free_cell;
  int last_free_cycle;
  int n_dbl_free_seen;
  int n_dbl_alloc_seen;
  int n_corr_seen;
  int n_uncorr_seen;
  int n_inj_done;
  int n_audit_seen;
  int n_allocs;
  int n_frees;
  int n_returns;
  int n_soft_checked;
  int n_ready_low;
  int n_measured;
  bit measure;  // count cycles with the free ports not ready
  bit dbl_alloc_prev;  // a refused candidate left its bank without one for a cycle

  function automatic int bank_of(int cell_idx);
    return cell_idx % NUM_BANKS;
  endfunction

  function automatic int ptr_id(cell_ptr_t ptr);
    return int'(ptr);
  endfunction

  function automatic void fail(string msg);
    $fatal(1, "tb_stf_fcm: cycle %0d: %s", cycle, msg);
  endfunction

  function automatic void pool_add(int cell_idx);
    pool[pool_n] = cell_idx;
    pool_pos[cell_idx] = pool_n;
    pool_n++;
  endfunction

  function automatic void pool_remove(int cell_idx);
    int pos;
    pos = pool_pos[cell_idx];
    pool_n--;
    pool[pos] = pool[pool_n];
    pool_pos[pool[pos]] = pos;
  endfunction

  function automatic void model_reset();
    for (int c = 0; c < NUM_CELLS; c++) begin
      cstate[c]   = C_FREE;
      freed_at[c] = -SETTLE;
      settled[c]  = 1'b1;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      settled_cnt[b] = ROWS_PER_BANK;
      bank_free[b]   = ROWS_PER_BANK;
    end
    pool_n = 0;
    recent_cell.delete();
    recent_time.delete();
    n_notfree = 0;
    held_total = 0;
    lost = 0;
    frees_prev = 0;
    frees_prev2 = 0;
    frees_prev3 = 0;
    returned_prev = 0;
    returned_prev2 = 0;
    for (int p = 0; p < NUM_PIPES; p++) prev_cells[p].delete();
    prev_pop = '0;
    prev_hold = '0;
    hold_hist = '0;
    idle_hist = '0;
    short_pop_hist = '0;
    busy_hist = {2{rq_busy}};  // held through reset and the build
    exp_dbl_free_cycle.delete();
    exp_dbl_free_cell.delete();
    last_free_cell = -1;
    for (int s = 0; s < FREE_SRC; s++) src_valid[s] = 1'b0;
  endfunction

  function automatic void to_pa(int cell_idx);
    if (cstate[cell_idx] != C_FREE) fail($sformatf("cell %0d allocated while not free", cell_idx));
    cstate[cell_idx] = C_PA;
    n_notfree++;
    bank_free[bank_of(cell_idx)]--;
    if (bank_of(cell_idx) == storm_bank) n_storm_allocs++;
    if (settled[cell_idx]) begin
      settled[cell_idx] = 1'b0;
      settled_cnt[bank_of(cell_idx)]--;
    end
    n_allocs++;
  endfunction

  function automatic void to_free(int cell_idx);
    cstate[cell_idx] = C_FREE;
    n_notfree--;
    bank_free[bank_of(cell_idx)]++;
    freed_at[cell_idx] = cycle;
    recent_cell.push_back(cell_idx);
    recent_time.push_back(cycle);
  endfunction

  function automatic void age_settled();
    while (recent_time.size() > 0 && recent_time[0] <= cycle - SETTLE) begin
      int cell_idx;
      cell_idx = recent_cell.pop_front();
      if (cstate[cell_idx] == C_FREE && freed_at[cell_idx] == recent_time[0] && !settled[cell_idx]) begin
        settled[cell_idx] = 1'b1;
        settled_cnt[bank_of(cell_idx)]++;
      end
      void'(recent_time.pop_front());
    end
  endfunction

  function automatic int able_banks();
    int n;
    n = 0;
    for (int b = 0; b < NUM_BANKS; b++) if (settled_cnt[b] >= SETTLED_MIN + lost) n++;
    return n;
  endfunction

  function automatic bit src_ready(int s);
    if (s < SRC_ING) return rd_free_ready[s-SRC_RD];
    if (s < SRC_MCR) return ing_free_ready[s-SRC_ING];
    return mcr_free_ready[s-SRC_MCR];
  endfunction

  // Steering of a cell allocated by pipe p in the previous cycle
  function automatic void check_steering(int p, int cell_idx, int pipe0_bank);
    logic [NUM_BANKS-1:0] allowed;
    logic [NUM_BANKS-1:0] busy;
    int b;
    int best_free;
    b = bank_of(cell_idx);
    busy = busy_hist[1];  // the rank used in cycle t-1 was taken from busy in t-2
    allowed = '1;
    for (int q = 0; q < NUM_PIPES; q++) begin
      if (q != p) foreach (prev_cells[q][i]) allowed[bank_of(prev_cells[q][i])] = 1'b0;
    end
    if (p == 1 && pipe0_bank >= 0) allowed[pipe0_bank] = 1'b0;
    if (!allowed[b])
      fail($sformatf("pipe %0d took cell %0d in a bank of the other pipe", p, cell_idx));
    if (dbl_alloc_prev) return;
    best_free = 0;
    for (int j = 0; j < NUM_BANKS; j++) begin
      if (allowed[j] && settled_cnt[j] >= 2 * SETTLED_MIN + lost) begin
        if (busy[b] && !busy[j]) begin
          fail($sformatf("pipe %0d took busy bank %0d while bank %0d was idle", p, b, j));
        end
        if (busy[j] == busy[b] && bank_free[j] > best_free) best_free = bank_free[j];
        if (busy[j] != busy[b]) n_soft_checked++;
      end
    end
    if (bank_free[b] + 1 + RANK_TOL < best_free) begin
      fail($sformatf(
           "pipe %0d took bank %0d with %0d free cells, another had %0d",
           p,
           b,
           bank_free[b] + 1,
           best_free
           ));
    end
  endfunction

  function automatic bit fifo_match(const ref int cur[$], const ref int rem[$], input int skip);
    if (cur.size() < rem.size() - skip) return 1'b0;
    for (int i = skip; i < rem.size(); i++) if (cur[i-skip] != rem[i]) return 1'b0;
    return 1'b1;
  endfunction

  // FIFO transition from the previous cycle; returns cells returned in that cycle
  function automatic int step_pa();
    int returned;
    int pipe0_bank;
    returned   = 0;
    pipe0_bank = -1;
    for (int p = 0; p < NUM_PIPES; p++) begin
      int rem  [$];
      int cur  [$];
      int skip;
      bit ok;
      rem = prev_cells[p];
      if (prev_pop[p]) void'(rem.pop_front());  // already moved to the testbench
      if (pa_next_valid[p] && !pa_head_valid[p]) fail("next valid without head");
      if (pa_head_valid[p]) cur.push_back(ptr_id(pa_head[p]));
      if (pa_next_valid[p]) cur.push_back(ptr_id(pa_next[p]));
      // cur = rem[skip:] followed by at most one new cell; skip = 1 is a return
      skip = 0;
      ok   = fifo_match(cur, rem, 0);
      if (!ok && !prev_hold[p] && !prev_pop[p] && rem.size() > 0) begin
        skip = 1;
        ok   = fifo_match(cur, rem, 1);
      end
      if (!ok) fail($sformatf("pipe %0d FIFO: unexpected head/next", p));
      if (skip == 1) begin
        to_free(rem[0]);
        returned++;
        n_returns++;
      end
      if (cur.size() > rem.size() - skip) begin
        int cell_idx;
        if (cur.size() - (rem.size() - skip) > 1) fail("two allocations in one cycle");
        if (!prev_hold[p]) fail($sformatf("pipe %0d allocated while hold was low", p));
        cell_idx = cur[cur.size()-1];
        to_pa(cell_idx);
        check_steering(p, cell_idx, pipe0_bank);
        if (p == 0) pipe0_bank = bank_of(cell_idx);
      end
    end
    return returned;
  endfunction

  function automatic void step_events();
    if (exp_dbl_free_cycle.size() > 0 && exp_dbl_free_cycle[0] < cycle) begin
      fail("double free not reported");
    end
    if (evt.dbl_free) begin
      if (exp_dbl_free_cycle.size() == 0 || exp_dbl_free_cycle[0] != cycle) begin
        fail("unexpected double free report");
      end
      if (ptr_id(evt.ptr) != exp_dbl_free_cell[0]) fail("double free reported wrong cell");
      void'(exp_dbl_free_cycle.pop_front());
      void'(exp_dbl_free_cell.pop_front());
      n_dbl_free_seen++;
    end
    if (evt.dbl_alloc) begin
      if (!dup_allow) fail("unexpected double allocation report");
      if (!evt.dbl_free && cstate[ptr_id(evt.ptr)] == C_FREE) begin
        fail("double allocation reported for a cell nobody owns");
      end
      n_dbl_alloc_seen++;
      lost++;
    end
    if (ecc_evt.corr != '0 || ecc_evt.uncorr != '0) begin
      if (!ecc_allow) fail("ECC event without injection");
      n_corr_seen += int'(ecc_evt.corr);
      n_uncorr_seen += int'(ecc_evt.uncorr);
      lost += int'(ecc_evt.uncorr);
    end
    if (evt.audit_err) begin
      if (!audit_allow) fail("audit mismatch");
      n_audit_seen++;
    end
    if (evt.inj_done) n_inj_done++;
  endfunction

  function automatic void step_frees();
    int frees_now;
    frees_now = 0;
    // Slot order of the DUT: rd[0], rd[1], then ing/mcr of pipe 0, of pipe 1
    for (int slot = 0; slot < 2 * NUM_PIPES; slot++) begin
      int srcs [2];
      int nsrc;
      if (slot < NUM_PIPES) begin
        srcs[0] = SRC_RD + slot;
        nsrc = 1;
      end else begin
        srcs[0] = SRC_ING + slot - NUM_PIPES;
        srcs[1] = SRC_MCR + slot - NUM_PIPES;
        nsrc = 2;
        if (mcr_free_valid[slot-NUM_PIPES] && mcr_free_ready[slot-NUM_PIPES] &&
            ing_free_valid[slot-NUM_PIPES]) begin
          fail("stf_mcr free taken while stf_ing presents one");
        end
      end
      for (int i = 0; i < nsrc; i++) begin
        int s;
        int cell_idx;
        s = srcs[i];
        if (!(src_valid[s] && src_ready(s))) continue;
        cell_idx = src_cell[s];
        src_valid[s] = 1'b0;
        src_taken[s]++;
        if (cstate[cell_idx] == C_OUT) begin
          if (bank_of(cell_idx) == storm_bank) n_storm_frees++;
          to_free(cell_idx);
          held_total--;
          frees_now++;
          n_frees++;
          last_free_cell  = cell_idx;
          last_free_cycle = cycle;
        end else if (cstate[cell_idx] == C_FREE) begin
          exp_dbl_free_cycle.push_back(cycle + 3);
          exp_dbl_free_cell.push_back(cell_idx);
        end else begin
          fail("testbench freed a cell it does not hold");
        end
      end
    end
    frees_prev3 = frees_prev2;
    frees_prev2 = frees_prev;
    frees_prev  = frees_now;
  endfunction

  // ---------------------------------------------------------------------------
  // Checker: every cycle, on the values of the cycle that ends
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n || !model_on) begin
      if (rst_n && !init_done) begin
        if (rd_free_ready != '0 || ing_free_ready != '0 || mcr_free_ready != '0) begin
          fail("free port ready before init");
        end
        if (pa_head_valid != '0) fail("pre-allocation before init");
      end
    end else begin
      int returned;
      int expect_free;
      logic [NUM_BANKS-1:0] banks0;
      logic [NUM_BANKS-1:0] banks1;
      cycle++;
      if (cycle > TIMEOUT) fail("timeout");
      returned = step_pa();
      dbl_alloc_prev = (evt.dbl_alloc != '0);
      step_events();
      // Free plus in use equals the total; frees of the last three cycles are in flight
      expect_free = NUM_CELLS - n_notfree - frees_prev - frees_prev2 - frees_prev3 - returned -
          returned_prev - returned_prev2 - lost;
      returned_prev2 = returned_prev;
      returned_prev = returned;
      if (int'(evt.free_cells) != expect_free) begin
        fail($sformatf("free_cells %0d, model %0d", evt.free_cells, expect_free));
      end
      // The banks held by the two pipes are disjoint
      banks0 = '0;
      banks1 = '0;
      if (pa_head_valid[0]) banks0[pa_head[0].bank] = 1'b1;
      if (pa_next_valid[0]) banks0[pa_next[0].bank] = 1'b1;
      if (pa_head_valid[1]) banks1[pa_head[1].bank] = 1'b1;
      if (pa_next_valid[1]) banks1[pa_next[1].bank] = 1'b1;
      if ((banks0 & banks1) != '0) fail("pipes hold cells of the same bank");
      // Refill: hold high for REFILL_BOUND cycles and cells to spare -> both entries
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (hold_hist[p] == '1 && short_pop_hist[p] == '0 && able_banks() >= 4 &&
            !(pa_head_valid[p] && pa_next_valid[p])) begin
          fail($sformatf("pipe %0d not refilled within %0d cycles", p, REFILL_BOUND));
        end
        if (idle_hist[p] == '1 && pa_head_valid[p]) begin
          fail($sformatf("pipe %0d kept its cells with hold low", p));
        end
      end
      if (measure) begin
        n_measured++;
        if (!rd_free_ready[0]) n_ready_low++;
      end
      step_frees();
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (pa_pop[p]) begin
          int cell_idx;
          if (!pa_head_valid[p]) fail("testbench popped an empty FIFO");
          cell_idx = ptr_id(pa_head[p]);
          cstate[cell_idx] = C_HELD;
          pool_add(cell_idx);
          held_total++;
        end
        prev_cells[p].delete();
        if (pa_head_valid[p]) prev_cells[p].push_back(ptr_id(pa_head[p]));
        if (pa_next_valid[p]) prev_cells[p].push_back(ptr_id(pa_next[p]));
        hold_hist[p] = {hold_hist[p][REFILL_BOUND-2:0], pa_hold[p]};
        short_pop_hist[p] = {short_pop_hist[p][REFILL_BOUND-2:0], pa_pop[p] && !pa_next_valid[p]};
        idle_hist[p] = {
          idle_hist[p][RETURN_BOUND-2:0], !pa_hold[p] && !ing_free_valid[p] && rd_free_ready[0]
        };
      end
      prev_pop  = pa_pop;
      prev_hold = pa_hold;
      busy_hist = {busy_hist[0], rq_busy};
      age_settled();
    end
  end

  // ---------------------------------------------------------------------------
  // Driver: inputs of the next cycle, set at the falling edge
  // ---------------------------------------------------------------------------
  function automatic void present(int s, int cell_idx);
    src_valid[s] = 1'b1;
    src_cell[s]  = cell_idx;
  endfunction

  function automatic void drive();
    int prob;
    for (int p = 0; p < NUM_PIPES; p++) begin
      pa_hold[p] = hold_knob[p];
      if (pop_force[p]) pa_pop[p] = pop_forced[p] && pa_head_valid[p];
      // A beat that is not a frame's last needs both entries; at full rate that is all
      else
        pa_pop[p] = hold_knob[p] && pa_next_valid[p] && ($urandom_range(99) < pop_prob);
    end
    prob = (pool_n > pool_target) ? free_prob_hi : free_prob_lo;
    for (int s = 0; s < FREE_SRC; s++) begin
      bit idle_pipe;
      idle_pipe = (s >= SRC_ING && s < SRC_MCR) && !hold_knob[s-SRC_ING];
      if (storm_bank >= 0) begin
        // The four free ports: stf_rd and stf_ing of both pipes (stf_mcr waits for stf_ing)
        if (!src_valid[s] && !idle_pipe && s < SRC_MCR) begin
          int cell_idx;
          cell_idx = pool_cell_in_bank(storm_bank);
          if (cell_idx >= 0) begin
            pool_remove(cell_idx);
            cstate[cell_idx] = C_OUT;
            present(s, cell_idx);
          end
        end
      end else if (!src_valid[s] && frees_on && !idle_pipe && pool_n > 0 &&
                   $urandom_range(99) < prob) begin
        int cell_idx;
        cell_idx = pool[$urandom_range(pool_n-1)];
        pool_remove(cell_idx);
        cstate[cell_idx] = C_OUT;
        present(s, cell_idx);
      end
    end
    // Read-queue pattern, held for a random stretch
    if (busy_left == 0) begin
      busy_left = 8 + $urandom_range(24);
      case (busy_mode)
        0: rq_busy = '0;
        1: rq_busy = NUM_BANKS'($urandom) & NUM_BANKS'($urandom);
        default: begin
          rq_busy = '1;
          rq_busy[$urandom_range(NUM_BANKS-1)] = 1'b0;
        end
      endcase
    end
    busy_left--;
    apply_sources();
  endfunction

  function automatic void apply_sources();
    int total;
    for (int p = 0; p < NUM_PIPES; p++) begin
      rd_free_valid[p] = src_valid[SRC_RD+p];
      rd_free[p] = cell_ptr_t'(src_cell[SRC_RD+p]);
      ing_free_valid[p] = src_valid[SRC_ING+p];
      ing_free[p] = cell_ptr_t'(src_cell[SRC_ING+p]);
      mcr_free_valid[p] = src_valid[SRC_MCR+p];
      mcr_free[p] = cell_ptr_t'(src_cell[SRC_MCR+p]);
    end
    // Held count split over the holders, as at the top level
    total = held_total + held_offset;
    held_qm = cnt_t'(total / 2);
    held_rd[0] = cnt_t'(total / 8);
    held_rd[1] = cnt_t'(total / 16);
    held_mcr = cnt_t'(total / 32);
    held_ing[1] = cnt_t'(total / 64);
    held_ing[0] = cnt_t'(total - total / 2 - total / 8 - total / 16 - total / 32 - total / 64);
  endfunction

  task automatic cycles(int n);
    repeat (n) begin
      @(negedge clk);
      drive();
    end
  endtask

  task automatic wait_free_cells(int target, int limit);
    int waited;
    waited = 0;
    while (int'(evt.free_cells) > target) begin
      cycles(1);
      waited++;
      if (waited > limit) fail($sformatf("free_cells stuck at %0d", evt.free_cells));
    end
  endtask

  task automatic reset_dut();
    int wait_cycles;
    model_on = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    pa_pop = '0;
    pa_hold = '0;
    rd_free_valid = '0;
    ing_free_valid = '0;
    mcr_free_valid = '0;
    repeat (3) @(negedge clk);
    model_reset();
    rst_n = 1'b1;
    wait_cycles = 0;
    // init_done rises ROWS_PER_BANK cycles after reset
    while (!init_done) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > ROWS_PER_BANK + 1) fail("init_done late");
    end
    if (wait_cycles != ROWS_PER_BANK) fail($sformatf("init took %0d cycles", wait_cycles));
    if (int'(evt.free_cells) != NUM_CELLS) fail("free_cells wrong after init");
    model_on = 1'b1;
    drive();
  endtask

  // Random full-rate traffic with optional double frees
  task automatic traffic(int n, bit with_dbl);
    for (int i = 0; i < n; i++) begin
      cycles(1);
      if (with_dbl && ($urandom_range(299) == 0)) double_free();
    end
  endtask

  // Double free: a cell freed in the last cycle presented again, or one cell on two
  // ports in the same cycle
  task automatic double_free();
    if ($urandom_range(1) == 0) begin
      // Re-free of the cell freed in the cycle that just ended
      if (last_free_cell >= 0 && last_free_cycle == cycle && cstate[last_free_cell] == C_FREE &&
          !src_valid[SRC_RD] && rd_free_ready[0]) begin
        present(SRC_RD, last_free_cell);
        apply_sources();
      end
    end else if (pool_n > 0 && !src_valid[SRC_RD] && !src_valid[SRC_RD+1] && rd_free_ready[0]) begin
      int cell_idx;
      cell_idx = pool[$urandom_range(pool_n-1)];
      pool_remove(cell_idx);
      cstate[cell_idx] = C_OUT;
      present(SRC_RD, cell_idx);
      present(SRC_RD + 1, cell_idx);
      apply_sources();
    end
  endtask

  task automatic inject(logic [SECDED_MAX-1:0] mask);
    int done_before;
    int waited;
    done_before = n_inj_done;
    @(negedge clk);
    cfg.inj_arm  = 1'b1;
    cfg.inj_mem  = MEM_FREE;
    cfg.inj_mask = mask;
    drive();
    @(negedge clk);
    cfg.inj_arm = 1'b0;
    drive();
    waited = 0;
    while (n_inj_done == done_before) begin
      cycles(1);
      if (++waited > 20000) fail("injection never applied");
    end
  endtask

  // Free every held cell and return the pre-allocated ones
  task automatic drain_back();
    int waited;
    frees_on = 1'b1;
    free_prob_lo = 100;
    free_prob_hi = 100;
    pool_target = 0;
    hold_knob = '0;
    waited = 0;
    while (held_total != 0 || pa_head_valid != '0) begin
      cycles(1);
      if (++waited > NUM_CELLS) fail("cells not returned");
    end
    cycles(8);
  endtask

  function automatic logic [NUM_BANKS-1:0] pipe_banks(int p);
    logic [NUM_BANKS-1:0] banks;
    banks = '0;
    if (pa_head_valid[p]) banks[pa_head[p].bank] = 1'b1;
    if (pa_next_valid[p]) banks[pa_next[p].bank] = 1'b1;
    return banks;
  endfunction

  // A held cell of one bank, from a random start in the pool; -1 if none
  function automatic int pool_cell_in_bank(int b);
    int start;
    if (pool_n == 0) return -1;
    start = $urandom_range(pool_n - 1);
    for (int i = 0; i < pool_n; i++) begin
      if (bank_of(pool[(start+i)%pool_n]) == b) return pool[(start+i)%pool_n];
    end
    return -1;
  endfunction

  // Worst case of one bank's bitmap: all four free ports present cells of one bank every
  // cycle while both pipes allocate at full rate. The bank's bitmap takes one operation
  // a cycle, shared by its frees and its claims (one per cell it allocates); the slot
  // must be used in at least STORM_USE_PCT of the cycles. The longest wait of a free on
  // the four ports is reported: claims go first while the bank is allocated every cycle
  // (stf_mcr waits for stf_ing by design).
  task automatic bank_storm(int b, int n);
    int frees_before;
    int allocs_before;
    int waited[FREE_SRC];
    int taken[FREE_SRC];
    int wait_max;
    int used;
    frees_before = n_storm_frees;
    allocs_before = n_storm_allocs;
    storm_bank = b;
    for (int s = 0; s < FREE_SRC; s++) begin
      waited[s] = 0;
      taken[s]  = src_taken[s];
    end
    wait_max = 0;
    for (int i = 0; i < n; i++) begin
      cycles(1);
      for (int s = 0; s < FREE_SRC; s++) begin
        waited[s] = (src_valid[s] && src_taken[s] == taken[s]) ? waited[s] + 1 : 0;
        taken[s]  = src_taken[s];
        if (s < SRC_MCR && waited[s] > wait_max) wait_max = waited[s];
      end
    end
    storm_bank = -1;
    used = (n_storm_frees - frees_before) + (n_storm_allocs - allocs_before);
    $display("tb_stf_fcm: bank %0d storm: %0d frees, %0d allocations in %0d cycles, longest wait %0d",
             b, n_storm_frees - frees_before, n_storm_allocs - allocs_before, n, wait_max);
    if (100 * used < STORM_USE_PCT * n) begin
      fail($sformatf("bank %0d bitmap used in %0d of %0d cycles", b, used, n));
    end
  endtask

  function automatic int pool_cell_avoiding(logic [NUM_BANKS-1:0] banks);
    for (int i = 0; i < pool_n; i++) if (!banks[bank_of(pool[i])]) return pool[i];
    return -1;
  endfunction

  // Free one chosen held cell through rd[0] and wait for it to settle
  task automatic free_cell(int cell_idx);
    while (src_valid[SRC_RD]) cycles(1);
    pool_remove(cell_idx);
    cstate[cell_idx] = C_OUT;
    present(SRC_RD, cell_idx);
    apply_sources();
    cycles(SETTLE);
  endtask

  // Drain the lists, fill both FIFOs, free one cell, then both pipes want it in the
  // same cycle: exactly one gets it, pipe 0 unless the bank is pipe 1's
  task automatic last_cell();
    int allocs_before;
    int cell_idx;
    int waited;
    logic [NUM_BANKS-1:0] banks1;
    frees_on = 1'b0;
    hold_knob = '1;
    pop_force = '1;
    pop_forced = '1;
    waited = 0;
    while (evt.free_cells != '0) begin
      cycles(1);
      if (++waited > NUM_CELLS) fail("drain stuck");
    end
    pop_forced = '0;
    cycles(SETTLE);
    for (int p = 0; p < NUM_PIPES; p++) begin
      waited = 0;
      while (!(pa_head_valid[p] && pa_next_valid[p])) begin
        cell_idx = pool_cell_avoiding(pipe_banks(1 - p));
        if (cell_idx < 0) fail("no held cell outside the other pipe's banks");
        free_cell(cell_idx);
        if (++waited > 4) fail($sformatf("pipe %0d did not take a freed cell", p));
      end
    end
    if (evt.free_cells != '0) fail("a freed cell was not taken");
    cell_idx = pool_cell_avoiding(pipe_banks(0) | pipe_banks(1));
    if (cell_idx < 0) cell_idx = pool[0];
    free_cell(cell_idx);
    cycles(4);
    if (int'(evt.free_cells) != 1) fail("not exactly one free cell");
    banks1 = pipe_banks(1);
    allocs_before = n_allocs;
    @(negedge clk);
    pop_forced = '1;
    drive();
    @(negedge clk);
    pop_forced = '0;
    drive();
    cycles(REFILL_BOUND);
    if (n_allocs != allocs_before + 1) begin
      fail($sformatf("last cell: %0d allocations", n_allocs - allocs_before));
    end
    if (evt.free_cells != '0) fail("last cell not taken");
    if (!banks1[bank_of(cell_idx)] && !(pa_next_valid[0] && ptr_id(pa_next[0]) == cell_idx)) begin
      fail("pipe 0 did not get the last cell");
    end
    if (pa_next_valid == '1) fail("both pipes full with no cell left");
    pop_force = '0;
  endtask

  // Full drain (no frees) after the injections: every word of every list is read
  task automatic full_drain();
    int waited;
    frees_on = 1'b0;
    hold_knob = '1;
    pop_prob = 100;
    waited = 0;
    while (evt.free_cells != '0) begin
      cycles(1);
      if (++waited > NUM_CELLS) fail("full drain stuck");
    end
    cycles(SETTLE);
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    int audit_before;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_stf_fcm: seed %0d, %0d cells, %0d banks", seed, NUM_CELLS, NUM_BANKS);
    cfg = cfg_t'(0);
    cfg.inj_mem = MEM_NONE;
    rst_n = 1'b0;
    rq_busy = '0;
    model_on = 1'b0;
    cycle = 0;
    pop_prob = 100;
    free_prob_lo = 30;
    free_prob_hi = 90;
    pool_target = 64;
    frees_on = 1'b1;
    hold_knob = '1;
    pop_force = '0;
    pop_forced = '0;
    busy_mode = 1;
    busy_left = 0;
    held_offset = 0;
    audit_allow = 1'b0;
    dup_allow = 1'b0;
    ecc_allow = 1'b0;
    storm_bank = -1;
    for (int s = 0; s < FREE_SRC; s++) src_taken[s] = 0;
    n_storm_frees = 0;
    n_storm_allocs = 0;
    n_allocs = 0;
    n_frees = 0;
    n_returns = 0;
    n_soft_checked = 0;
    n_dbl_free_seen = 0;
    n_dbl_alloc_seen = 0;
    n_corr_seen = 0;
    n_uncorr_seen = 0;
    n_inj_done = 0;
    n_audit_seen = 0;
    n_ready_low = 0;
    n_measured = 0;
    measure = 1'b0;
    reset_dut();

    // Full rate: both pipes pop every cycle, frees on all ports, double frees
    measure = 1'b1;
    traffic(6000, 1'b1);
    measure = 1'b0;
    pool_target = NUM_CELLS / 2;
    traffic(NUM_CELLS / 2, 1'b1);
    pool_target = 64;
    busy_mode   = 2;
    traffic(3000, 1'b1);
    busy_mode = 0;
    traffic(1000, 1'b1);
    busy_mode = 1;

    // Hold low returns the cells; rising refills within REFILL_BOUND cycles
    for (int i = 0; i < 40; i++) begin
      int p;
      p = $urandom_range(NUM_PIPES - 1);
      hold_knob[p] = 1'b0;
      traffic(1 + $urandom_range(RETURN_BOUND + 8), 1'b0);
      hold_knob[p] = 1'b1;
      traffic(REFILL_BOUND + $urandom_range(16), 1'b0);
    end
    if (n_returns == 0) fail("no cell was returned");

    // The holders' audit catches a count that is off by one, and counts a standing
    // mismatch once per value (AUDIT_ERR: once per new mismatch)
    audit_before = n_audit_seen;
    audit_allow  = 1'b1;
    held_offset  = 1;
    traffic(AUDIT_HOLD, 1'b0);
    if (n_audit_seen == audit_before) fail("audit missed a holder count off by one");
    if (n_audit_seen != audit_before + 1) begin
      fail($sformatf("one standing mismatch counted %0d times", n_audit_seen - audit_before));
    end
    held_offset = 3;  // a new value: counted again, once
    traffic(AUDIT_HOLD, 1'b0);
    held_offset = 0;
    traffic(8, 1'b0);
    audit_allow = 1'b0;
    if (n_audit_seen != audit_before + 2) begin
      fail($sformatf("two mismatch values counted %0d times", n_audit_seen - audit_before));
    end
    traffic(2 * SWEEP, 1'b1);

    // One bank's bitmap at its worst case, then every bank's list in use again
    pool_target = NUM_CELLS / 2;
    traffic(NUM_CELLS / 2, 1'b0);
    bank_storm($urandom_range(NUM_BANKS - 1), STORM_CYCLES);
    pool_target = 64;
    traffic(2 * SWEEP, 1'b1);

    // The last free cell wanted by both pipes at frame start
    last_cell();
    drain_back();
    if (int'(evt.free_cells) != NUM_CELLS) fail("cells missing after the drain");

    // Free-list word errors: corrected, uncorrectable (leak), duplicate (refused)
    hold_knob   = '1;
    pool_target = NUM_CELLS / 2;
    traffic(NUM_CELLS / 2, 1'b0);
    ecc_allow = 1'b1;
    dup_allow = 1'b1;
    inject(MASK_CORR);
    inject(MASK_UNCORR);
    inject(MASK_DUP);
    full_drain();
    if (n_corr_seen != 1) fail($sformatf("%0d corrected errors, expected 1", n_corr_seen));
    if (n_uncorr_seen != 1) fail($sformatf("%0d uncorrectable, expected 1", n_uncorr_seen));
    if (n_dbl_alloc_seen != 1) fail($sformatf("%0d double allocations", n_dbl_alloc_seen));
    drain_back();
    if (int'(evt.free_cells) != NUM_CELLS - 2) fail("cell count wrong after the leaks");
    traffic(2 * SWEEP, 1'b0);

    // Reset under traffic, then traffic again from a clean build
    hold_knob   = '1;
    pool_target = 64;
    traffic(500, 1'b0);
    ecc_allow = 1'b0;
    dup_allow = 1'b0;
    reset_dut();
    traffic(3000, 1'b1);
    drain_back();
    traffic(2 * SWEEP, 1'b0);
    if (int'(evt.free_cells) != NUM_CELLS) fail("cells missing at the end");

    if (n_dbl_free_seen == 0) fail("no double free was exercised");
    if (n_soft_checked == 0) fail("soft steering never checked");
    $display("tb_stf_fcm: %0d allocations, %0d frees, %0d returns, %0d double frees", n_allocs,
             n_frees, n_returns, n_dbl_free_seen);
    $display("tb_stf_fcm: %0d soft-steering checks, ECC %0d/%0d, %0d double allocations",
             n_soft_checked, n_corr_seen, n_uncorr_seen, n_dbl_alloc_seen);
    $display("tb_stf_fcm: %0d cycles; at full rate, free ports not ready in %0d of %0d", cycle,
             n_ready_low, n_measured);
    $display("TEST PASS tb_stf_fcm");
    $finish;
  end

endmodule
