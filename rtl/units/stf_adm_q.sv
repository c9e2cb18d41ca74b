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

  localparam int SUM_W = UMC_W + 4;  // signed per-counter sum of this cycle's updates
  localparam int RSV_RESET = def_min_rsv();

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [UCQ_W-1:0] ucq_t;
  typedef logic [ADM_MCQ_W-1:0] mc_idx_t;

  cnt_t [NUM_UC_QUEUES-1:0] u_uc_r;
  logic [NUM_MC_QUEUES-1:0][UMC_W-1:0] u_mc_r;
  cnt_t [NUM_UC_QUEUES-1:0] umin_r;
  cnt_t [NUM_UC_QUEUES-1:0] qmin_shadow_r;  // QMIN as the accounting uses it
  logic [RSV_W-1:0] min_rsv_r;

  sum_t [NUM_UC_QUEUES-1:0] u_uc_sum;
  sum_t [NUM_MC_QUEUES-1:0] u_mc_sum;
  sum_t [NUM_UC_QUEUES-1:0] umin_sum;

  // ---------------------------------------------------------------------------
  // MIN choice: local to each queue, so no queue mux sits before the counters.
  // Pipe 1 sees pipe 0's MIN cell when both charge the same queue.
  // ---------------------------------------------------------------------------
  logic [NUM_PIPES-1:0][NUM_UC_QUEUES-1:0] chg_hit;  // unicast cell to queue q
  logic [NUM_PIPES-1:0][NUM_UC_QUEUES-1:0] lossy_hit;  // lossy unicast cell to queue q
  logic [NUM_PIPES-1:0][NUM_UC_QUEUES-1:0] min_take;
  logic [NUM_UC_QUEUES-1:0] min_open2;  // room for two MIN cells
  cnt_t [NUM_UC_QUEUES-1:0] shadow_gap;

  // MIN needs room under both QMIN and its shadow: exact to QMIN at once when
  // it is lowered, and the shadow never falls below Umin when raised.
  always_comb begin
    for (int q = 0; q < NUM_UC_QUEUES; q++) begin
      shadow_gap[q] = qmin_shadow_r[q] - umin_r[q];  // >= 0: Umin never passes the shadow
      o_min_open[q] = (shadow_gap[q] != '0) && (umin_r[q] < i_qmin[q]);
      min_open2[q] = (shadow_gap[q][CNT_W-1:1] != '0)
                     && ({1'b0, umin_r[q]} + 1'b1 < {1'b0, i_qmin[q]});
      for (int p = 0; p < NUM_PIPES; p++) begin
        chg_hit[p][q]   = i_chg[p].valid && (i_chg[p].queue == queue_t'(q));
        lossy_hit[p][q] = chg_hit[p][q] && i_chg[p].lossy;
      end
      min_take[0][q] = lossy_hit[0][q] && o_min_open[q];
      min_take[1][q] = lossy_hit[1][q] && (min_take[0][q] ? min_open2[q] : o_min_open[q]);
    end
    for (int p = 0; p < NUM_PIPES; p++) begin
      o_chg_min[p] = (min_take[p] != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Counter updates: every source of the cycle summed per counter. Operands are masked
  // by their queue match and summed unconditionally, so that each counter's update is
  // one multi-operand add (carry-save tree, one carry-propagate adder) rather than a
  // chain of conditional adds.
  // ---------------------------------------------------------------------------
  always_comb begin
    logic  hit;
    cnt_t  rel_n;
    cnt_t  rel_a;
    ccnt_t cpy_n;
    for (int q = 0; q < NUM_UC_QUEUES; q++) begin
      u_uc_sum[q] = sum_t'(u_uc_r[q]);
      umin_sum[q] = sum_t'(umin_r[q]);
      for (int p = 0; p < NUM_PIPES; p++) begin
        u_uc_sum[q] = u_uc_sum[q] + sum_t'(chg_hit[p][q]);
        umin_sum[q] = umin_sum[q] + sum_t'(min_take[p][q]);
      end
      for (int r = 0; r < ADM_NUM_QREL; r++) begin
        hit = i_rel[r].queue == queue_t'(q);
        rel_n = i_rel[r].n & {CNT_W{i_rel[r].u_valid && hit}};
        rel_a = i_rel[r].a & {CNT_W{i_rel[r].umin_valid && hit}};
        u_uc_sum[q] = u_uc_sum[q] - sum_t'(rel_n);
        umin_sum[q] = umin_sum[q] - sum_t'(rel_a);
      end
    end
    for (int m = 0; m < NUM_MC_QUEUES; m++) begin
      u_mc_sum[m] = sum_t'(u_mc_r[m]);
      for (int k = 0; k < 2; k++) begin
        hit = i_cpy_add_valid[k] && i_cpy_add[k].queue == queue_t'(NUM_UC_QUEUES + m);
        cpy_n = i_cpy_add[k].ncells & {CCNT_W{hit}};
        u_mc_sum[m] = u_mc_sum[m] + sum_t'(cpy_n);
      end
      for (int r = 0; r < ADM_NUM_QREL; r++) begin
        hit = i_rel[r].u_valid && i_rel[r].queue == queue_t'(NUM_UC_QUEUES + m);
        rel_n = i_rel[r].n & {CNT_W{hit}};
        u_mc_sum[m] = u_mc_sum[m] - sum_t'(rel_n);
      end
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
      adj_charged = adj_charged || lossy_hit[p][adj_q_r];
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
        u_uc_r[q] <= cnt_t'(u_uc_sum[q]);
        umin_r[q] <= cnt_t'(umin_sum[q]);
      end
      for (int m = 0; m < NUM_MC_QUEUES; m++) u_mc_r[m] <= UMC_W'(u_mc_sum[m]);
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
  localparam sum_t CNT_MAX = sum_t'((1 << CNT_W) - 1);
  localparam sum_t UMC_MAX = sum_t'((1 << UMC_W) - 1);

  logic [NUM_UC_QUEUES-1:0] u_uc_bad;
  logic [NUM_MC_QUEUES-1:0] u_mc_bad;
  logic [NUM_UC_QUEUES-1:0] umin_bad;
  logic [NUM_UC_QUEUES-1:0] shadow_bad;

  always_comb begin
    for (int q = 0; q < NUM_UC_QUEUES; q++) begin
      u_uc_bad[q]   = (u_uc_sum[q] < 0) || (u_uc_sum[q] > CNT_MAX);
      umin_bad[q]   = (umin_sum[q] < 0) || (umin_sum[q] > CNT_MAX);
      shadow_bad[q] = umin_r[q] > qmin_shadow_r[q];
    end
    for (int m = 0; m < NUM_MC_QUEUES; m++) begin
      u_mc_bad[m] = (u_mc_sum[m] < 0) || (u_mc_sum[m] > UMC_MAX);
    end
  end

  // The masked counter sums against the releases and copies taken one by one
  logic [NUM_UC_QUEUES-1:0] u_uc_ref_bad;
  logic [NUM_UC_QUEUES-1:0] umin_ref_bad;
  logic [NUM_MC_QUEUES-1:0] u_mc_ref_bad;
  always_comb begin
    sum_t u_ref;
    sum_t umin_ref;
    for (int q = 0; q < NUM_UC_QUEUES; q++) begin
      u_ref = sum_t'(u_uc_r[q]);
      umin_ref = sum_t'(umin_r[q]);
      for (int p = 0; p < NUM_PIPES; p++) begin
        u_ref = u_ref + sum_t'(chg_hit[p][q]);
        umin_ref = umin_ref + sum_t'(min_take[p][q]);
      end
      for (int r = 0; r < ADM_NUM_QREL; r++) begin
        if (i_rel[r].queue == queue_t'(q)) begin
          if (i_rel[r].u_valid) u_ref = u_ref - sum_t'(i_rel[r].n);
          if (i_rel[r].umin_valid) umin_ref = umin_ref - sum_t'(i_rel[r].a);
        end
      end
      u_uc_ref_bad[q] = u_uc_sum[q] != u_ref;
      umin_ref_bad[q] = umin_sum[q] != umin_ref;
    end
    for (int m = 0; m < NUM_MC_QUEUES; m++) begin
      u_ref = sum_t'(u_mc_r[m]);
      for (int k = 0; k < 2; k++) begin
        if (i_cpy_add_valid[k] && i_cpy_add[k].queue == queue_t'(NUM_UC_QUEUES + m)) begin
          u_ref = u_ref + sum_t'(i_cpy_add[k].ncells);
        end
      end
      for (int r = 0; r < ADM_NUM_QREL; r++) begin
        if (i_rel[r].u_valid && i_rel[r].queue == queue_t'(NUM_UC_QUEUES + m)) begin
          u_ref = u_ref - sum_t'(i_rel[r].n);
        end
      end
      u_mc_ref_bad[m] = u_mc_sum[m] != u_ref;
    end
  end

  a_counter_sums :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    u_uc_ref_bad == '0 && umin_ref_bad == '0 && u_mc_ref_bad == '0);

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

  a_u_uc_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_uc_bad == '0);
  a_u_mc_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_mc_bad == '0);
  a_umin_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) umin_bad == '0);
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
`endif

endmodule
