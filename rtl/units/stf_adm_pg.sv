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

  // Update lanes: charges of pipes 0/1, then the release ports. The first HR_LANES can
  // touch HR; the rest (stf_mcr) P only, and come last so that a group holding an
  // HR lane is led by one.
  localparam int LANES = NUM_PIPES + ADM_NUM_REL;
  localparam int HR_LANES = NUM_PIPES + ADM_NUM_QREL;
  localparam int DW = CNT_W + 1;  // lane sums: counter plus the group's delta
  localparam int TOT_W = CNT_W + 4;  // signed total of one cycle's lossless releases

  typedef logic signed [DW-1:0] delta_t;
  typedef logic signed [TOT_W-1:0] tot_t;

  cnt_t [NUM_PG-1:0] p_r;
  cnt_t [NUM_PG-1:0] hr_r;
  logic [NUM_PG-1:0] xoff_r;
  cnt_t ll_used_r;
  cnt_t hr_used_r;

  // ---------------------------------------------------------------------------
  // Lane events
  // ---------------------------------------------------------------------------
  logic [LANES-1:0] lane_act;  // touches P (and HR) of lane_pg
  pg_t [LANES-1:0] lane_pg;
  delta_t [LANES-1:0] lane_p_d;  // +1 per charge, -n per release
  logic [HR_LANES-1:0] lane_hr_chg;  // HEADROOM charge: HR + 1 after the release take
  cnt_t [HR_LANES-1:0] lane_ll_n;  // lossless cells released, HEADROOM first

  always_comb begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      lane_act[p] = i_chg[p].valid;
      lane_pg[p] = i_chg[p].pg;
      lane_p_d[p] = delta_t'(1);
      lane_hr_chg[p] = i_chg[p].lossless && i_chg[p].headroom;
      lane_ll_n[p] = '0;
    end
    for (int r = 0; r < ADM_NUM_REL; r++) begin
      lane_act[NUM_PIPES+r] = i_rel[r].p_valid;
      lane_pg[NUM_PIPES+r] = i_rel[r].pg;
      lane_p_d[NUM_PIPES+r] = -delta_t'({1'b0, i_rel[r].n});
      if (r < ADM_NUM_QREL) begin
        lane_hr_chg[NUM_PIPES+r] = 1'b0;
        lane_ll_n[NUM_PIPES+r] = i_rel[r].n & {CNT_W{i_rel[r].hr_valid}};
      end
    end
  end

  logic [LANES-1:0] leader;
  logic [LANES-1:0][LANES-1:0] member;

  stf_adm_grp #(
      .LANES(LANES),
      .IDX_W(PG_W)
  ) u_grp (
      .i_active(lane_act),
      .i_idx   (lane_pg),
      .o_leader(leader),
      .o_member(member)
  );

  // ---------------------------------------------------------------------------
  // Per lane: read P and HR of its PG, add the group's deltas. A release takes HEADROOM
  // as it stood at the start of the cycle: HR' = max(0, HR - released) + HEADROOM
  // charges. HR - released is summed with and without the charge, so the clamp's sign
  // and the charge add run side by side.
  // ---------------------------------------------------------------------------
  cnt_t [LANES-1:0] lane_p_rd;
  cnt_t [HR_LANES-1:0] lane_hr_rd;
  delta_t [LANES-1:0] lane_p_sum;
  delta_t [HR_LANES-1:0] lane_hr_keep;  // HR - released
  delta_t [HR_LANES-1:0] lane_hr_keep_inc;  // HR - released + HEADROOM charge
  delta_t [HR_LANES-1:0] lane_ll_rel;  // the group's lossless cells
  logic [HR_LANES-1:0] lane_hr_inc;
  cnt_t [HR_LANES-1:0] lane_hr_new;
  cnt_t [HR_LANES-1:0] lane_hr_take;  // min(HR, released): cells the group takes from HR

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      lane_p_rd[l]  = p_r[lane_pg[l]];
      lane_p_sum[l] = delta_t'({1'b0, lane_p_rd[l]});
      for (int j = l; j < LANES; j++) begin
        lane_p_sum[l] = lane_p_sum[l] + (lane_p_d[j] & {DW{member[l][j]}});
      end
    end
    for (int l = 0; l < HR_LANES; l++) begin
      lane_hr_rd[l]  = hr_r[lane_pg[l]];
      lane_ll_rel[l] = '0;
      lane_hr_inc[l] = 1'b0;
      for (int j = l; j < HR_LANES; j++) begin
        lane_ll_rel[l] = lane_ll_rel[l] + delta_t'({1'b0, lane_ll_n[j] & {CNT_W{member[l][j]}}});
        // charges of the two pipes never share a PG, so a group has one at most
        lane_hr_inc[l] = lane_hr_inc[l] || (member[l][j] && lane_hr_chg[j]);
      end
      lane_hr_keep[l] = delta_t'({1'b0, lane_hr_rd[l]}) - lane_ll_rel[l];
      lane_hr_keep_inc[l] = lane_hr_keep[l] + delta_t'(lane_hr_inc[l]);
      lane_hr_new[l] = (lane_hr_keep[l] < 0) ? cnt_t'(lane_hr_inc[l]) : cnt_t'(lane_hr_keep_inc[l]);
      lane_hr_take[l] = (lane_hr_keep[l] < 0) ? lane_hr_rd[l] : cnt_t'(lane_ll_rel[l]);
    end
  end

  // ---------------------------------------------------------------------------
  // Write-back: each PG takes the result of the group leader of its index (at most one)
  // ---------------------------------------------------------------------------
  logic [NUM_PG-1:0][LANES-1:0] p_sel;
  logic [NUM_PG-1:0] p_we;
  logic [NUM_PG-1:0] hr_we;
  cnt_t [NUM_PG-1:0] p_wdata;
  cnt_t [NUM_PG-1:0] hr_wdata;

  always_comb begin
    for (int g = 0; g < NUM_PG; g++) begin
      p_wdata[g]  = '0;
      hr_wdata[g] = '0;
      for (int l = 0; l < LANES; l++) begin
        p_sel[g][l] = leader[l] && (lane_pg[l] == pg_t'(g));
        p_wdata[g]  = p_wdata[g] | (cnt_t'(lane_p_sum[l]) & {CNT_W{p_sel[g][l]}});
      end
      for (int l = 0; l < HR_LANES; l++) begin
        hr_wdata[g] = hr_wdata[g] | (lane_hr_new[l] & {CNT_W{p_sel[g][l]}});
      end
      p_we[g]  = p_sel[g] != '0;
      hr_we[g] = p_sel[g][HR_LANES-1:0] != '0;
    end
  end

  // ---------------------------------------------------------------------------
  // HEADROOM-first split for the totals: each leader's take is registered, and
  // LL_USED and HR_USED add the cycle's releases the next cycle.
  // ---------------------------------------------------------------------------
  cnt_t [HR_LANES-1:0] split_take;  // cells the lane's group gives from HEADROOM
  logic [CNT_W+2:0] ll_rel;  // all lossless cells released this cycle
  logic [NUM_PIPES-1:0] chg_hr;
  logic [NUM_PIPES-1:0] chg_ll;

  always_comb begin
    ll_rel = '0;
    for (int l = 0; l < HR_LANES; l++) begin
      split_take[l] = lane_hr_take[l] & {CNT_W{leader[l]}};
      ll_rel = ll_rel + (CNT_W + 3)'(lane_ll_n[l]);
    end
    for (int p = 0; p < NUM_PIPES; p++) begin
      chg_hr[p] = i_chg[p].valid && i_chg[p].lossless && i_chg[p].headroom;
      chg_ll[p] = i_chg[p].valid && i_chg[p].lossless && !i_chg[p].headroom;
    end
  end

  cnt_t [HR_LANES-1:0] split_take_r;
  logic [CNT_W+2:0] ll_rel_r;
  logic [NUM_PIPES-1:0] chg_hr_r;
  logic [NUM_PIPES-1:0] chg_ll_r;

  tot_t hr_taken;  // cells of the previous cycle's releases taken from HEADROOM
  tot_t ll_used_now;  // LL_USED with the previous cycle's updates: this cycle's value
  tot_t hr_used_now;

  always_comb begin
    hr_taken = '0;
    for (int l = 0; l < HR_LANES; l++) begin
      hr_taken = hr_taken + TOT_W'(split_take_r[l]);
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
    logic [CNT_W:0] ll_lp;  // LL_POOL - LL_USED of the PG
    logic xoff_set;
    logic xoff_clr;
    tc_t tc;
    ll_low = (ll_used_now + TOT_W'(i_ll_floor)) > TOT_W'(i_ll_pool);
    for (int g = 0; g < NUM_PG; g++) begin
      tc = tc_t'(g % NUM_TC);
      ll_lp = {1'b0, p_r[g]} - {1'b0, hr_r[g]};
      xoff_set = (ll_lp >= {1'b0, i_xoff_th[tc]}) || ll_low;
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
      p_r <= '0;
      hr_r <= '0;
      xoff_r <= '0;
      ll_used_r <= '0;
      hr_used_r <= '0;
      split_take_r <= '0;
      ll_rel_r <= '0;
      chg_hr_r <= '0;
      chg_ll_r <= '0;
      sop_pg_r <= '0;
    end else begin
      for (int g = 0; g < NUM_PG; g++) begin
        if (p_we[g]) p_r[g] <= p_wdata[g];
        if (hr_we[g]) hr_r[g] <= hr_wdata[g];
      end
      xoff_r <= xoff_nxt;
      ll_used_r <= cnt_t'(ll_used_now);
      hr_used_r <= cnt_t'(hr_used_now);
      split_take_r <= split_take;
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
  cnt_t [NUM_PG-1:0] p_next;
  cnt_t [NUM_PG-1:0] hr_next;
  ref_t take_ref;  // sum over PGs of min(HR, released)
  ref_t take_sum;
  logic [NUM_PG-1:0] p_bad;
  logic [NUM_PG-1:0] hr_bad;
  logic [NUM_PG-1:0] range_bad;
  logic [NUM_PG-1:0] writers_bad;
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
      p_next[g] = p_we[g] ? p_wdata[g] : p_r[g];
      hr_next[g] = hr_we[g] ? hr_wdata[g] : hr_r[g];
      p_bad[g] = ref_t'(p_next[g]) != p_ref[g];
      hr_bad[g] = ref_t'(hr_next[g]) != hr_ref[g];
      // cells taken from HEADROOM and LOSSLESS never exceed the PG's cells
      range_bad[g] = (p_ref[g] < 0) || (p_ref[g] > ref_t'(CNT_MAX)) ||
          (hr_rel_ref[g] > ref_t'(p_r[g])) || (hr_r[g] > p_r[g]);
      writers_bad[g] = !$onehot0(p_sel[g]);
    end
    take_sum = '0;
    for (int l = 0; l < HR_LANES; l++) take_sum = take_sum + ref_t'(split_take[l]);
  end

  a_p_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_bad == '0);
  a_hr_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hr_bad == '0);
  a_split_take_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_sum == take_ref);
  a_p_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) range_bad == '0);
  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) writers_bad == '0);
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
  for (genvar r = 0; r < ADM_NUM_QREL; r++) begin : g_assert_rel
    a_hr_in_p :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rel[r].hr_valid |-> i_rel[r].p_valid);
  end
`endif

endmodule
