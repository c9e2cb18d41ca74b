// Per-PG counters of stf_adm: P and XOFF per {ingress port, TC}, HR per lossless slot,
// and the LL_USED and HR_USED totals with the HEADROOM-first split of lossless releases.
// Releases and the configuration are registered here; releases apply the cycle after.

module stf_adm_pg
  import stf_pkg::*;
(
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  tc_map_t                                  i_lossless_tc,
    input  logic        [     NUM_TC-1:0][CNT_W-1:0] i_xoff_th,
    input  logic        [     NUM_TC-1:0][CNT_W-1:0] i_xon_th,
    input  cnt_t                                     i_ll_pool,
    input  cnt_t                                     i_ll_floor,
    input  adm_pg_chg_t [  NUM_PIPES-1:0]            i_chg,
    input  adm_pg_rel_t [ADM_NUM_REL-1:0]            i_rel,
    // SOP decisions: PG of SOP cycle 2; its HR of cycle 2 and XOFF, registered (cycle 3)
    input  pg_t         [  NUM_PIPES-1:0]            i_sop_pg,
    output cnt_t        [  NUM_PIPES-1:0]            o_sop_hr,
    output logic        [  NUM_PIPES-1:0]            o_sop_xoff,
    // Registers, this cycle
    output logic        [     NUM_PG-1:0]            o_xoff,
    output cnt_t        [     NUM_PG-1:0]            o_hr,
    output cnt_t        [     NUM_PG-1:0]            o_p,
    // Totals as of the previous cycle's counters
    output cnt_t                                     o_ll_used,
    output cnt_t                                     o_hr_used
);

  // Each pipe's PGs (its ingress ports: the PG's top bit) form a bank. Lanes of a bank:
  // the release port of its own stf_ing, then those of stf_rd 0/1, stf_qm and stf_mcr.
  // The first BANK_HR_LANES release lossless cells too (HR); stf_mcr's touch P only. A
  // charge is a per-entry increment: the two pipes' charges never share a PG.
  // HR and XOFF are kept per lossless slot of a port: LOSSLESS_TC has at most ADM_LL_SLOTS
  // bits and changes only while no cell is LOSSLESS or HEADROOM (configuration rules), so
  // a lossy TC's HR is 0 and the slot of a TC holds still while any HR is nonzero.
  localparam int PGS_PER_BANK = NUM_PG / NUM_PIPES;
  localparam int PGB_W = PG_W - PIPE_W;
  localparam int SLOT_W = $clog2(ADM_LL_SLOTS);
  localparam int NUM_SLOTS = NUM_PORTS * ADM_LL_SLOTS;
  localparam int SLOTS_PER_BANK = NUM_SLOTS / NUM_PIPES;
  localparam int SLB_W = PPORT_W + SLOT_W;  // {local port, slot}
  localparam int BANK_LANES = ADM_NUM_REL - NUM_PIPES + 1;
  localparam int BANK_HR_LANES = ADM_NUM_QREL - NUM_PIPES + 1;
  localparam int CUT_LANE = ADM_REL_QM - NUM_PIPES + 1;  // the one lane with more than a frame
  localparam int TOT_W = CNT_W + 4;  // signed total of one cycle's lossless releases

  typedef logic signed [TOT_W-1:0] tot_t;
  typedef logic [PGB_W-1:0] bank_idx_t;
  typedef logic [SLB_W-1:0] slot_idx_t;

  cnt_t [NUM_PG-1:0] p_r;
  cnt_t [NUM_PG-1:0] p_nxt;
  adm_hr_t [NUM_PORTS-1:0][ADM_LL_SLOTS-1:0] hr_r;  // HR of each port's lossless slots
  adm_hr_t [NUM_PORTS-1:0][ADM_LL_SLOTS-1:0] hr_nxt;
  cnt_t [NUM_PG-1:0] hr_pg;  // HR per PG: its slot's when the TC is lossless, else 0
  logic [NUM_PG-1:0] xoff_r;
  cnt_t ll_used_r;
  cnt_t hr_used_r;

  // Release port of bank lane l
  function automatic int lane_port(input int bank, input int l);
    return (l == 0) ? bank : NUM_PIPES + l - 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Lossless slots: slot 0 holds the lowest TC of LOSSLESS_TC, slot 1 the highest. The
  // slot map and the slots' thresholds are registered: the counters and XOFF use the
  // previous cycle's, which for the counters is exact as no cell is LOSSLESS or HEADROOM
  // while the map moves.
  // ---------------------------------------------------------------------------
  tc_t [ADM_LL_SLOTS-1:0] slot_tc;
  logic [ADM_LL_SLOTS-1:0] slot_used;
  logic [NUM_TC-1:0][ADM_LL_SLOTS-1:0] tc_in_slot;  // lossless TC t is in slot s
  tc_map_t first_ll_tc;  // lowest bit of LOSSLESS_TC
  tc_map_t last_ll_tc;  // highest bit
  tc_t [ADM_LL_SLOTS-1:0] slot_tc_r;
  logic [ADM_LL_SLOTS-1:0] slot_used_r;
  logic [NUM_TC-1:0][ADM_LL_SLOTS-1:0] tc_in_slot_r;

  always_comb begin
    tc_map_t rev;
    tc_map_t rev_first;
    first_ll_tc = i_lossless_tc & (~i_lossless_tc + 1'b1);
    for (int t = 0; t < NUM_TC; t++) rev[t] = i_lossless_tc[NUM_TC-1-t];
    rev_first = rev & (~rev + 1'b1);
    for (int t = 0; t < NUM_TC; t++) last_ll_tc[t] = rev_first[NUM_TC-1-t];
    slot_tc = '0;
    for (int t = 0; t < NUM_TC; t++) begin
      if (first_ll_tc[t]) slot_tc[0] = slot_tc[0] | tc_t'(t);
      if (last_ll_tc[t]) slot_tc[1] = slot_tc[1] | tc_t'(t);
    end
    slot_used[0] = i_lossless_tc != '0;
    slot_used[1] = (i_lossless_tc & ~first_ll_tc) != '0;
    for (int t = 0; t < NUM_TC; t++) begin
      tc_in_slot[t][0] = first_ll_tc[t];
      tc_in_slot[t][1] = i_lossless_tc[t] && !first_ll_tc[t];
    end
  end

  // Slot of a lossless TC: 0 for the lowest, else 1
  function automatic logic [SLOT_W-1:0] tc_slot(input tc_t tc, input tc_t lowest);
    return SLOT_W'(tc != lowest);
  endfunction

  // {local port, slot} of a PG in its bank
  function automatic slot_idx_t pg_slot(input pport_t port, input tc_t tc, input tc_t lowest);
    return {port, tc_slot(tc, lowest)};
  endfunction

  // ---------------------------------------------------------------------------
  // Per-entry charges and the banks' lanes
  // ---------------------------------------------------------------------------
  logic [NUM_PG-1:0] p_inc;
  logic [NUM_SLOTS-1:0] hr_inc;  // a HEADROOM charge to the slot
  logic [NUM_PIPES-1:0][BANK_LANES-1:0] lane_p_valid;
  logic [NUM_PIPES-1:0][BANK_HR_LANES-1:0] lane_hr_valid;
  bank_idx_t [NUM_PIPES-1:0][BANK_LANES-1:0] lane_idx;
  slot_idx_t [NUM_PIPES-1:0][BANK_HR_LANES-1:0] lane_slot;
  cnt_t [NUM_PIPES-1:0][BANK_LANES-1:0] lane_p_n;
  cnt_t [NUM_PIPES-1:0][BANK_HR_LANES-1:0] lane_n;
  adm_hr_t [NUM_PIPES-1:0][BANK_HR_LANES-1:0] lane_take;

  adm_pg_rel_t [ADM_NUM_REL-1:0] rel_r;

  always_comb begin
    int r;
    for (int g = 0; g < NUM_PG; g++) begin
      p_inc[g] = 1'b0;
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (i_chg[p].valid && i_chg[p].pg == pg_t'(g)) p_inc[g] = 1'b1;
      end
    end
    // A pipe's charges are of its own ports' PGs
    for (int b = 0; b < NUM_PIPES; b++) begin
      for (int s = 0; s < SLOTS_PER_BANK; s++) begin
        hr_inc[b*SLOTS_PER_BANK+s] = i_chg[b].valid && i_chg[b].lossless && i_chg[b].headroom &&
            (pg_slot(pport_t'(i_chg[b].pg[TC_W+:PPORT_W]), tc_t'(i_chg[b].pg), slot_tc_r[0]) ==
            slot_idx_t'(s));
      end
    end
    for (int b = 0; b < NUM_PIPES; b++) begin
      for (int l = 0; l < BANK_LANES; l++) begin
        r = lane_port(b, l);
        lane_p_valid[b][l] = rel_r[r].p_valid && (rel_r[r].pg[PG_W-1-:PIPE_W] == PIPE_W'(b));
        lane_idx[b][l] = bank_idx_t'(rel_r[r].pg);
        lane_p_n[b][l] = rel_r[r].n;
        if (l < BANK_HR_LANES) begin
          lane_hr_valid[b][l] = rel_r[r].hr_valid && (rel_r[r].pg[PG_W-1-:PIPE_W] == PIPE_W'(b));
          lane_slot[b][l] =
              pg_slot(pport_t'(rel_r[r].pg[TC_W+:PPORT_W]), tc_t'(rel_r[r].pg), slot_tc_r[0]);
          lane_n[b][l] = rel_r[r].n;
        end
      end
    end
  end

  for (genvar b = 0; b < NUM_PIPES; b++) begin : g_bank
    stf_adm_tab #(
        .ENTRIES     (PGS_PER_BANK),
        .IDX_W       (PGB_W),
        .W           (CNT_W),
        .LANES       (BANK_LANES),
        .INC_W       (1),
        .NARROW_LANES(~(BANK_LANES'(1) << CUT_LANE))
    ) u_p (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_inc       (p_inc[b*PGS_PER_BANK+:PGS_PER_BANK]),
        .i_lane_valid(lane_p_valid[b]),
        .i_lane_idx  (lane_idx[b]),
        .i_lane_n    (lane_p_n[b]),
        .o_cnt       (p_r[b*PGS_PER_BANK+:PGS_PER_BANK]),
        .o_cnt_nxt   (p_nxt[b*PGS_PER_BANK+:PGS_PER_BANK])
    );

    stf_adm_hr #(
        .ENTRIES     (SLOTS_PER_BANK),
        .IDX_W       (SLB_W),
        .W           (ADM_HR_W),
        .LANES       (BANK_HR_LANES),
        .NARROW_LANES(~(BANK_HR_LANES'(1) << CUT_LANE))
    ) u_hr (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_inc       (hr_inc[b*SLOTS_PER_BANK+:SLOTS_PER_BANK]),
        .i_lane_valid(lane_hr_valid[b]),
        .i_lane_idx  (lane_slot[b]),
        .i_lane_n    (lane_n[b]),
        .o_hr        (hr_r[b*PORTS_PER_PIPE+:PORTS_PER_PIPE]),
        .o_take      (lane_take[b]),
        .o_hr_nxt    (hr_nxt[b*PORTS_PER_PIPE+:PORTS_PER_PIPE])
    );
  end

  // ---------------------------------------------------------------------------
  // HEADROOM-first split for the totals: each group's take is registered, and
  // LL_USED and HR_USED add the cycle's releases the next cycle.
  // ---------------------------------------------------------------------------
  logic [CNT_W+2:0] ll_rel;  // all lossless cells released this cycle
  logic [NUM_PIPES-1:0] chg_hr;
  logic [NUM_PIPES-1:0] chg_ll;

  always_comb begin
    ll_rel = '0;
    for (int r = 0; r < ADM_NUM_QREL; r++) begin
      ll_rel = ll_rel + (CNT_W + 3)'(rel_r[r].n & {CNT_W{rel_r[r].hr_valid}});
    end
    for (int p = 0; p < NUM_PIPES; p++) begin
      chg_hr[p] = i_chg[p].valid && i_chg[p].lossless && i_chg[p].headroom;
      chg_ll[p] = i_chg[p].valid && i_chg[p].lossless && !i_chg[p].headroom;
    end
  end

  adm_hr_t [NUM_PIPES-1:0][BANK_HR_LANES-1:0] split_take_r;
  logic [CNT_W+2:0] ll_rel_r;
  logic [NUM_PIPES-1:0] chg_hr_r;
  logic [NUM_PIPES-1:0] chg_ll_r;

  tot_t hr_taken;  // cells of the previous cycle's releases taken from HEADROOM
  tot_t ll_used_now;  // LL_USED with the previous cycle's updates: this cycle's value
  tot_t hr_used_now;

  always_comb begin
    hr_taken = '0;
    for (int b = 0; b < NUM_PIPES; b++) begin
      for (int l = 0; l < BANK_HR_LANES; l++) hr_taken = hr_taken + TOT_W'(split_take_r[b][l]);
    end
    ll_used_now = TOT_W'(ll_used_r) - TOT_W'(ll_rel_r) + hr_taken;
    hr_used_now = TOT_W'(hr_used_r) - hr_taken;
    for (int p = 0; p < NUM_PIPES; p++) begin
      ll_used_now = ll_used_now + TOT_W'(chg_ll_r[p]);
      hr_used_now = hr_used_now + TOT_W'(chg_hr_r[p]);
    end
  end

  // ---------------------------------------------------------------------------
  // XOFF from this cycle's counters and the registered slot map, slot thresholds,
  // LL_POOL and LL_FLOOR, registered. Evaluated per lossless slot: P of the slot's TC, its
  // HR and the slot's thresholds; a lossy TC's XOFF is 0.
  // ---------------------------------------------------------------------------
  logic ll_low;  // LL_POOL - LL_USED < LL_FLOOR
  cnt_t [ADM_LL_SLOTS-1:0] slot_xoff_th_r;
  cnt_t [ADM_LL_SLOTS-1:0] slot_xon_th_r;
  cnt_t ll_pool_r;
  cnt_t ll_floor_r;
  logic [NUM_PORTS-1:0][ADM_LL_SLOTS-1:0] slot_xoff_nxt;
  logic [NUM_PG-1:0] xoff_nxt;

  always_comb begin
    // P - HR: the slot's LOSSLESS cells (HR <= P); with HR = 0 it is P, so the XON test
    // reads it too
    logic signed [CNT_W+1:0] ll_cells;
    cnt_t slot_p;
    logic xoff_set;
    logic xoff_clr;
    ll_low = (ll_used_now + TOT_W'(ll_floor_r)) > TOT_W'(ll_pool_r);
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int s = 0; s < ADM_LL_SLOTS; s++) begin
        slot_p = p_r[i*NUM_TC+int'(slot_tc_r[s])];
        ll_cells = $signed({2'b00, slot_p}) - $signed({2'b00, cnt_t'(hr_r[i][s])});
        xoff_set = (ll_cells >= $signed({2'b00, slot_xoff_th_r[s]})) || ll_low;
        xoff_clr = (hr_r[i][s] == '0) && (ll_cells <= $signed({2'b00, slot_xon_th_r[s]})) &&
            !ll_low;
        slot_xoff_nxt[i][s] = slot_used_r[s] &&
            (xoff_set || (xoff_r[i*NUM_TC+int'(slot_tc_r[s])] && !xoff_clr));
      end
    end
    for (int g = 0; g < NUM_PG; g++) begin
      xoff_nxt[g] = (tc_in_slot_r[g%NUM_TC][0] && slot_xoff_nxt[g/NUM_TC][0]) ||
          (tc_in_slot_r[g%NUM_TC][1] && slot_xoff_nxt[g/NUM_TC][1]);
    end
  end

  // HR per PG for the statistics, through the registered slot map

  always_comb begin
    adm_hr_t hr_sel;
    for (int g = 0; g < NUM_PG; g++) begin
      hr_sel = (hr_r[g/NUM_TC][0] & {ADM_HR_W{tc_in_slot_r[g%NUM_TC][0]}}) |
          (hr_r[g/NUM_TC][1] & {ADM_HR_W{tc_in_slot_r[g%NUM_TC][1]}});
      hr_pg[g] = cnt_t'(hr_sel);
    end
  end

  // ---------------------------------------------------------------------------
  // SOP decisions: HR of the frame's PG as sampled, and its XOFF one cycle after the
  // sample, i.e. computed from the counters the SOP decision samples with P and HR
  // (charges of beats up to t - 4). The register read keeps the PG mux off the threshold
  // compares.
  // ---------------------------------------------------------------------------
  pg_t  [NUM_PIPES-1:0] sop_pg_r;
  cnt_t [NUM_PIPES-1:0] sop_hr_r;

  always_comb begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      o_sop_hr[p]   = sop_hr_r[p];
      o_sop_xoff[p] = xoff_r[sop_pg_r[p]];
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xoff_r <= '0;
      ll_used_r <= '0;
      hr_used_r <= '0;
      split_take_r <= '0;
      ll_rel_r <= '0;
      chg_hr_r <= '0;
      chg_ll_r <= '0;
      sop_pg_r <= '0;
      sop_hr_r <= '0;
      rel_r <= '0;
      slot_tc_r <= '0;
      slot_used_r <= '0;
      tc_in_slot_r <= '0;
      slot_xoff_th_r <= '0;
      slot_xon_th_r <= '0;
      ll_pool_r <= '0;
      ll_floor_r <= '0;
    end else begin
      xoff_r <= xoff_nxt;
      ll_used_r <= cnt_t'(ll_used_now);
      hr_used_r <= cnt_t'(hr_used_now);
      split_take_r <= lane_take;
      ll_rel_r <= ll_rel;
      chg_hr_r <= chg_hr;
      chg_ll_r <= chg_ll;
      sop_pg_r <= i_sop_pg;
      for (int p = 0; p < NUM_PIPES; p++) sop_hr_r[p] <= hr_pg[i_sop_pg[p]];
      rel_r <= i_rel;
      slot_tc_r <= slot_tc;
      slot_used_r <= slot_used;
      tc_in_slot_r <= tc_in_slot;
      for (int s = 0; s < ADM_LL_SLOTS; s++) begin
        slot_xoff_th_r[s] <= i_xoff_th[slot_tc[s]];
        slot_xon_th_r[s]  <= i_xon_th[slot_tc[s]];
      end
      ll_pool_r  <= i_ll_pool;
      ll_floor_r <= i_ll_floor;
    end
  end

  assign o_xoff = xoff_r;
  assign o_hr = hr_pg;
  assign o_p = p_r;
  assign o_ll_used = ll_used_r;
  assign o_hr_used = hr_used_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int REF_W = CNT_W + 5;  // wide enough for any cycle's events
  localparam int CNT_MAX = (1 << CNT_W) - 1;

  typedef logic signed [REF_W-1:0] ref_t;

  // The configuration as the counters and XOFF use it: the previous cycle's
  tc_map_t lossless_tc_ref_r;
  logic [NUM_TC-1:0][CNT_W-1:0] xoff_th_ref_r;
  logic [NUM_TC-1:0][CNT_W-1:0] xon_th_ref_r;
  always_ff @(posedge i_clk) begin
    lossless_tc_ref_r <= i_lossless_tc;
    xoff_th_ref_r <= i_xoff_th;
    xon_th_ref_r <= i_xon_th;
  end

  // Plain per-PG forms, event by event at full width: P against the values written; HR
  // in a per-PG reference table against the slot table as the PGs see it
  cnt_t [NUM_PG-1:0] hr_ref_r;
  ref_t [NUM_PG-1:0] p_ref;
  ref_t [NUM_PG-1:0] hr_rel_ref;  // lossless cells released from the PG
  ref_t [NUM_PG-1:0] hr_ref;
  ref_t take_ref;  // sum over PGs of min(HR, released)
  ref_t take_sum;
  logic [NUM_PG-1:0] p_bad;
  logic [NUM_PG-1:0] hr_bad;
  logic [NUM_PG-1:0] range_bad;
  logic [NUM_PG-1:0] xoff_ref_nxt;
  always_comb begin
    ref_t hr_keep_ref;
    ref_t ll_over;
    adm_hr_t hr_pg_nxt;
    int hr_inc_ref;
    tc_t tc;
    take_ref = '0;
    for (int g = 0; g < NUM_PG; g++) begin
      p_ref[g] = ref_t'(p_r[g]);
      hr_rel_ref[g] = '0;
      hr_inc_ref = 0;
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (i_chg[p].valid && i_chg[p].pg == pg_t'(g)) begin
          p_ref[g] = p_ref[g] + ref_t'(1);
          if (i_chg[p].lossless && i_chg[p].headroom) hr_inc_ref++;
        end
      end
      for (int r = 0; r < ADM_NUM_REL; r++) begin
        if (rel_r[r].p_valid && rel_r[r].pg == pg_t'(g)) p_ref[g] = p_ref[g] - ref_t'(rel_r[r].n);
        if (r < ADM_NUM_QREL && rel_r[r].hr_valid && rel_r[r].pg == pg_t'(g)) begin
          hr_rel_ref[g] = hr_rel_ref[g] + ref_t'(rel_r[r].n);
        end
      end
      hr_keep_ref = ref_t'(hr_ref_r[g]) - hr_rel_ref[g];
      hr_ref[g] = ((hr_keep_ref < 0) ? ref_t'(0) : hr_keep_ref) + ref_t'(hr_inc_ref);
      take_ref = take_ref + ((hr_keep_ref < 0) ? ref_t'(hr_ref_r[g]) : hr_rel_ref[g]);
      p_bad[g] = ref_t'(p_nxt[g]) != p_ref[g];
      hr_pg_nxt = (hr_nxt[g/NUM_TC][0] & {ADM_HR_W{tc_in_slot[g%NUM_TC][0]}}) |
          (hr_nxt[g/NUM_TC][1] & {ADM_HR_W{tc_in_slot[g%NUM_TC][1]}});
      hr_bad[g] = ref_t'(hr_pg_nxt) != hr_ref[g];
      // cells taken from HEADROOM and LOSSLESS never exceed the PG's cells
      range_bad[g] = (p_ref[g] < 0) || (p_ref[g] > ref_t'(CNT_MAX)) ||
          (hr_rel_ref[g] > ref_t'(p_r[g])) || (hr_pg[g] > p_r[g]);
      // XOFF per PG from the interface's rule
      tc = tc_t'(g % NUM_TC);
      ll_over = ref_t'(p_r[g]) - ref_t'(hr_pg[g]) - ref_t'(xoff_th_ref_r[tc]);
      xoff_ref_nxt[g] = lossless_tc_ref_r[tc] && ((ll_over >= 0) || ll_low ||
          (xoff_r[g] && !((hr_pg[g] == '0) && (p_r[g] <= xon_th_ref_r[tc]) && !ll_low)));
    end
    take_sum = '0;
    for (int b = 0; b < NUM_PIPES; b++) begin
      for (int l = 0; l < BANK_HR_LANES; l++) take_sum = take_sum + ref_t'(lane_take[b][l]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hr_ref_r <= '0;
    end else begin
      for (int g = 0; g < NUM_PG; g++) hr_ref_r[g] <= cnt_t'(hr_ref[g]);
    end
  end

  a_p_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_bad == '0);
  a_hr_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hr_bad == '0 && hr_pg == hr_ref_r);
  logic [NUM_PG-1:0] hr_bound_bad;
  always_comb begin
    for (int g = 0; g < NUM_PG; g++) hr_bound_bad[g] = hr_ref[g] >= ref_t'(1 << ADM_HR_W);
  end

  a_hr_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hr_bound_bad == '0);
  a_split_take_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_sum == take_ref);
  // from the second cycle after reset, when the configuration registers hold it
  a_xoff_per_pg :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> xoff_nxt == xoff_ref_nxt);
  a_p_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) range_bad == '0);
  a_ll_used_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ll_used_now >= 0 && ll_used_now <= TOT_W'(CNT_MAX));
  a_hr_used_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hr_used_now >= 0 && hr_used_now <= TOT_W'(CNT_MAX));
  a_xoff_lossless :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> (xoff_r & ~{NUM_PORTS{$past(
      lossless_tc_ref_r
  )}}) == '0);
  // Slots: at most two lossless TCs; the set changes only with every slot empty; HEADROOM
  // charges and lossless releases only of lossless TCs; an unused slot stays 0
  logic [NUM_PIPES-1:0] hr_chg_bad;
  logic [NUM_PIPES-1:0][BANK_HR_LANES-1:0] hr_lane_bad;
  logic [NUM_PORTS-1:0] slot_unused_bad;
  always_comb begin
    for (int b = 0; b < NUM_PIPES; b++) begin
      hr_chg_bad[b] = i_chg[b].valid && i_chg[b].lossless && i_chg[b].headroom &&
          !(i_lossless_tc[i_chg[b].pg[TC_W-1:0]] && lossless_tc_ref_r[i_chg[b].pg[TC_W-1:0]]);
      for (int l = 0; l < BANK_HR_LANES; l++) begin
        hr_lane_bad[b][l] = lane_hr_valid[b][l] && (lane_n[b][l] != '0) &&
            !lossless_tc_ref_r[rel_r[lane_port(b, l)].pg[TC_W-1:0]];
      end
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      slot_unused_bad[i] = (!slot_used_r[0] && hr_r[i][0] != '0) ||
          (!slot_used_r[1] && hr_r[i][1] != '0);
    end
  end

  a_ll_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      i_lossless_tc
  ) <= ADM_LL_SLOTS);
  a_ll_change_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && i_lossless_tc != $past(
      i_lossless_tc
  ) |-> hr_r == '0);
  a_hr_chg_lossless :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hr_chg_bad == '0);
  a_hr_lane_lossless :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hr_lane_bad == '0);
  a_slot_unused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_unused_bad == '0);
  // the SOP decision's XOFF is the one computed from the counters of its sample cycle, and
  // its HR that of the PG in the sample cycle (the per-PG reference)
  logic [NUM_PIPES-1:0] sop_xoff_nxt;
  logic [NUM_PIPES-1:0] sop_hr_bad;
  cnt_t [NUM_PIPES-1:0] sop_hr_ref_r;
  always_comb begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      sop_xoff_nxt[p] = xoff_nxt[i_sop_pg[p]];
      sop_hr_bad[p]   = o_sop_hr[p] != sop_hr_ref_r[p];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PIPES; p++) sop_hr_ref_r[p] <= hr_ref_r[i_sop_pg[p]];
  end

  a_sop_xoff_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_sop_xoff == $past(
      sop_xoff_nxt
  ));
  a_sop_hr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> sop_hr_bad == '0);
  a_same_pg_pipes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_chg[0].valid && i_chg[1].valid && i_chg[0].pg == i_chg[1].pg));
  // a pipe's charges are of its own ports' PGs (the HEADROOM charge of bank b is pipe b's)
  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_assert_chg
    a_chg_own_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_chg[p].valid |-> i_chg[p].pg[PG_W-1-:PIPE_W] == PIPE_W'(p));
  end
  // the stf_mcr ports release no lossless cells (they have no HR lane)
  for (genvar r = ADM_NUM_QREL; r < ADM_NUM_REL; r++) begin : g_assert_mcr
    a_no_hr :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_rel[r].hr_valid);
  end
  // a pipe's stf_ing releases only its own ports' PGs (no lane in the other bank)
  for (genvar r = 0; r < NUM_PIPES; r++) begin : g_assert_ing
    a_own_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rel[r].p_valid |-> i_rel[r].pg[PG_W-1-:PIPE_W] == PIPE_W'(r));
  end
  for (genvar r = 0; r < ADM_NUM_QREL; r++) begin : g_assert_rel
    a_hr_in_p :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rel[r].hr_valid |-> i_rel[r].p_valid);
  end
`endif

endmodule
