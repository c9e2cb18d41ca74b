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

  localparam int SUM_W = CNT_W + 4;  // signed per-counter sum of this cycle's updates
  localparam int TOT_W = CNT_W + 4;  // signed total of one cycle's lossless releases

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [TOT_W-1:0] tot_t;

  cnt_t [NUM_PG-1:0] p_r;
  cnt_t [NUM_PG-1:0] hr_r;
  logic [NUM_PG-1:0] xoff_r;
  cnt_t ll_used_r;
  cnt_t hr_used_r;

  // ---------------------------------------------------------------------------
  // P and HR. A release takes HEADROOM as it stood at the start of the cycle:
  // HR' = max(0, HR - released) + HEADROOM cells charged.
  // ---------------------------------------------------------------------------
  logic [NUM_PIPES-1:0][NUM_PG-1:0] chg_hit;
  logic [NUM_PIPES-1:0][NUM_PG-1:0] chg_hr_hit;  // a HEADROOM charge of the PG
  // Release operands of each port, masked by its valid and PG match
  cnt_t [NUM_PG-1:0][ADM_NUM_REL-1:0] p_rel_n;
  cnt_t [NUM_PG-1:0][ADM_NUM_QREL-1:0] hr_rel_n;
  sum_t [NUM_PG-1:0] p_sum;
  sum_t [NUM_PG-1:0] hr_keep;  // HR - released
  sum_t [NUM_PG-1:0] hr_keep_inc;  // HR - released + HEADROOM cells charged
  logic [NUM_PG-1:0][1:0] hr_inc;
  cnt_t [NUM_PG-1:0] hr_nxt;

  always_comb begin
    for (int g = 0; g < NUM_PG; g++) begin
      hr_inc[g] = '0;
      for (int p = 0; p < NUM_PIPES; p++) begin
        chg_hit[p][g] = i_chg[p].valid && (i_chg[p].pg == pg_t'(g));
        chg_hr_hit[p][g] = chg_hit[p][g] && i_chg[p].lossless && i_chg[p].headroom;
        hr_inc[g] = hr_inc[g] + 2'(chg_hr_hit[p][g]);
      end
      for (int r = 0; r < ADM_NUM_REL; r++) begin
        p_rel_n[g][r] = i_rel[r].n & {CNT_W{i_rel[r].p_valid && (i_rel[r].pg == pg_t'(g))}};
      end
      for (int r = 0; r < ADM_NUM_QREL; r++) begin
        hr_rel_n[g][r] = i_rel[r].n & {CNT_W{i_rel[r].hr_valid && (i_rel[r].pg == pg_t'(g))}};
      end
    end
  end

  // Unconditional sums of the masked operands: one multi-operand add each (carry-save
  // tree, one carry-propagate adder). HR - released is summed twice, with and without
  // the charges, so the clamp's sign and the charge add run side by side.
  always_comb begin
    for (int g = 0; g < NUM_PG; g++) begin
      p_sum[g] = sum_t'(p_r[g]);
      hr_keep[g] = sum_t'(hr_r[g]);
      hr_keep_inc[g] = sum_t'(hr_r[g]);
      for (int p = 0; p < NUM_PIPES; p++) begin
        p_sum[g] = p_sum[g] + sum_t'(chg_hit[p][g]);
        hr_keep_inc[g] = hr_keep_inc[g] + sum_t'(chg_hr_hit[p][g]);
      end
      for (int r = 0; r < ADM_NUM_REL; r++) begin
        p_sum[g] = p_sum[g] - sum_t'(p_rel_n[g][r]);
      end
      for (int r = 0; r < ADM_NUM_QREL; r++) begin
        hr_keep[g] = hr_keep[g] - sum_t'(hr_rel_n[g][r]);
        hr_keep_inc[g] = hr_keep_inc[g] - sum_t'(hr_rel_n[g][r]);
      end
      hr_nxt[g] = (hr_keep[g] < 0) ? cnt_t'(hr_inc[g]) : cnt_t'(hr_keep_inc[g]);
    end
  end

  // ---------------------------------------------------------------------------
  // HEADROOM-first split for the totals, over two cycles.
  // Cycle A: per release port, the cells all ports release from its PG and the
  // share min(HR, released); only the first port of a PG carries the PG's share.
  // Cycle B: LL_USED and HR_USED of the cycle.
  // ---------------------------------------------------------------------------
  logic [ADM_NUM_QREL-1:0] split_first;
  cnt_t [ADM_NUM_QREL-1:0] split_hr;
  // Operands of port k's split, masked: cells port j releases from port k's PG
  cnt_t [ADM_NUM_QREL-1:0][ADM_NUM_QREL-1:0] split_n;
  cnt_t [ADM_NUM_QREL-1:0] ll_n;  // lossless cells of each port
  logic [ADM_NUM_QREL-1:0][CNT_W+2:0] split_rel;
  tot_t [ADM_NUM_QREL-1:0] split_left;  // HR - released; negative when HR is short
  tot_t [ADM_NUM_QREL-1:0] split_take;  // cells the port's PG gives from HEADROOM
  logic [CNT_W+2:0] ll_rel;  // all lossless cells released this cycle
  logic [NUM_PIPES-1:0] chg_hr;
  logic [NUM_PIPES-1:0] chg_ll;

  always_comb begin
    logic same_pg;
    for (int k = 0; k < ADM_NUM_QREL; k++) begin
      split_first[k] = i_rel[k].hr_valid;
      split_hr[k] = hr_r[i_rel[k].pg];
      ll_n[k] = i_rel[k].n & {CNT_W{i_rel[k].hr_valid}};
      for (int j = 0; j < ADM_NUM_QREL; j++) begin
        same_pg = i_rel[j].hr_valid && (i_rel[j].pg == i_rel[k].pg);
        split_n[k][j] = i_rel[j].n & {CNT_W{same_pg}};
        if (j < k && same_pg) split_first[k] = 1'b0;
      end
    end
  end

  always_comb begin
    ll_rel = '0;
    for (int k = 0; k < ADM_NUM_QREL; k++) begin
      split_rel[k]  = '0;
      split_left[k] = TOT_W'(split_hr[k]);
      for (int j = 0; j < ADM_NUM_QREL; j++) begin
        split_rel[k]  = split_rel[k] + (CNT_W + 3)'(split_n[k][j]);
        split_left[k] = split_left[k] - TOT_W'(split_n[k][j]);
      end
      split_take[k] = '0;
      if (split_first[k]) begin
        split_take[k] = (split_left[k] < 0) ? TOT_W'(split_hr[k]) : TOT_W'(split_rel[k]);
      end
      ll_rel = ll_rel + (CNT_W + 3)'(ll_n[k]);
    end
    for (int p = 0; p < NUM_PIPES; p++) begin
      chg_hr[p] = i_chg[p].valid && i_chg[p].lossless && i_chg[p].headroom;
      chg_ll[p] = i_chg[p].valid && i_chg[p].lossless && !i_chg[p].headroom;
    end
  end

  tot_t [ADM_NUM_QREL-1:0] split_take_r;
  logic [CNT_W+2:0] ll_rel_r;
  logic [NUM_PIPES-1:0] chg_hr_r;
  logic [NUM_PIPES-1:0] chg_ll_r;

  tot_t hr_taken;  // cells of the previous cycle's releases taken from HEADROOM
  tot_t ll_used_now;  // LL_USED with the previous cycle's updates: this cycle's value
  tot_t hr_used_now;

  always_comb begin
    hr_taken = '0;
    for (int k = 0; k < ADM_NUM_QREL; k++) begin
      hr_taken = hr_taken + split_take_r[k];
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
      for (int g = 0; g < NUM_PG; g++) p_r[g] <= cnt_t'(p_sum[g]);
      hr_r <= hr_nxt;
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
  localparam sum_t CNT_MAX = sum_t'((1 << CNT_W) - 1);

  // Plain forms of the masked sums: conditional adds, release by release
  sum_t [NUM_PG-1:0] p_sum_ref;
  sum_t [NUM_PG-1:0] hr_rel;  // lossless cells released from the PG
  cnt_t [NUM_PG-1:0] hr_nxt_ref;
  logic [ADM_NUM_QREL-1:0][CNT_W+2:0] split_rel_ref;
  tot_t [ADM_NUM_QREL-1:0] split_take_ref;
  logic [CNT_W+2:0] ll_rel_ref;
  always_comb begin
    sum_t hr_keep_ref;
    logic [1:0] hr_inc_ref;
    for (int g = 0; g < NUM_PG; g++) begin
      p_sum_ref[g] = sum_t'(p_r[g]);
      hr_rel[g] = '0;
      hr_inc_ref = '0;
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (i_chg[p].valid && i_chg[p].pg == pg_t'(g)) begin
          p_sum_ref[g] = p_sum_ref[g] + sum_t'(1);
          if (i_chg[p].lossless && i_chg[p].headroom) hr_inc_ref = hr_inc_ref + 2'd1;
        end
      end
      for (int r = 0; r < ADM_NUM_REL; r++) begin
        if (i_rel[r].p_valid && i_rel[r].pg == pg_t'(g)) begin
          p_sum_ref[g] = p_sum_ref[g] - sum_t'(i_rel[r].n);
        end
      end
      for (int r = 0; r < ADM_NUM_QREL; r++) begin
        if (i_rel[r].hr_valid && i_rel[r].pg == pg_t'(g)) begin
          hr_rel[g] = hr_rel[g] + sum_t'(i_rel[r].n);
        end
      end
      hr_keep_ref = sum_t'(hr_r[g]) - hr_rel[g];
      hr_nxt_ref[g] = (hr_keep_ref < 0) ? cnt_t'(hr_inc_ref) :
                                          cnt_t'(hr_keep_ref) + cnt_t'(hr_inc_ref);
    end
    ll_rel_ref = '0;
    for (int k = 0; k < ADM_NUM_QREL; k++) begin
      split_rel_ref[k] = '0;
      for (int j = 0; j < ADM_NUM_QREL; j++) begin
        if (i_rel[j].hr_valid && i_rel[j].pg == i_rel[k].pg) begin
          split_rel_ref[k] = split_rel_ref[k] + (CNT_W + 3)'(i_rel[j].n);
        end
      end
      split_take_ref[k] = '0;
      if (split_first[k]) begin
        split_take_ref[k] = (TOT_W'(split_hr[k]) < TOT_W'(split_rel_ref[k])) ?
                            TOT_W'(split_hr[k]) : TOT_W'(split_rel_ref[k]);
      end
      if (i_rel[k].hr_valid) ll_rel_ref = ll_rel_ref + (CNT_W + 3)'(i_rel[k].n);
    end
  end

  a_p_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_sum == p_sum_ref);
  a_hr_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hr_nxt == hr_nxt_ref);
  a_split_take_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) split_take == split_take_ref);
  a_ll_rel_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ll_rel == ll_rel_ref);

  logic [NUM_PG-1:0] p_bad;
  logic [NUM_PG-1:0] hr_bad;
  always_comb begin
    for (int g = 0; g < NUM_PG; g++) begin
      p_bad[g]  = (p_sum[g] < 0) || (p_sum[g] > CNT_MAX);
      // cells taken from HEADROOM and LOSSLESS never exceed the PG's cells
      hr_bad[g] = (hr_rel[g] > sum_t'(p_r[g])) || (hr_r[g] > p_r[g]);
    end
  end

  a_p_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_bad == '0);
  a_hr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hr_bad == '0);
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
`endif

endmodule
