// Per-queue counters of stf_adm: U, Umin, the QMIN shadow and MIN_RSV (the MIN space
// of all queues, used or not), and the MIN/SHARED choice of each lossy unicast charge.

module stf_adm_q
  import stf_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic       [NUM_UC_QUEUES-1:0][CNT_W-1:0] i_qmin,
    // Charges of this cycle; o_chg_min: the lossy unicast charge goes to MIN
    input  adm_q_chg_t [    NUM_PIPES-1:0]            i_chg,
    output logic       [    NUM_PIPES-1:0]            o_chg_min,
    // Accepted copies: U[queue] += ncells
    input  logic       [              1:0]            i_cpy_add_valid,
    input  copy_req_t  [              1:0]            i_cpy_add,
    // Releases of this cycle
    input  adm_q_rel_t [ ADM_NUM_QREL-1:0]            i_rel,
    // Counters (registers, this cycle)
    output cnt_t       [NUM_UC_QUEUES-1:0]            o_u_uc,
    output logic       [NUM_MC_QUEUES-1:0][UMC_W-1:0] o_u_mc,
    output cnt_t       [NUM_UC_QUEUES-1:0]            o_umin,
    output logic       [NUM_UC_QUEUES-1:0]            o_min_open,       // Umin < QMIN
    // MIN_RSV = sum of max(QMIN, Umin), as of the previous cycle's counters
    output logic       [        RSV_W-1:0]            o_min_rsv
);

  // Update lanes. Unicast: charges of pipes 0/1, then the release ports. Multicast: the
  // two copy adds, then the release ports from MC_REL_FIRST (stf_rd 0/1, stf_qm); the
  // ports of stf_ing release unicast frames only.
  localparam int UC_LANES = NUM_PIPES + ADM_NUM_QREL;
  localparam int MC_REL_FIRST = NUM_PIPES;
  localparam int MC_LANES = 2 + ADM_NUM_QREL - MC_REL_FIRST;
  localparam int DW = CNT_W + 1;  // unicast lane sums: counter plus the group's delta
  localparam int MDW = UMC_W + 1;  // multicast lane sums
  localparam int RSV_RESET = def_min_rsv();

  typedef logic signed [DW-1:0] delta_t;
  typedef logic signed [MDW-1:0] mdelta_t;
  typedef logic [UCQ_W-1:0] ucq_t;
  typedef logic [ADM_MCQ_W-1:0] mc_idx_t;

  cnt_t [NUM_UC_QUEUES-1:0] u_uc_r;
  logic [NUM_MC_QUEUES-1:0][UMC_W-1:0] u_mc_r;
  cnt_t [NUM_UC_QUEUES-1:0] umin_r;
  cnt_t [NUM_UC_QUEUES-1:0] qmin_shadow_r;  // QMIN as the accounting uses it
  logic [RSV_W-1:0] min_rsv_r;

  // ---------------------------------------------------------------------------
  // MIN choice. MIN needs room under both QMIN and its shadow: exact to QMIN at once
  // when it is lowered, and the shadow never falls below Umin when raised. The two
  // compares stay per queue; each charge reads its queue's bits. Pipe 1 sees pipe 0's
  // MIN cell when both charge the same queue.
  // ---------------------------------------------------------------------------
  logic [NUM_UC_QUEUES-1:0] min_open2;  // room for two MIN cells
  cnt_t [NUM_UC_QUEUES-1:0] shadow_gap;
  ucq_t [NUM_PIPES-1:0] chg_q;
  logic [NUM_PIPES-1:0] min_take;
  logic chg_same_q;

  always_comb begin
    for (int q = 0; q < NUM_UC_QUEUES; q++) begin
      shadow_gap[q] = qmin_shadow_r[q] - umin_r[q];  // >= 0: Umin never passes the shadow
      o_min_open[q] = (shadow_gap[q] != '0) && (umin_r[q] < i_qmin[q]);
      min_open2[q] = (shadow_gap[q][CNT_W-1:1] != '0)
                     && ({1'b0, umin_r[q]} + 1'b1 < {1'b0, i_qmin[q]});
    end
    for (int p = 0; p < NUM_PIPES; p++) chg_q[p] = ucq_t'(i_chg[p].queue);
    chg_same_q = i_chg[0].valid && i_chg[1].valid && (chg_q[0] == chg_q[1]);
    min_take[0] = i_chg[0].valid && i_chg[0].lossy && o_min_open[chg_q[0]];
    min_take[1] = i_chg[1].valid && i_chg[1].lossy &&
        ((min_take[0] && chg_same_q) ? min_open2[chg_q[1]] : o_min_open[chg_q[1]]);
    o_chg_min = min_take;
  end

  // ---------------------------------------------------------------------------
  // Unicast lanes: read U and Umin of the lane's queue, add the group's deltas
  // ---------------------------------------------------------------------------
  logic [UC_LANES-1:0] uc_act;
  ucq_t [UC_LANES-1:0] uc_idx;
  delta_t [UC_LANES-1:0] uc_u_d;  // +1 per charge, -n per release
  delta_t [UC_LANES-1:0] uc_umin_d;  // +1 per MIN charge, -a per lossy release
  logic [UC_LANES-1:0] uc_leader;
  logic [UC_LANES-1:0][UC_LANES-1:0] uc_member;

  always_comb begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      uc_act[p] = i_chg[p].valid;
      uc_idx[p] = chg_q[p];
      uc_u_d[p] = delta_t'(1);
      uc_umin_d[p] = delta_t'(min_take[p]);
    end
    for (int r = 0; r < ADM_NUM_QREL; r++) begin
      uc_act[NUM_PIPES+r] = i_rel[r].u_valid && (int'(i_rel[r].queue) < NUM_UC_QUEUES);
      uc_idx[NUM_PIPES+r] = ucq_t'(i_rel[r].queue);
      uc_u_d[NUM_PIPES+r] = -delta_t'({1'b0, i_rel[r].n});
      uc_umin_d[NUM_PIPES+r] = -delta_t'({1'b0, i_rel[r].a & {CNT_W{i_rel[r].umin_valid}}});
    end
  end

  stf_adm_grp #(
      .LANES(UC_LANES),
      .IDX_W(UCQ_W)
  ) u_uc_grp (
      .i_active(uc_act),
      .i_idx   (uc_idx),
      .o_leader(uc_leader),
      .o_member(uc_member)
  );

  delta_t [UC_LANES-1:0] uc_u_sum;
  delta_t [UC_LANES-1:0] uc_umin_sum;

  always_comb begin
    for (int l = 0; l < UC_LANES; l++) begin
      uc_u_sum[l] = delta_t'({1'b0, u_uc_r[uc_idx[l]]});
      uc_umin_sum[l] = delta_t'({1'b0, umin_r[uc_idx[l]]});
      for (int j = l; j < UC_LANES; j++) begin
        uc_u_sum[l] = uc_u_sum[l] + (uc_u_d[j] & {DW{uc_member[l][j]}});
        uc_umin_sum[l] = uc_umin_sum[l] + (uc_umin_d[j] & {DW{uc_member[l][j]}});
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Multicast lanes: U of the lane's queue plus the group's deltas
  // ---------------------------------------------------------------------------
  logic [MC_LANES-1:0] mc_act;
  mc_idx_t [MC_LANES-1:0] mc_idx;
  mdelta_t [MC_LANES-1:0] mc_d;  // +ncells per copy, -n per release
  logic [MC_LANES-1:0] mc_leader;
  logic [MC_LANES-1:0][MC_LANES-1:0] mc_member;
  mdelta_t [MC_LANES-1:0] mc_sum;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      mc_act[k] = i_cpy_add_valid[k];
      mc_idx[k] = mc_idx_t'(i_cpy_add[k].queue - queue_t'(NUM_UC_QUEUES));
      mc_d[k] = mdelta_t'(i_cpy_add[k].ncells);
    end
    for (int r = MC_REL_FIRST; r < ADM_NUM_QREL; r++) begin
      mc_act[2+r-MC_REL_FIRST] = i_rel[r].u_valid && (int'(i_rel[r].queue) >= NUM_UC_QUEUES);
      mc_idx[2+r-MC_REL_FIRST] = mc_idx_t'(i_rel[r].queue - queue_t'(NUM_UC_QUEUES));
      mc_d[2+r-MC_REL_FIRST] = -mdelta_t'({1'b0, i_rel[r].n});
    end
    for (int l = 0; l < MC_LANES; l++) begin
      mc_sum[l] = mdelta_t'({1'b0, u_mc_r[mc_idx[l]]});
      for (int j = l; j < MC_LANES; j++) begin
        mc_sum[l] = mc_sum[l] + (mc_d[j] & {MDW{mc_member[l][j]}});
      end
    end
  end

  stf_adm_grp #(
      .LANES(MC_LANES),
      .IDX_W(ADM_MCQ_W)
  ) u_mc_grp (
      .i_active(mc_act),
      .i_idx   (mc_idx),
      .o_leader(mc_leader),
      .o_member(mc_member)
  );

  // ---------------------------------------------------------------------------
  // Write-back: each queue takes the result of the group leader of its index (at most
  // one)
  // ---------------------------------------------------------------------------
  logic [NUM_UC_QUEUES-1:0][UC_LANES-1:0] uc_sel;
  logic [NUM_UC_QUEUES-1:0] uc_we;
  cnt_t [NUM_UC_QUEUES-1:0] u_wdata;
  cnt_t [NUM_UC_QUEUES-1:0] umin_wdata;
  logic [NUM_MC_QUEUES-1:0][MC_LANES-1:0] mc_sel;
  logic [NUM_MC_QUEUES-1:0] mc_we;
  logic [NUM_MC_QUEUES-1:0][UMC_W-1:0] mc_wdata;

  always_comb begin
    for (int q = 0; q < NUM_UC_QUEUES; q++) begin
      u_wdata[q] = '0;
      umin_wdata[q] = '0;
      for (int l = 0; l < UC_LANES; l++) begin
        uc_sel[q][l] = uc_leader[l] && (uc_idx[l] == ucq_t'(q));
        u_wdata[q] = u_wdata[q] | (cnt_t'(uc_u_sum[l]) & {CNT_W{uc_sel[q][l]}});
        umin_wdata[q] = umin_wdata[q] | (cnt_t'(uc_umin_sum[l]) & {CNT_W{uc_sel[q][l]}});
      end
      uc_we[q] = uc_sel[q] != '0;
    end
    for (int m = 0; m < NUM_MC_QUEUES; m++) begin
      mc_wdata[m] = '0;
      for (int l = 0; l < MC_LANES; l++) begin
        mc_sel[m][l] = mc_leader[l] && (mc_idx[l] == mc_idx_t'(m));
        mc_wdata[m]  = mc_wdata[m] | (UMC_W'(mc_sum[l]) & {UMC_W{mc_sel[m][l]}});
      end
      mc_we[m] = mc_sel[m] != '0;
    end
  end

  // ---------------------------------------------------------------------------
  // QMIN shadow: follows max(QMIN, Umin), one queue a cycle, so MIN_RSV = sum of
  // the shadows changes only by shadow updates: a cell moving a queue's MIN from
  // unused to used leaves it alone. Lag: a QMIN change reaches the shadow in 3 cycles.
  // ---------------------------------------------------------------------------
  logic [NUM_UC_QUEUES-1:0] adj_need;
  logic [NUM_UC_QUEUES-1:0] adj_need_r;
  logic [NUM_UC_QUEUES-1:0] adj_gnt;  // the index is used
  ucq_t adj_gnt_idx;
  logic adj_gnt_valid;
  logic adj_valid_r;
  ucq_t adj_q_r;
  cnt_t adj_target;
  logic adj_lower;
  logic adj_charged;
  logic adj_apply;
  logic signed [CNT_W:0] adj_delta;
  logic signed [CNT_W:0] adj_delta_r;

  always_comb begin
    for (int q = 0; q < NUM_UC_QUEUES; q++) begin
      adj_need[q] = qmin_shadow_r[q] != ((i_qmin[q] > umin_r[q]) ? i_qmin[q] : umin_r[q]);
    end
  end

  stf_rr_arb #(
      .N(NUM_UC_QUEUES)
  ) u_adj_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (adj_need_r),
      .i_advance  (1'b1),
      .o_gnt      (adj_gnt),
      .o_gnt_idx  (adj_gnt_idx),
      .o_gnt_valid(adj_gnt_valid)
  );

  logic unused_adj_gnt;
  assign unused_adj_gnt = ^adj_gnt;

  // The target is taken from this cycle's registers, so the update is exact. A
  // lowering waits while a MIN cell to the queue may be charged in the cycle.
  always_comb begin
    adj_target  = (i_qmin[adj_q_r] > umin_r[adj_q_r]) ? i_qmin[adj_q_r] : umin_r[adj_q_r];
    adj_lower   = adj_target < qmin_shadow_r[adj_q_r];
    adj_charged = 1'b0;
    for (int p = 0; p < NUM_PIPES; p++) begin
      adj_charged = adj_charged || (i_chg[p].valid && i_chg[p].lossy && chg_q[p] == adj_q_r);
    end
    adj_apply = adj_valid_r && !(adj_lower && adj_charged);
    adj_delta = adj_apply ?
        ($signed({1'b0, adj_target}) - $signed({1'b0, qmin_shadow_r[adj_q_r]})) : '0;
  end

  // ---------------------------------------------------------------------------
  // MIN_RSV, one cycle behind the shadows
  // ---------------------------------------------------------------------------
  logic signed [RSV_W+1:0] min_rsv_sum;

  assign min_rsv_sum = $signed({2'b00, min_rsv_r}) + (RSV_W + 2)'(adj_delta_r);

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      u_uc_r <= '0;
      u_mc_r <= '0;
      umin_r <= '0;
      for (int q = 0; q < NUM_UC_QUEUES; q++) begin
        qmin_shadow_r[q] <= cnt_t'(def_qmin(q % QUEUES_PER_PORT));
      end
      min_rsv_r <= RSV_W'(RSV_RESET);
      adj_need_r <= '0;
      adj_valid_r <= 1'b0;
      adj_q_r <= '0;
      adj_delta_r <= '0;
    end else begin
      for (int q = 0; q < NUM_UC_QUEUES; q++) begin
        if (uc_we[q]) begin
          u_uc_r[q] <= u_wdata[q];
          umin_r[q] <= umin_wdata[q];
        end
      end
      for (int m = 0; m < NUM_MC_QUEUES; m++) begin
        if (mc_we[m]) u_mc_r[m] <= mc_wdata[m];
      end
      if (adj_apply) qmin_shadow_r[adj_q_r] <= adj_target;
      min_rsv_r <= RSV_W'(min_rsv_sum);
      adj_need_r <= adj_need;
      adj_valid_r <= adj_gnt_valid;
      adj_q_r <= adj_gnt_idx;
      adj_delta_r <= adj_delta;
    end
  end

  assign o_u_uc = u_uc_r;
  assign o_u_mc = u_mc_r;
  assign o_umin = umin_r;
  assign o_min_rsv = min_rsv_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int REF_W = UMC_W + 5;  // wide enough for any cycle's events
  localparam int CNT_MAX = (1 << CNT_W) - 1;
  localparam int UMC_MAX = (1 << UMC_W) - 1;

  typedef logic signed [REF_W-1:0] ref_t;

  // Plain per-queue forms, event by event at full width, against the values written
  logic [NUM_UC_QUEUES-1:0] u_uc_bad;
  logic [NUM_UC_QUEUES-1:0] umin_bad;
  logic [NUM_MC_QUEUES-1:0] u_mc_bad;
  logic [NUM_UC_QUEUES-1:0] range_bad;
  logic [NUM_MC_QUEUES-1:0] mc_range_bad;
  logic [NUM_UC_QUEUES-1:0] shadow_bad;
  logic [NUM_UC_QUEUES-1:0] uc_writers_bad;
  logic [NUM_MC_QUEUES-1:0] mc_writers_bad;
  always_comb begin
    ref_t u_ref;
    ref_t umin_ref;
    cnt_t u_next;
    cnt_t umin_next;
    logic [UMC_W-1:0] mc_next;
    for (int q = 0; q < NUM_UC_QUEUES; q++) begin
      u_ref = ref_t'(u_uc_r[q]);
      umin_ref = ref_t'(umin_r[q]);
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (i_chg[p].valid && i_chg[p].queue == queue_t'(q)) begin
          u_ref = u_ref + ref_t'(1);
          if (min_take[p]) umin_ref = umin_ref + ref_t'(1);
        end
      end
      for (int r = 0; r < ADM_NUM_QREL; r++) begin
        if (i_rel[r].queue == queue_t'(q)) begin
          if (i_rel[r].u_valid) u_ref = u_ref - ref_t'(i_rel[r].n);
          if (i_rel[r].umin_valid) umin_ref = umin_ref - ref_t'(i_rel[r].a);
        end
      end
      u_next = uc_we[q] ? u_wdata[q] : u_uc_r[q];
      umin_next = uc_we[q] ? umin_wdata[q] : umin_r[q];
      u_uc_bad[q] = ref_t'(u_next) != u_ref;
      umin_bad[q] = ref_t'(umin_next) != umin_ref;
      range_bad[q] = (u_ref < 0) || (u_ref > ref_t'(CNT_MAX)) || (umin_ref < 0) ||
          (umin_ref > ref_t'(CNT_MAX));
      shadow_bad[q] = umin_r[q] > qmin_shadow_r[q];
      uc_writers_bad[q] = !$onehot0(uc_sel[q]);
    end
    for (int m = 0; m < NUM_MC_QUEUES; m++) begin
      u_ref = ref_t'(u_mc_r[m]);
      for (int k = 0; k < 2; k++) begin
        if (i_cpy_add_valid[k] && i_cpy_add[k].queue == queue_t'(NUM_UC_QUEUES + m)) begin
          u_ref = u_ref + ref_t'(i_cpy_add[k].ncells);
        end
      end
      for (int r = 0; r < ADM_NUM_QREL; r++) begin
        if (i_rel[r].u_valid && i_rel[r].queue == queue_t'(NUM_UC_QUEUES + m)) begin
          u_ref = u_ref - ref_t'(i_rel[r].n);
        end
      end
      mc_next = mc_we[m] ? mc_wdata[m] : u_mc_r[m];
      u_mc_bad[m] = ref_t'(mc_next) != u_ref;
      mc_range_bad[m] = (u_ref < 0) || (u_ref > ref_t'(UMC_MAX));
      mc_writers_bad[m] = !$onehot0(mc_sel[m]);
    end
  end

  a_counter_sums :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    u_uc_bad == '0 && umin_bad == '0 && u_mc_bad == '0);
  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    uc_writers_bad == '0 && mc_writers_bad == '0);

  // Reference for MIN_RSV: the sum of the shadows, one cycle late like it; and
  // the sum of max(QMIN, Umin) once no shadow differs from it.
  logic [RSV_W-1:0] min_rsv_ref_r;
  logic [RSV_W-1:0] min_rsv_qmin_ref_r;
  logic min_rsv_ref_valid_r;
  logic shadow_settled_r;
  always_ff @(posedge i_clk) begin
    logic [RSV_W-1:0] sum;
    logic [RSV_W-1:0] sum_qmin;
    sum = '0;
    sum_qmin = '0;
    for (int q = 0; q < NUM_UC_QUEUES; q++) begin
      sum = sum + RSV_W'(qmin_shadow_r[q]);
      sum_qmin = sum_qmin + RSV_W'((i_qmin[q] > umin_r[q]) ? i_qmin[q] : umin_r[q]);
    end
    min_rsv_ref_r <= sum;
    min_rsv_qmin_ref_r <= sum_qmin;
    min_rsv_ref_valid_r <= i_rst_n;
    shadow_settled_r <= (adj_need == '0);
    if (i_rst_n && min_rsv_ref_valid_r) begin
      a_min_rsv :
      assert (min_rsv_r == min_rsv_ref_r)
      else $error("MIN_RSV %0d, sum of shadows %0d", min_rsv_r, min_rsv_ref_r);
      if (shadow_settled_r) begin
        a_min_rsv_qmin :
        assert (min_rsv_r == min_rsv_qmin_ref_r)
        else $error("MIN_RSV %0d, sum of max(QMIN, Umin) %0d", min_rsv_r, min_rsv_qmin_ref_r);
      end
    end
  end

  a_u_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) range_bad == '0);
  a_u_mc_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mc_range_bad == '0);
  a_umin_le_shadow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shadow_bad == '0);
  a_min_rsv_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    min_rsv_sum >= 0 && min_rsv_sum < (RSV_W + 2)'(1 << RSV_W));
  a_chg_uc_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_chg[0].valid |-> int'(i_chg[0].queue) < NUM_UC_QUEUES);
  a_chg1_uc_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_chg[1].valid |-> int'(i_chg[1].queue) < NUM_UC_QUEUES);
  a_cpy_mc_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cpy_add_valid[0] |-> int'(i_cpy_add[0].queue) >= NUM_UC_QUEUES);
  a_cpy1_mc_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cpy_add_valid[1] |-> int'(i_cpy_add[1].queue) >= NUM_UC_QUEUES);
  // stf_ing's ports have no multicast lane; a MIN release is of a unicast queue
  for (genvar r = 0; r < ADM_NUM_QREL; r++) begin : g_assert_rel
    if (r < MC_REL_FIRST) begin : g_uc_only
      a_uc_queue :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rel[r].u_valid |-> int'(i_rel[r].queue) < NUM_UC_QUEUES);
    end
    a_umin_uc :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rel[r].umin_valid |-> i_rel[r].u_valid && int'(i_rel[r].queue) < NUM_UC_QUEUES);
  end
`endif

endmodule
