// Per-queue counters of stf_adm: U, Umin, the QMIN shadow and MIN_RSV (the MIN space
// of all queues, used or not), and the MIN/SHARED choice of each lossy unicast charge.
// Releases and copy adds are registered here and applied the cycle after they arrive;
// QMIN is registered too.

module stf_adm_q
  import stf_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic       [NUM_UC_QUEUES-1:0][CNT_W-1:0] i_qmin,
    // Charges of this cycle; o_chg_min, registered: the lossy unicast charge went to MIN
    input  adm_q_chg_t [    NUM_PIPES-1:0]            i_chg,
    output logic       [    NUM_PIPES-1:0]            o_chg_min,
    // Accepted copies: U[queue] += ncells
    input  logic       [              1:0]            i_cpy_add_valid,
    input  copy_req_t  [              1:0]            i_cpy_add,
    // Releases of this cycle
    input  adm_q_rel_t [ ADM_NUM_QREL-1:0]            i_rel,
    // SOP cycle 2 queue of each pipe; Umin and no MIN room of it, registered (cycle 3)
    input  queue_t     [    NUM_PIPES-1:0]            i_sop_queue,
    output cnt_t       [    NUM_PIPES-1:0]            o_sop_umin,
    output logic       [    NUM_PIPES-1:0]            o_sop_min_full,
    // Counters (registers, this cycle)
    output cnt_t       [NUM_UC_QUEUES-1:0]            o_u_uc,
    output logic       [NUM_MC_QUEUES-1:0][UMC_W-1:0] o_u_mc,
    // MIN_RSV = sum of max(QMIN, Umin), as of the previous cycle's counters
    output logic       [        RSV_W-1:0]            o_min_rsv
);

  // Each egress pipe's queues (the queue's top bit) form a bank. Lanes of a bank: the
  // release ports of stf_ing 0/1 (unicast only), of its own stf_rd, and of stf_qm; for
  // multicast the two copy adds first. Charges are per-entry increments.
  localparam int UCQ_PER_BANK = NUM_UC_QUEUES / NUM_PIPES;
  localparam int MCQ_PER_BANK = NUM_MC_QUEUES / NUM_PIPES;
  localparam int UCB_W = UCQ_W - PIPE_W;
  localparam int MCB_W = ADM_MCQ_W - PIPE_W;
  localparam int UC_LANES = NUM_PIPES + 2;  // ing 0/1, rd of the bank, qm
  localparam int MC_LANES = 2 + 2;  // copies 0/1, rd of the bank, qm
  localparam int UC_CUT_LANE = UC_LANES - 1;
  localparam int MC_CUT_LANE = MC_LANES - 1;
  localparam int RSV_RESET = def_min_rsv();

  typedef logic [UCQ_W-1:0] ucq_t;
  typedef logic [ADM_MCQ_W-1:0] mc_idx_t;
  typedef logic [UCB_W-1:0] ucb_idx_t;
  typedef logic [MCB_W-1:0] mcb_idx_t;

  cnt_t [NUM_UC_QUEUES-1:0] u_uc_r;
  logic [NUM_MC_QUEUES-1:0][UMC_W-1:0] u_mc_r;
  cnt_t [NUM_UC_QUEUES-1:0] umin_r;
  cnt_t [NUM_UC_QUEUES-1:0] qmin_shadow_r;  // QMIN as the accounting uses it
  logic [RSV_W-1:0] min_rsv_r;
  cnt_t [NUM_UC_QUEUES-1:0] qmin_r;
  adm_q_rel_t [ADM_NUM_QREL-1:0] rel_r;
  logic [1:0] cpy_add_valid_r;
  copy_req_t [1:0] cpy_add_r;

  // ---------------------------------------------------------------------------
  // MIN choice. MIN needs room under both QMIN (registered) and its shadow: exact to
  // QMIN the cycle after it is lowered, and the shadow never falls below Umin when raised. Room >= 1 and
  // room >= 2 are computed per queue from the counters, so a charge only selects its
  // queue's bits. Pipe 1 sees pipe 0's MIN cell when both charge the same queue.
  // ---------------------------------------------------------------------------
  logic [NUM_UC_QUEUES-1:0] at_shadow;  // Umin == shadow: no MIN room
  logic [NUM_UC_QUEUES-1:0] below_qmin;  // Umin < QMIN
  logic [NUM_UC_QUEUES-1:0] shadow_is_qmin;
  logic [NUM_UC_QUEUES-1:0] min_open;  // MIN room >= 1
  logic [NUM_UC_QUEUES-1:0] min_open2;  // MIN room >= 2
  ucq_t [NUM_PIPES-1:0] chg_q;
  logic [NUM_PIPES-1:0] min_take;
  logic [NUM_PIPES-1:0] chg_min_r;
  logic chg_same_q;

  // MIN room is min(shadow, QMIN) - Umin, with Umin <= shadow
  always_comb begin
    logic [CNT_W:0] qmin_room;  // QMIN - Umin, negative when QMIN was lowered below Umin
    cnt_t shadow_room;
    for (int q = 0; q < NUM_UC_QUEUES; q++) begin
      qmin_room = {1'b0, qmin_r[q]} - {1'b0, umin_r[q]};
      shadow_room = qmin_shadow_r[q] - umin_r[q];
      at_shadow[q] = shadow_room == '0;
      below_qmin[q] = !qmin_room[CNT_W] && (qmin_room != '0);
      shadow_is_qmin[q] = qmin_shadow_r[q] == qmin_r[q];
      min_open[q] = !at_shadow[q] && below_qmin[q];
      min_open2[q] = !qmin_room[CNT_W] && (qmin_room[CNT_W-1:1] != '0) &&
          (shadow_room[CNT_W-1:1] != '0);
    end
    for (int p = 0; p < NUM_PIPES; p++) chg_q[p] = ucq_t'(i_chg[p].queue);
    chg_same_q = i_chg[0].valid && i_chg[1].valid && (chg_q[0] == chg_q[1]);
    min_take[0] = i_chg[0].valid && i_chg[0].lossy && min_open[chg_q[0]];
    min_take[1] = i_chg[1].valid && i_chg[1].lossy &&
        ((min_take[0] && chg_same_q) ? min_open2[chg_q[1]] : min_open[chg_q[1]]);
  end

  // SOP cycle 2 reads of its queue, registered for cycle 3
  cnt_t [NUM_PIPES-1:0] sop_umin_r;
  logic [NUM_PIPES-1:0] sop_min_full_r;

  // ---------------------------------------------------------------------------
  // Banks: per-entry charge counts and the release lanes
  // ---------------------------------------------------------------------------
  logic [NUM_UC_QUEUES-1:0][1:0] u_inc;  // cells charged to the queue, 0 to 2
  logic [NUM_UC_QUEUES-1:0][1:0] umin_inc;  // of those, MIN cells
  logic [NUM_MC_QUEUES-1:0][0:0] mc_inc;
  cnt_t [NUM_UC_QUEUES-1:0] u_nxt;
  cnt_t [NUM_UC_QUEUES-1:0] umin_nxt;
  logic [NUM_MC_QUEUES-1:0][UMC_W-1:0] u_mc_nxt;
  logic [NUM_PIPES-1:0][UC_LANES-1:0] u_lane_valid;
  logic [NUM_PIPES-1:0][UC_LANES-1:0] umin_lane_valid;
  ucb_idx_t [NUM_PIPES-1:0][UC_LANES-1:0] uc_lane_idx;
  cnt_t [NUM_PIPES-1:0][UC_LANES-1:0] u_lane_n;
  cnt_t [NUM_PIPES-1:0][UC_LANES-1:0] umin_lane_n;
  logic [NUM_PIPES-1:0][MC_LANES-1:0] mc_lane_valid;
  mcb_idx_t [NUM_PIPES-1:0][MC_LANES-1:0] mc_lane_idx;
  logic [NUM_PIPES-1:0][MC_LANES-1:0][UMC_W-1:0] mc_lane_n;

  // Release port of unicast bank lane l: ing 0/1, the bank's rd, qm
  function automatic int uc_lane_port(input int bank, input int l);
    if (l < NUM_PIPES) return l;
    if (l == NUM_PIPES) return NUM_PIPES + bank;
    return ADM_REL_QM;
  endfunction

  // A queue's MIN cells of the cycle from its own room bits (the same choice as
  // min_take, without the queue select in the path)
  always_comb begin
    int r;
    logic uc_rel;
    logic mc_rel;
    mc_idx_t mcq;
    logic take0;
    logic take1;
    for (int q = 0; q < NUM_UC_QUEUES; q++) begin
      u_inc[q] = '0;
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (i_chg[p].valid && chg_q[p] == ucq_t'(q)) u_inc[q] = u_inc[q] + 2'd1;
      end
      take0 = i_chg[0].valid && i_chg[0].lossy && (chg_q[0] == ucq_t'(q)) && min_open[q];
      take1 = i_chg[1].valid && i_chg[1].lossy && (chg_q[1] == ucq_t'(q)) &&
          (take0 ? min_open2[q] : min_open[q]);
      umin_inc[q] = 2'(take0) + 2'(take1);
    end
    for (int m = 0; m < NUM_MC_QUEUES; m++) mc_inc[m] = 1'b0;
    for (int b = 0; b < NUM_PIPES; b++) begin
      for (int l = 0; l < UC_LANES; l++) begin
        r = uc_lane_port(b, l);
        uc_rel = rel_r[r].u_valid && (int'(rel_r[r].queue) < NUM_UC_QUEUES) &&
            (rel_r[r].queue[UCQ_W-1-:PIPE_W] == PIPE_W'(b));
        u_lane_valid[b][l] = uc_rel;
        umin_lane_valid[b][l] = uc_rel && rel_r[r].umin_valid;
        uc_lane_idx[b][l] = ucb_idx_t'(rel_r[r].queue);
        u_lane_n[b][l] = rel_r[r].n;
        umin_lane_n[b][l] = rel_r[r].a;
      end
      for (int k = 0; k < 2; k++) begin
        mcq = mc_idx_t'(cpy_add_r[k].queue - queue_t'(NUM_UC_QUEUES));
        mc_lane_valid[b][k] = cpy_add_valid_r[k] && (mcq[ADM_MCQ_W-1-:PIPE_W] == PIPE_W'(b));
        mc_lane_idx[b][k] = mcb_idx_t'(mcq);
        mc_lane_n[b][k] = UMC_W'(cpy_add_r[k].ncells);
      end
      for (int l = 2; l < MC_LANES; l++) begin
        r = (l == 2) ? NUM_PIPES + b : ADM_REL_QM;
        mcq = mc_idx_t'(rel_r[r].queue - queue_t'(NUM_UC_QUEUES));
        mc_rel = rel_r[r].u_valid && (int'(rel_r[r].queue) >= NUM_UC_QUEUES);
        mc_lane_valid[b][l] = mc_rel && (mcq[ADM_MCQ_W-1-:PIPE_W] == PIPE_W'(b));
        mc_lane_idx[b][l] = mcb_idx_t'(mcq);
        mc_lane_n[b][l] = UMC_W'(rel_r[r].n);
      end
    end
  end

  for (genvar b = 0; b < NUM_PIPES; b++) begin : g_bank
    stf_adm_tab #(
        .ENTRIES     (UCQ_PER_BANK),
        .IDX_W       (UCB_W),
        .W           (CNT_W),
        .LANES       (UC_LANES),
        .INC_W       (2),
        .NARROW_LANES(~(UC_LANES'(1) << UC_CUT_LANE))
    ) u_u (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_inc       (u_inc[b*UCQ_PER_BANK+:UCQ_PER_BANK]),
        .i_lane_valid(u_lane_valid[b]),
        .i_lane_idx  (uc_lane_idx[b]),
        .i_lane_n    (u_lane_n[b]),
        .o_cnt       (u_uc_r[b*UCQ_PER_BANK+:UCQ_PER_BANK]),
        .o_cnt_nxt   (u_nxt[b*UCQ_PER_BANK+:UCQ_PER_BANK])
    );

    stf_adm_tab #(
        .ENTRIES     (UCQ_PER_BANK),
        .IDX_W       (UCB_W),
        .W           (CNT_W),
        .LANES       (UC_LANES),
        .INC_W       (2),
        .NARROW_LANES(~(UC_LANES'(1) << UC_CUT_LANE)),
        .LATE_INC    (1'b1)
    ) u_umin (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_inc       (umin_inc[b*UCQ_PER_BANK+:UCQ_PER_BANK]),
        .i_lane_valid(umin_lane_valid[b]),
        .i_lane_idx  (uc_lane_idx[b]),
        .i_lane_n    (umin_lane_n[b]),
        .o_cnt       (umin_r[b*UCQ_PER_BANK+:UCQ_PER_BANK]),
        .o_cnt_nxt   (umin_nxt[b*UCQ_PER_BANK+:UCQ_PER_BANK])
    );

    stf_adm_tab #(
        .ENTRIES     (MCQ_PER_BANK),
        .IDX_W       (MCB_W),
        .W           (UMC_W),
        .LANES       (MC_LANES),
        .INC_W       (1),
        .ADD_LANES   (MC_LANES'(2'b11)),
        .NARROW_LANES(~(MC_LANES'(1) << MC_CUT_LANE))
    ) u_mc (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_inc       (mc_inc[b*MCQ_PER_BANK+:MCQ_PER_BANK]),
        .i_lane_valid(mc_lane_valid[b]),
        .i_lane_idx  (mc_lane_idx[b]),
        .i_lane_n    (mc_lane_n[b]),
        .o_cnt       (u_mc_r[b*MCQ_PER_BANK+:MCQ_PER_BANK]),
        .o_cnt_nxt   (u_mc_nxt[b*MCQ_PER_BANK+:MCQ_PER_BANK])
    );
  end

  // ---------------------------------------------------------------------------
  // QMIN shadow: follows max(QMIN, Umin), one queue a cycle, so MIN_RSV = sum of
  // the shadows changes only by shadow updates: a cell moving a queue's MIN from
  // unused to used leaves it alone. Lag: a QMIN change reaches the shadow in 4 cycles.
  // The granted queue's QMIN is registered with its index; a QMIN changed again in
  // between leaves the queue in need, so it is adjusted again.
  // ---------------------------------------------------------------------------
  logic [NUM_UC_QUEUES-1:0] adj_need;
  logic [NUM_UC_QUEUES-1:0] adj_need_r;
  logic [NUM_UC_QUEUES-1:0] adj_gnt;  // the index is used
  ucq_t adj_gnt_idx;
  logic adj_gnt_valid;
  logic adj_valid_r;
  ucq_t adj_q_r;
  cnt_t adj_qmin_r;
  cnt_t adj_target;
  logic adj_lower;
  logic adj_charged;
  logic adj_apply;
  logic signed [CNT_W:0] adj_delta;
  logic signed [CNT_W:0] adj_delta_r;

  always_comb begin
    for (int q = 0; q < NUM_UC_QUEUES; q++) begin
      // shadow == max(QMIN, Umin) when it equals QMIN (Umin <= shadow), or Umin >= QMIN
      adj_need[q] = !shadow_is_qmin[q] && !(at_shadow[q] && !below_qmin[q]);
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

  // Umin is taken from this cycle's registers, so the shadow never falls below it. A
  // lowering waits while a MIN cell to the queue may be charged in the cycle.
  always_comb begin
    adj_target  = (adj_qmin_r > umin_r[adj_q_r]) ? adj_qmin_r : umin_r[adj_q_r];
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
      for (int q = 0; q < NUM_UC_QUEUES; q++) begin
        qmin_shadow_r[q] <= cnt_t'(def_qmin(q % QUEUES_PER_PORT));
      end
      min_rsv_r <= RSV_W'(RSV_RESET);
      adj_need_r <= '0;
      adj_valid_r <= 1'b0;
      adj_q_r <= '0;
      adj_qmin_r <= '0;
      adj_delta_r <= '0;
      for (int q = 0; q < NUM_UC_QUEUES; q++) qmin_r[q] <= cnt_t'(def_qmin(q % QUEUES_PER_PORT));
      rel_r <= '0;
      cpy_add_valid_r <= '0;
      cpy_add_r <= '0;
      chg_min_r <= '0;
      sop_umin_r <= '0;
      sop_min_full_r <= '0;
    end else begin
      if (adj_apply) qmin_shadow_r[adj_q_r] <= adj_target;
      min_rsv_r <= RSV_W'(min_rsv_sum);
      adj_need_r <= adj_need;
      adj_valid_r <= adj_gnt_valid;
      adj_q_r <= adj_gnt_idx;
      adj_qmin_r <= qmin_r[adj_gnt_idx];
      qmin_r <= i_qmin;
      adj_delta_r <= adj_delta;
      rel_r <= i_rel;
      cpy_add_valid_r <= i_cpy_add_valid;
      cpy_add_r <= i_cpy_add;
      chg_min_r <= min_take;
      for (int p = 0; p < NUM_PIPES; p++) begin
        sop_umin_r[p] <= umin_r[ucq_t'(i_sop_queue[p])];
        sop_min_full_r[p] <= !min_open[ucq_t'(i_sop_queue[p])];
      end
    end
  end

  assign o_chg_min = chg_min_r;
  assign o_sop_umin = sop_umin_r;
  assign o_sop_min_full = sop_min_full_r;
  assign o_u_uc = u_uc_r;
  assign o_u_mc = u_mc_r;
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
  always_comb begin
    ref_t u_ref;
    ref_t umin_ref;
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
        if (rel_r[r].queue == queue_t'(q)) begin
          if (rel_r[r].u_valid) u_ref = u_ref - ref_t'(rel_r[r].n);
          if (rel_r[r].umin_valid) umin_ref = umin_ref - ref_t'(rel_r[r].a);
        end
      end
      u_uc_bad[q] = ref_t'(u_nxt[q]) != u_ref;
      umin_bad[q] = ref_t'(umin_nxt[q]) != umin_ref;
      range_bad[q] = (u_ref < 0) || (u_ref > ref_t'(CNT_MAX)) || (umin_ref < 0) ||
          (umin_ref > ref_t'(CNT_MAX));
      shadow_bad[q] = umin_r[q] > qmin_shadow_r[q];
    end
    for (int m = 0; m < NUM_MC_QUEUES; m++) begin
      u_ref = ref_t'(u_mc_r[m]);
      for (int k = 0; k < 2; k++) begin
        if (cpy_add_valid_r[k] && cpy_add_r[k].queue == queue_t'(NUM_UC_QUEUES + m)) begin
          u_ref = u_ref + ref_t'(cpy_add_r[k].ncells);
        end
      end
      for (int r = 0; r < ADM_NUM_QREL; r++) begin
        if (rel_r[r].u_valid && rel_r[r].queue == queue_t'(NUM_UC_QUEUES + m)) begin
          u_ref = u_ref - ref_t'(rel_r[r].n);
        end
      end
      u_mc_bad[m] = ref_t'(u_mc_nxt[m]) != u_ref;
      mc_range_bad[m] = (u_ref < 0) || (u_ref > ref_t'(UMC_MAX));
    end
  end

  a_counter_sums :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    u_uc_bad == '0 && umin_bad == '0 && u_mc_bad == '0);

  // MIN choice from the plain room, min(QMIN, shadow) - Umin, of each charge's queue
  logic [NUM_PIPES-1:0] min_take_ref;
  always_comb begin
    ref_t room;
    ref_t need;
    min_take_ref = '0;
    for (int p = 0; p < NUM_PIPES; p++) begin
      room = ((qmin_r[chg_q[p]] < qmin_shadow_r[chg_q[p]]) ? ref_t'(qmin_r[chg_q[p]]) :
          ref_t'(qmin_shadow_r[chg_q[p]])) - ref_t'(umin_r[chg_q[p]]);
      need = ref_t'(1) + ((p == 1 && min_take_ref[0] && chg_same_q) ? ref_t'(1) : ref_t'(0));
      min_take_ref[p] = i_chg[p].valid && i_chg[p].lossy && (room >= need);
    end
  end

  a_min_choice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) min_take == min_take_ref);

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
      sum_qmin = sum_qmin + RSV_W'((qmin_r[q] > umin_r[q]) ? qmin_r[q] : umin_r[q]);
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
  // stf_ing's ports have no multicast lane, and stf_rd's none in the other pipe's
  // bank; a MIN release is of a unicast queue
  for (genvar r = 0; r < ADM_NUM_QREL; r++) begin : g_assert_rel
    if (r < NUM_PIPES) begin : g_uc_only
      a_uc_queue :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rel[r].u_valid |-> int'(i_rel[r].queue) < NUM_UC_QUEUES);
    end else if (r < ADM_REL_QM) begin : g_own_pipe
      a_own_bank :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rel[r].u_valid |-> queue_port(
          i_rel[r].queue
      ) >> PPORT_W == PORT_W'(r - NUM_PIPES));
    end
    a_umin_uc :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rel[r].umin_valid |-> i_rel[r].u_valid && int'(i_rel[r].queue) < NUM_UC_QUEUES);
  end
`endif

endmodule
