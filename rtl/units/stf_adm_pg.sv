// Per-PG counters of stf_adm: P, HR and XOFF per {ingress port, TC}, and the
// LL_USED and HR_USED totals with the HEADROOM-first split of lossless releases.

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
    // SOP decisions: PG sampled in SOP cycle 2; its XOFF in cycle 3
    input  pg_t         [  NUM_PIPES-1:0]            i_sop_pg,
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
  localparam int PGS_PER_BANK = NUM_PG / NUM_PIPES;
  localparam int PGB_W = PG_W - PIPE_W;
  localparam int BANK_LANES = ADM_NUM_REL - NUM_PIPES + 1;
  localparam int BANK_HR_LANES = ADM_NUM_QREL - NUM_PIPES + 1;
  localparam int CUT_LANE = ADM_REL_QM - NUM_PIPES + 1;  // the one lane with more than a frame
  localparam int TOT_W = CNT_W + 4;  // signed total of one cycle's lossless releases

  typedef logic signed [TOT_W-1:0] tot_t;
  typedef logic [PGB_W-1:0] bank_idx_t;

  cnt_t [NUM_PG-1:0] p_r;
  cnt_t [NUM_PG-1:0] hr_r;
  cnt_t [NUM_PG-1:0] p_nxt;
  cnt_t [NUM_PG-1:0] hr_nxt;
  logic [NUM_PG-1:0] xoff_r;
  cnt_t ll_used_r;
  cnt_t hr_used_r;

  // Release port of bank lane l
  function automatic int lane_port(input int bank, input int l);
    return (l == 0) ? bank : NUM_PIPES + l - 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Per-entry charges and the banks' lanes
  // ---------------------------------------------------------------------------
  logic [NUM_PG-1:0] p_inc;
  logic [NUM_PG-1:0] hr_inc;  // a HEADROOM charge
  logic [NUM_PIPES-1:0][BANK_LANES-1:0] lane_p_valid;
  logic [NUM_PIPES-1:0][BANK_HR_LANES-1:0] lane_hr_valid;
  bank_idx_t [NUM_PIPES-1:0][BANK_LANES-1:0] lane_idx;
  cnt_t [NUM_PIPES-1:0][BANK_LANES-1:0] lane_p_n;
  cnt_t [NUM_PIPES-1:0][BANK_HR_LANES-1:0] lane_n;
  cnt_t [NUM_PIPES-1:0][BANK_HR_LANES-1:0] lane_take;

  always_comb begin
    int r;
    for (int g = 0; g < NUM_PG; g++) begin
      p_inc[g]  = 1'b0;
      hr_inc[g] = 1'b0;
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (i_chg[p].valid && i_chg[p].pg == pg_t'(g)) begin
          p_inc[g]  = 1'b1;
          hr_inc[g] = i_chg[p].lossless && i_chg[p].headroom;
        end
      end
    end
    for (int b = 0; b < NUM_PIPES; b++) begin
      for (int l = 0; l < BANK_LANES; l++) begin
        r = lane_port(b, l);
        lane_p_valid[b][l] = i_rel[r].p_valid && (i_rel[r].pg[PG_W-1-:PIPE_W] == PIPE_W'(b));
        lane_idx[b][l] = bank_idx_t'(i_rel[r].pg);
        lane_p_n[b][l] = i_rel[r].n;
        if (l < BANK_HR_LANES) begin
          lane_hr_valid[b][l] = i_rel[r].hr_valid && (i_rel[r].pg[PG_W-1-:PIPE_W] == PIPE_W'(b));
          lane_n[b][l] = i_rel[r].n;
        end
      end
    end
  end

  for (genvar b = 0; b < NUM_PIPES; b++) begin : g_bank
    stf_adm_tab #(
        .ENTRIES(PGS_PER_BANK),
        .IDX_W  (PGB_W),
        .W      (CNT_W),
        .LANES  (BANK_LANES),
        .INC_W  (1),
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
        .ENTRIES(PGS_PER_BANK),
        .IDX_W  (PGB_W),
        .LANES  (BANK_HR_LANES),
        .NARROW_LANES(~(BANK_HR_LANES'(1) << CUT_LANE))
    ) u_hr (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_inc       (hr_inc[b*PGS_PER_BANK+:PGS_PER_BANK]),
        .i_lane_valid(lane_hr_valid[b]),
        .i_lane_idx  (lane_idx[b][BANK_HR_LANES-1:0]),
        .i_lane_n    (lane_n[b]),
        .o_hr        (hr_r[b*PGS_PER_BANK+:PGS_PER_BANK]),
        .o_take      (lane_take[b]),
        .o_hr_nxt    (hr_nxt[b*PGS_PER_BANK+:PGS_PER_BANK])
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
      ll_rel = ll_rel + (CNT_W + 3)'(i_rel[r].n & {CNT_W{i_rel[r].hr_valid}});
    end
    for (int p = 0; p < NUM_PIPES; p++) begin
      chg_hr[p] = i_chg[p].valid && i_chg[p].lossless && i_chg[p].headroom;
      chg_ll[p] = i_chg[p].valid && i_chg[p].lossless && !i_chg[p].headroom;
    end
  end

  cnt_t [NUM_PIPES-1:0][BANK_HR_LANES-1:0] split_take_r;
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
  // XOFF from this cycle's counters, registered
  // ---------------------------------------------------------------------------
  logic ll_low;  // LL_POOL - LL_USED < LL_FLOOR
  logic [NUM_PG-1:0] xoff_nxt;

  always_comb begin
    // P - HR - XOFF_TH: the PG's LOSSLESS cells over the threshold (HR <= P); one
    // three-operand add whose sign is all that is used
    logic signed [CNT_W+1:0] ll_over;
    logic xoff_set;
    logic xoff_clr;
    tc_t tc;
    ll_low = (ll_used_now + TOT_W'(i_ll_floor)) > TOT_W'(i_ll_pool);
    for (int g = 0; g < NUM_PG; g++) begin
      tc = tc_t'(g % NUM_TC);
      ll_over = $signed({2'b00, p_r[g]}) - $signed({2'b00, hr_r[g]}) -
          $signed({2'b00, i_xoff_th[tc]});
      xoff_set = (ll_over >= 0) || ll_low;
      xoff_clr = (hr_r[g] == '0) && (p_r[g] <= i_xon_th[tc]) && !ll_low;
      xoff_nxt[g] = i_lossless_tc[tc] && (xoff_set || (xoff_r[g] && !xoff_clr));
    end
  end

  // ---------------------------------------------------------------------------
  // SOP decisions: XOFF of the frame's PG one cycle after the sample, i.e. computed from
  // the counters the SOP decision samples with P and HR (charges of beats up to t - 4).
  // The register read keeps the PG mux off the threshold compares.
  // ---------------------------------------------------------------------------
  pg_t [NUM_PIPES-1:0] sop_pg_r;

  always_comb begin
    for (int p = 0; p < NUM_PIPES; p++) o_sop_xoff[p] = xoff_r[sop_pg_r[p]];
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
    end else begin
      xoff_r <= xoff_nxt;
      ll_used_r <= cnt_t'(ll_used_now);
      hr_used_r <= cnt_t'(hr_used_now);
      split_take_r <= lane_take;
      ll_rel_r <= ll_rel;
      chg_hr_r <= chg_hr;
      chg_ll_r <= chg_ll;
      sop_pg_r <= i_sop_pg;
    end
  end

  assign o_xoff = xoff_r;
  assign o_hr = hr_r;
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

  // Plain per-PG forms, event by event at full width, against the values written
  ref_t [NUM_PG-1:0] p_ref;
  ref_t [NUM_PG-1:0] hr_rel_ref;  // lossless cells released from the PG
  ref_t [NUM_PG-1:0] hr_ref;
  ref_t take_ref;  // sum over PGs of min(HR, released)
  ref_t take_sum;
  logic [NUM_PG-1:0] p_bad;
  logic [NUM_PG-1:0] hr_bad;
  logic [NUM_PG-1:0] range_bad;
  always_comb begin
    ref_t hr_keep_ref;
    int hr_inc_ref;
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
        if (i_rel[r].p_valid && i_rel[r].pg == pg_t'(g)) p_ref[g] = p_ref[g] - ref_t'(i_rel[r].n);
        if (r < ADM_NUM_QREL && i_rel[r].hr_valid && i_rel[r].pg == pg_t'(g)) begin
          hr_rel_ref[g] = hr_rel_ref[g] + ref_t'(i_rel[r].n);
        end
      end
      hr_keep_ref = ref_t'(hr_r[g]) - hr_rel_ref[g];
      hr_ref[g] = ((hr_keep_ref < 0) ? ref_t'(0) : hr_keep_ref) + ref_t'(hr_inc_ref);
      take_ref = take_ref + ((hr_keep_ref < 0) ? ref_t'(hr_r[g]) : hr_rel_ref[g]);
      p_bad[g] = ref_t'(p_nxt[g]) != p_ref[g];
      hr_bad[g] = ref_t'(hr_nxt[g]) != hr_ref[g];
      // cells taken from HEADROOM and LOSSLESS never exceed the PG's cells
      range_bad[g] = (p_ref[g] < 0) || (p_ref[g] > ref_t'(CNT_MAX)) ||
          (hr_rel_ref[g] > ref_t'(p_r[g])) || (hr_r[g] > p_r[g]);
    end
    take_sum = '0;
    for (int b = 0; b < NUM_PIPES; b++) begin
      for (int l = 0; l < BANK_HR_LANES; l++) take_sum = take_sum + ref_t'(lane_take[b][l]);
    end
  end

  a_p_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_bad == '0);
  a_hr_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hr_bad == '0);
  a_split_take_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_sum == take_ref);
  a_p_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) range_bad == '0);
  a_ll_used_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ll_used_now >= 0 && ll_used_now <= TOT_W'(CNT_MAX));
  a_hr_used_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hr_used_now >= 0 && hr_used_now <= TOT_W'(CNT_MAX));
  a_xoff_lossless :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (xoff_r & ~{NUM_PORTS{$past(
      i_lossless_tc
  )}}) == '0);
  // the SOP decision's XOFF is the one computed from the counters of its sample cycle
  logic [NUM_PIPES-1:0] sop_xoff_nxt;
  always_comb begin
    for (int p = 0; p < NUM_PIPES; p++) sop_xoff_nxt[p] = xoff_nxt[i_sop_pg[p]];
  end

  a_sop_xoff_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_sop_xoff == $past(
      sop_xoff_nxt
  ));
  a_same_pg_pipes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_chg[0].valid && i_chg[1].valid && i_chg[0].pg == i_chg[1].pg));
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
