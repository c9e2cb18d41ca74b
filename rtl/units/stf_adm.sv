// Buffer accounting and admission: per-cell bucket charging, running counters,
// SHFREE, dynamic thresholds, drop reasons, releases, XOFF/XON per lossless PG.
// Timing contract: unit contracts, "stf_adm timing".

module stf_adm
  import stf_pkg::*;
(
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  cfg_t                                     i_cfg,
    // SOP requests, answered ADM_WAIT cycles later
    input  logic        [ NUM_PIPES-1:0]             i_req_valid,
    input  adm_req_t    [ NUM_PIPES-1:0]             i_req,
    output logic        [ NUM_PIPES-1:0]             o_rsp_valid,
    output adm_rsp_t    [ NUM_PIPES-1:0]             o_rsp,
    // Per-cell charges, bucket answered one cycle later
    input  logic        [ NUM_PIPES-1:0]             i_chg_valid,
    input  charge_t     [ NUM_PIPES-1:0]             i_chg,
    output bucket_e     [ NUM_PIPES-1:0]             o_chg_bucket,
    // Releases: stf_ing rollbacks, stf_rd last egress beats, stf_mcr reclaimed
    // cells, stf_qm queue cuts
    input  logic        [ NUM_PIPES-1:0]             i_rel_ing_valid,
    input  release_t    [ NUM_PIPES-1:0]             i_rel_ing,
    input  logic        [ NUM_PIPES-1:0]             i_rel_rd_valid,
    input  release_t    [ NUM_PIPES-1:0]             i_rel_rd,
    input  logic        [MC_REL_LANES-1:0]           i_rel_mcr_valid,
    input  release_t    [MC_REL_LANES-1:0]           i_rel_mcr,
    input  logic                                     i_rel_qm_valid,
    input  release_t                                 i_rel_qm,
    // Cells lost to memory errors (qm, rd 0/1, mcr, fcm): LEAKED
    input  logic        [ADM_NUM_LEAK-1:0]           i_leak_valid,
    input  cnt_t        [ADM_NUM_LEAK-1:0]           i_leak_cells,
    // Released multicast cells the reclaim walker has not freed yet
    input  cnt_t                                     i_reclaim_cells,
    // Per-copy checks of stf_mcr, answered MC_CHK_WAIT - 1 cycles later (registered)
    input  logic        [           1:0]             i_cpy_valid,
    input  copy_req_t   [           1:0]             i_cpy,
    output copy_rsp_t   [           1:0]             o_cpy,
    // Verdicts of stf_cng: points 0/1 SOP of each pipe, 2/3 copies
    output logic        [           3:0]             o_cng_valid,
    output queue_t      [           3:0]             o_cng_queue,
    output cnt_t        [           3:0]             o_cng_depth,
    input  logic        [           3:0]             i_cng_mark,
    input  logic        [           3:0]             i_cng_drop,
    input  ucq_map_t                                 i_storm,  // PFC watchdog, registered
    // PFC and status
    output logic        [ NUM_PORTS-1:0][NUM_TC-1:0] o_pfc_xoff,
    output cnt_t        [NUM_QUEUES-1:0]             o_qdepth,
    output cnt_t        [    NUM_PG-1:0]             o_pg_p,   // statistics: P and HR
    output cnt_t        [    NUM_PG-1:0]             o_pg_hr,
    output adm_status_t                              o_status
);

  localparam int SHF_W = RSV_W + 2;  // signed SHFREE arithmetic
  localparam int REL_SUM_W = CNT_W + 3;  // one cycle's releases of a total
  localparam int SHFREE_BASE = NUM_CELLS - SKID_CELLS;

  typedef logic [UCQ_W-1:0] ucq_t;
  typedef logic [ADM_MCQ_W-1:0] mc_idx_t;
  typedef logic [REL_SUM_W-1:0] rel_sum_t;

  // alpha x SHFREE, alpha = 2^k with k clamped to ALPHA_MIN .. ALPHA_MAX
  function automatic logic [THR_W-1:0] alpha_scale(input cnt_t shfree, input alpha_t k);
    alpha_t kc;
    kc = alpha_clamp(k);
    if (kc >= 0) return THR_W'(shfree) << kc;
    return THR_W'(shfree >> (-kc));
  endfunction

  // Counter state from the sub-blocks
  cnt_t [NUM_UC_QUEUES-1:0] u_uc;
  logic [NUM_MC_QUEUES-1:0][UMC_W-1:0] u_mc;
  logic [RSV_W-1:0] min_rsv;
  logic [NUM_PG-1:0] xoff;
  pg_t [NUM_PIPES-1:0] s2_pg_r;  // SOP cycle 2: the frame's PG
  logic [NUM_PIPES-1:0] s3_xoff;  // SOP cycle 3: its XOFF from the cycle-2 counters
  cnt_t [NUM_PIPES-1:0] s3_hr;  // SOP cycle 3: HR of the frame's PG in cycle 2
  cnt_t [NUM_PIPES-1:0] s3_umin;  // SOP cycle 3: Umin of the queue in cycle 2
  logic [NUM_PIPES-1:0] s3_min_full;  // SOP cycle 3: no MIN room in cycle 2
  cnt_t [NUM_PG-1:0] hr;
  cnt_t ll_used;
  cnt_t hr_used;

  // ---------------------------------------------------------------------------
  // Releases: ports 0/1 stf_ing, 2/3 stf_rd, 4 stf_qm, 5-7 stf_mcr
  // ---------------------------------------------------------------------------
  logic [ADM_NUM_REL-1:0] rel_valid;
  release_t [ADM_NUM_REL-1:0] rel;
  adm_q_rel_t [ADM_NUM_QREL-1:0] q_rel;
  adm_pg_rel_t [ADM_NUM_REL-1:0] pg_rel;
  // Pool release operands of each port, masked: ncells of a lossy unicast or multicast
  // release (SHARED) and cnt_a of a lossy unicast one (its MIN cells)
  cnt_t [ADM_NUM_REL-1:0] shr_n;
  cnt_t [ADM_NUM_REL-1:0] shr_a;
  cnt_t [ADM_NUM_REL-1:0] mc_n;
  rel_sum_t shared_rel;
  rel_sum_t mc_rel;

  assign rel_valid = {i_rel_mcr_valid, i_rel_qm_valid, i_rel_rd_valid, i_rel_ing_valid};
  assign rel = {i_rel_mcr, i_rel_qm, i_rel_rd, i_rel_ing};

  always_comb begin
    logic frame;  // a unicast frame's tallies or a cut queue's sums
    logic uc_queue_rel;
    logic lossy_uc;
    logic mc_pkt;
    for (int r = 0; r < ADM_NUM_REL; r++) begin
      frame = ((rel[r].kind == REL_UC) || (rel[r].kind == REL_CUT)) && !rel[r].p_only;
      uc_queue_rel = int'(rel[r].queue) < NUM_UC_QUEUES;
      lossy_uc = rel_valid[r] && frame && !rel[r].lossless && uc_queue_rel;
      mc_pkt = rel_valid[r] && (rel[r].kind == REL_MC);
      pg_rel[r].p_valid = rel_valid[r] && ((rel[r].kind == REL_UC) || (rel[r].kind == REL_MC)
                                           || (rel[r].kind == REL_CUT && (rel[r].lossless
                                                                         || rel[r].p_only)));
      pg_rel[r].hr_valid = (r < ADM_NUM_QREL) && rel_valid[r] && frame && rel[r].lossless
                           && uc_queue_rel;
      pg_rel[r].pg = {rel[r].src, rel[r].tc};
      pg_rel[r].n = rel[r].ncells;
      shr_n[r] = rel[r].ncells & {CNT_W{lossy_uc || mc_pkt}};
      shr_a[r] = rel[r].cnt_a & {CNT_W{lossy_uc}};
      mc_n[r] = rel[r].ncells & {CNT_W{mc_pkt}};
      if (r < ADM_NUM_QREL) begin
        q_rel[r].u_valid = rel_valid[r] && (frame || (rel[r].kind == REL_COPY));
        q_rel[r].umin_valid = lossy_uc;
        q_rel[r].queue = rel[r].queue;
        q_rel[r].n = rel[r].ncells;
        q_rel[r].a = rel[r].cnt_a;
      end
    end
  end

  // Unconditional sums of the masked operands, registered the cycle they arrive as the
  // counter blocks register the releases: one multi-operand add each (carry-save tree,
  // one carry-propagate adder) instead of a chain of conditional adds
  cnt_t [ADM_NUM_REL-1:0] shr_n_r;
  cnt_t [ADM_NUM_REL-1:0] shr_a_r;
  cnt_t [ADM_NUM_REL-1:0] mc_n_r;

  always_comb begin
    shared_rel = '0;
    mc_rel = '0;
    for (int r = 0; r < ADM_NUM_REL; r++) begin
      shared_rel = shared_rel + rel_sum_t'(shr_n_r[r]) - rel_sum_t'(shr_a_r[r]);
      mc_rel = mc_rel + rel_sum_t'(mc_n_r[r]);
    end
  end

  // ---------------------------------------------------------------------------
  // Charges: bucket from this cycle's counters, to stf_ing the next cycle from the
  // registered charge and stf_adm_q's registered MIN choice
  // ---------------------------------------------------------------------------
  adm_q_chg_t [NUM_PIPES-1:0] q_chg;
  adm_pg_chg_t [NUM_PIPES-1:0] pg_chg;
  logic [NUM_PIPES-1:0] chg_min;  // of the previous cycle's charge
  bucket_e [NUM_PIPES-1:0] chg_bucket;
  logic [NUM_PIPES-1:0] chg_valid_r;
  logic [NUM_PIPES-1:0] chg_mc_r;
  logic [NUM_PIPES-1:0] chg_lossless_r;
  logic [NUM_PIPES-1:0] chg_headroom_r;

  always_comb begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      q_chg[p].valid = i_chg_valid[p] && !i_chg[p].mc;
      q_chg[p].lossy = !i_chg[p].lossless;
      q_chg[p].queue = i_chg[p].queue;
      pg_chg[p].valid = i_chg_valid[p];
      pg_chg[p].lossless = i_chg[p].lossless && !i_chg[p].mc;
      pg_chg[p].headroom = i_chg[p].headroom;
      pg_chg[p].pg = {i_chg[p].src, i_chg[p].tc};
      // A lossless frame's bucket is fixed at SOP, so the frame in progress when XOFF
      // rises stays in LOSSLESS and HEADROOM holds only frames started after it
      if (chg_mc_r[p]) chg_bucket[p] = BKT_SHARED;
      else if (chg_lossless_r[p]) chg_bucket[p] = chg_headroom_r[p] ? BKT_HEADROOM : BKT_LOSSLESS;
      else chg_bucket[p] = chg_min[p] ? BKT_MIN : BKT_SHARED;
    end
  end

  // ---------------------------------------------------------------------------
  // Copy checks, request at c: U[q], alpha[q] and SHFREE of cycle c registered; c + 1
  // stf_cng points 2/3 and the U test; c + 2 the verdict, the U add to stf_adm_q (U
  // visible at c + 4); o_cpy registered at c + 3
  // ---------------------------------------------------------------------------
  logic [1:0] cpy_valid_r;
  copy_req_t [1:0] cpy_r;
  logic [1:0][UMC_W-1:0] cpy_depth_r;
  alpha_t [1:0] cpy_alpha_r;
  cnt_t cpy_shfree_r;
  logic [1:0] cpy_ok;
  logic [1:0] cpy_ok_r;
  copy_req_t [1:0] cpy_ok_req_r;
  logic [1:0] cpy_add_valid;
  copy_rsp_t [1:0] cpy_rsp;
  copy_rsp_t [1:0] cpy_rsp_r;
  cnt_t shfree_r;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      cpy_ok[k] = cpy_valid_r[k] && (cpy_depth_r[k] < alpha_scale(cpy_shfree_r, cpy_alpha_r[k]));
      cpy_rsp[k].ok = cpy_ok_r[k] && !i_cng_drop[2+k];  // U test first, then WRED
      cpy_rsp[k].ecn = i_cng_mark[2+k];
      cpy_rsp[k].wred = cpy_ok_r[k] && i_cng_drop[2+k];
      cpy_add_valid[k] = cpy_rsp[k].ok;
    end
  end

  assign o_cpy = cpy_rsp_r;

  // ---------------------------------------------------------------------------
  // Counter blocks
  // ---------------------------------------------------------------------------
  logic [NUM_UC_QUEUES-1:0][CNT_W-1:0] qmin_cfg;
  logic unused_cfg;  // the accounting fields only

  assign qmin_cfg   = i_cfg.qmin;
  assign unused_cfg = ^i_cfg;

  queue_t [NUM_PIPES-1:0] s2_queue;  // SOP cycle 2: the frame's queue

  stf_adm_q u_q (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_qmin         (qmin_cfg),
      .i_chg          (q_chg),
      .o_chg_min      (chg_min),
      .i_cpy_add_valid(cpy_add_valid),
      .i_cpy_add      (cpy_ok_req_r),
      .i_rel          (q_rel),
      .i_sop_queue    (s2_queue),
      .o_sop_umin     (s3_umin),
      .o_sop_min_full (s3_min_full),
      .o_u_uc         (u_uc),
      .o_u_mc         (u_mc),
      .o_min_rsv      (min_rsv)
  );

  stf_adm_pg u_pg (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_lossless_tc(i_cfg.lossless_tc),
      .i_xoff_th    (i_cfg.xoff_th),
      .i_xon_th     (i_cfg.xon_th),
      .i_ll_pool    (i_cfg.ll_pool),
      .i_ll_floor   (i_cfg.ll_floor),
      .i_chg        (pg_chg),
      .i_rel        (pg_rel),
      .i_sop_pg     (s2_pg_r),
      .o_sop_hr     (s3_hr),
      .o_sop_xoff   (s3_xoff),
      .o_xoff       (xoff),
      .o_hr         (hr),
      .o_p          (o_pg_p),
      .o_ll_used    (ll_used),
      .o_hr_used    (hr_used)
  );

  // ---------------------------------------------------------------------------
  // SHARED_USED and MC_USED, one cycle behind the counters; SHFREE from them
  // (SHFREE_LAG = 2), with the pool sizes registered
  // ---------------------------------------------------------------------------
  cnt_t shared_used_r;
  cnt_t mc_used_r;
  rel_sum_t shared_rel_r;
  rel_sum_t mc_rel_r;
  logic signed [REL_SUM_W+1:0] shared_sum;
  logic signed [REL_SUM_W+1:0] mc_sum;
  logic signed [SHF_W-1:0] shfree_sum;
  cnt_t ll_take;  // max(LL_POOL, LL_USED): a pool used past its size comes from SHARED
  cnt_t hr_take;
  cnt_t ll_pool_r;
  cnt_t hr_pool_r;
  cnt_t leaked_r;
  cnt_t reclaim_r;
  cnt_t reclaim_peak_r;
  cnt_t reclaim_over_nxt;  // max(0, reclaim - RECLAIM_ALLOW)
  cnt_t reclaim_over_r;
  logic [CNT_W+2:0] leak_sum;
  cnt_t leaked_nxt;
  // SHFREE_BASE - LEAKED - reclaim over the allowance, registered from those registers:
  // two terms fewer in the SHFREE sum, and leaks and RECLAIM a cycle later as the
  // counter blocks' releases
  logic signed [SHF_W-1:0] shf_base_r;

  always_comb begin
    shared_sum = (REL_SUM_W + 2)'(shared_used_r) - (REL_SUM_W + 2)'(shared_rel_r);
    mc_sum = (REL_SUM_W + 2)'(mc_used_r) - (REL_SUM_W + 2)'(mc_rel_r);
    for (int p = 0; p < NUM_PIPES; p++) begin
      shared_sum = shared_sum + (REL_SUM_W + 2)'(chg_valid_r[p] && chg_bucket[p] == BKT_SHARED);
      mc_sum = mc_sum + (REL_SUM_W + 2)'(chg_valid_r[p] && chg_mc_r[p]);
    end
    ll_take = (ll_used > ll_pool_r) ? ll_used : ll_pool_r;
    hr_take = (hr_used > hr_pool_r) ? hr_used : hr_pool_r;
    shfree_sum = shf_base_r - SHF_W'(ll_take) - SHF_W'(hr_take) - SHF_W'(min_rsv)
               - SHF_W'(shared_used_r);
    leak_sum = '0;
    for (int k = 0; k < ADM_NUM_LEAK; k++) begin
      leak_sum = leak_sum + (CNT_W + 3)'(i_leak_cells[k] & {CNT_W{i_leak_valid[k]}});
    end
    leaked_nxt = leaked_r + cnt_t'(leak_sum);
    reclaim_over_nxt = (reclaim_r > cnt_t'(RECLAIM_ALLOW)) ? reclaim_r - cnt_t'(RECLAIM_ALLOW) : '0;
  end

  // ---------------------------------------------------------------------------
  // SOP decision, per pipe:
  //   cycle 1  request: sideband checks, queue
  //   cycle 2  sample U, Umin, SHFREE, HR; stf_cng evaluation issued
  //   cycle 3  thresholds (HR_USED, MC_USED and XOFF as of cycle 2), stf_cng verdict
  //   cycle 4  reason in code order
  //   cycle 5  o_rsp_valid (request + ADM_WAIT)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic   bad;
    logic   dis;
    logic   mc;
    logic   lossless;
    queue_t dest_queue;
  } sop_t;

  logic [NUM_PIPES-1:0] s2_valid_r;
  sop_t [NUM_PIPES-1:0] s2_r;
  logic [NUM_PIPES-1:0] s3_valid_r;
  sop_t [NUM_PIPES-1:0] s3_r;
  cnt_t [NUM_PIPES-1:0] s3_u_r;
  alpha_t [NUM_PIPES-1:0] s3_alpha_r;
  cnt_t [NUM_PIPES-1:0] s3_shfree_r;
  logic [NUM_PIPES-1:0] s4_valid_r;
  sop_t [NUM_PIPES-1:0] s4_r;
  logic [NUM_PIPES-1:0] s3_storm_r;  // unicast queue in storm in cycle 2
  logic [NUM_PIPES-1:0] s4_storm_r;
  logic [NUM_PIPES-1:0] s4_headroom_r;
  logic [NUM_PIPES-1:0] s4_dt_r;
  logic [NUM_PIPES-1:0] s4_wred_r;
  logic [NUM_PIPES-1:0] s4_mark_r;
  logic [NUM_PIPES-1:0] s4_headroom_bkt_r;
  logic [NUM_PIPES-1:0] s4_min_only_r;
  logic [NUM_PIPES-1:0] rsp_valid_r;
  adm_rsp_t [NUM_PIPES-1:0] rsp_r;

  sop_t [NUM_PIPES-1:0] s1;
  cnt_t [NUM_PIPES-1:0] s2_u;
  logic [NUM_PIPES-1:0] s3_headroom;
  logic [NUM_PIPES-1:0] s3_dt;
  logic [NUM_PIPES-1:0] s3_min_only;  // lossy unicast over its DT limit, admitted by MIN
  adm_rsp_t [NUM_PIPES-1:0] s4_rsp;

  // Cycle 1
  always_comb begin
    port_map_t bitmap;
    port_t port;
    logic multi;
    for (int p = 0; p < NUM_PIPES; p++) begin
      bitmap = i_req[p].bitmap;
      multi  = (bitmap & (bitmap - 1'b1)) != '0;
      port   = '0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (bitmap[i]) port = port | port_t'(i);  // exact when one bit is set
      end
      s1[p].lossless = i_cfg.lossless_tc[i_req[p].tc];
      s1[p].bad = (port_pipe(i_req[p].src) != PIPE_W'(p)) || (bitmap == '0) ||
          (s1[p].lossless && multi);
      s1[p].dis = !multi && !i_cfg.port_en[port];
      s1[p].mc = multi;
      s1[p].dest_queue = multi ? '0 : uc_queue(port, i_cfg.tc_qmap[i_req[p].tc]);
    end
  end

  // Cycle 2: stf_cng points 0/1 with this cycle's U; points 2/3 the copy checks of the
  // cycle before
  always_comb begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      s2_queue[p] = s2_r[p].dest_queue;
      s2_u[p] = u_uc[ucq_t'(s2_r[p].dest_queue)];
      o_cng_valid[p] = s2_valid_r[p] && !s2_r[p].mc && !s2_r[p].bad;
      o_cng_queue[p] = s2_r[p].dest_queue;
      o_cng_depth[p] = s2_u[p];
    end
    for (int k = 0; k < 2; k++) begin
      o_cng_valid[2+k] = cpy_valid_r[k];
      o_cng_queue[2+k] = cpy_r[k].queue;
      o_cng_depth[2+k] = (cpy_depth_r[k] > UMC_W'(cnt_t'('1))) ? '1 : cnt_t'(cpy_depth_r[k]);
    end
  end

  // Cycle 3. HR_USED and MC_USED registers trail the counters by one cycle, so
  // here they hold the cycle-2 values. MC_USED is compared with SHFREE at every alpha,
  // so ALPHA_MC only selects.
  localparam int NUM_ALPHA = ALPHA_MAX - ALPHA_MIN + 1;
  logic [NUM_PIPES-1:0][NUM_ALPHA-1:0] s3_mc_over;  // MC_USED >= alpha x SHFREE

  always_comb begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      for (int k = 0; k < NUM_ALPHA; k++) begin
        s3_mc_over[p][k] = THR_W'(mc_used_r) >=
            alpha_scale(s3_shfree_r[p], alpha_t'(k + ALPHA_MIN));
      end
    end
  end

  always_comb begin
    logic [CNT_W:0] excess;  // U - Umin: the queue's SHARED cells
    logic hr_full;
    for (int p = 0; p < NUM_PIPES; p++) begin
      excess = {1'b0, s3_u_r[p]} - {1'b0, s3_umin[p]};
      hr_full = ({1'b0, s3_hr[p]} >= (CNT_W + 1)'(i_cfg.hr_limit)) || (hr_used >= i_cfg.hr_pool);
      s3_headroom[p] = s3_r[p].lossless && s3_xoff[p] && hr_full;
      s3_min_only[p] = 1'b0;
      if (s3_r[p].mc) begin
        s3_dt[p] = s3_mc_over[p][int'(alpha_clamp(i_cfg.alpha_mc))-ALPHA_MIN];
      end else begin
        s3_dt[p] = !s3_r[p].lossless && s3_min_full[p] &&
            (THR_W'(excess) >= alpha_scale(s3_shfree_r[p], s3_alpha_r[p]));
        s3_min_only[p] = !s3_r[p].lossless && !s3_min_full[p] &&
            (THR_W'(excess) >= alpha_scale(s3_shfree_r[p], s3_alpha_r[p]));
      end
    end
  end

  // Cycle 4
  always_comb begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (s4_r[p].bad) s4_rsp[p].reason = DR_BAD_SIDEBAND;
      else if (s4_r[p].dis) s4_rsp[p].reason = DR_PORT_DISABLED;
      else if (s4_storm_r[p]) s4_rsp[p].reason = DR_WATCHDOG;
      else if (s4_headroom_r[p]) s4_rsp[p].reason = DR_HEADROOM;
      else if (s4_dt_r[p]) s4_rsp[p].reason = DR_DT_LIMIT;
      else if (s4_wred_r[p]) s4_rsp[p].reason = DR_WRED;
      else s4_rsp[p].reason = DR_NONE;
      s4_rsp[p].admit = (s4_rsp[p].reason == DR_NONE);
      s4_rsp[p].queue = s4_r[p].dest_queue;
      s4_rsp[p].lossless = s4_r[p].lossless && !s4_r[p].mc;
      s4_rsp[p].mc = s4_r[p].mc;
      s4_rsp[p].ecn = s4_mark_r[p];
      s4_rsp[p].headroom = s4_headroom_bkt_r[p];
      s4_rsp[p].min_only = s4_min_only_r[p];
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chg_valid_r <= '0;
      chg_mc_r <= '0;
      chg_lossless_r <= '0;
      chg_headroom_r <= '0;
      shr_n_r <= '0;
      shr_a_r <= '0;
      mc_n_r <= '0;
      cpy_valid_r <= '0;
      cpy_r <= '0;
      cpy_depth_r <= '0;
      cpy_alpha_r <= '0;
      cpy_shfree_r <= '0;
      cpy_ok_r <= '0;
      cpy_ok_req_r <= '0;
      cpy_rsp_r <= '0;
      ll_pool_r <= '0;
      hr_pool_r <= '0;
      reclaim_over_r <= '0;
      shared_used_r <= '0;
      mc_used_r <= '0;
      shared_rel_r <= '0;
      mc_rel_r <= '0;
      shfree_r <= '0;
      s2_valid_r <= '0;
      s2_r <= '0;
      s2_pg_r <= '0;
      s3_valid_r <= '0;
      s3_r <= '0;
      s3_u_r <= '0;
      s3_alpha_r <= '0;
      s3_shfree_r <= '0;
      s4_valid_r <= '0;
      s4_r <= '0;
      s3_storm_r <= '0;
      s4_storm_r <= '0;
      s4_headroom_r <= '0;
      s4_dt_r <= '0;
      s4_wred_r <= '0;
      s4_mark_r <= '0;
      s4_headroom_bkt_r <= '0;
      s4_min_only_r <= '0;
      leaked_r <= '0;
      reclaim_r <= '0;
      reclaim_peak_r <= '0;
      shf_base_r <= SHF_W'(SHFREE_BASE);
      rsp_valid_r <= '0;
      rsp_r <= '0;
    end else begin
      chg_valid_r <= i_chg_valid;
      for (int p = 0; p < NUM_PIPES; p++) begin
        chg_mc_r[p] <= i_chg[p].mc;
        chg_lossless_r[p] <= i_chg[p].lossless;
        chg_headroom_r[p] <= i_chg[p].headroom;
      end
      shr_n_r <= shr_n;
      shr_a_r <= shr_a;
      mc_n_r <= mc_n;
      cpy_valid_r <= i_cpy_valid;
      cpy_r <= i_cpy;
      for (int k = 0; k < 2; k++) begin
        cpy_depth_r[k] <= u_mc[mc_idx_t'(i_cpy[k].queue-queue_t'(NUM_UC_QUEUES))];
        cpy_alpha_r[k] <= alpha_t'(i_cfg.alpha[i_cpy[k].queue]);
      end
      cpy_shfree_r <= shfree_r;
      cpy_ok_r <= cpy_ok;
      cpy_ok_req_r <= cpy_r;
      cpy_rsp_r <= cpy_rsp;
      ll_pool_r <= i_cfg.ll_pool;
      hr_pool_r <= i_cfg.hr_pool;
      reclaim_over_r <= reclaim_over_nxt;
      shared_used_r <= cnt_t'(shared_sum);
      mc_used_r <= cnt_t'(mc_sum);
      shared_rel_r <= shared_rel;
      mc_rel_r <= mc_rel;
      shfree_r <= (shfree_sum < 0) ? '0 : cnt_t'(shfree_sum);
      leaked_r <= leaked_nxt;
      reclaim_r <= i_reclaim_cells;
      if (reclaim_r > reclaim_peak_r) reclaim_peak_r <= reclaim_r;
      shf_base_r <= SHF_W'(SHFREE_BASE) - SHF_W'(leaked_r) - SHF_W'(reclaim_over_r);
      s2_valid_r <= i_req_valid;
      s2_r <= s1;
      s3_valid_r <= s2_valid_r;
      s3_r <= s2_r;
      s4_valid_r <= s3_valid_r;
      s4_r <= s3_r;
      for (int p = 0; p < NUM_PIPES; p++) begin
        s2_pg_r[p] <= {i_req[p].src, i_req[p].tc};
        s3_u_r[p] <= s2_u[p];
        s3_alpha_r[p] <= alpha_t'(i_cfg.alpha[s2_r[p].dest_queue]);
        s3_shfree_r[p] <= shfree_r;
        s3_storm_r[p] <= !s2_r[p].mc && i_storm[ucq_t'(s2_r[p].dest_queue)];
        s4_storm_r[p] <= s3_storm_r[p];
        s4_headroom_r[p] <= s3_headroom[p];
        s4_dt_r[p] <= s3_dt[p];
        s4_wred_r[p] <= i_cng_drop[p] && !s3_r[p].mc && !s3_r[p].lossless;
        // A lossless frame is never WRED-dropped: its drop verdict becomes a mark
        s4_mark_r[p] <= (i_cng_mark[p] || (i_cng_drop[p] && s3_r[p].lossless)) && !s3_r[p].mc;
        s4_headroom_bkt_r[p] <= s3_r[p].lossless && !s3_r[p].mc && s3_xoff[p];
        s4_min_only_r[p] <= s3_min_only[p];
      end
      rsp_valid_r <= s4_valid_r;
      rsp_r <= s4_rsp;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp = rsp_r;
  assign o_chg_bucket = chg_bucket;
  assign o_pfc_xoff = xoff;
  assign o_pg_hr = hr;

  always_comb begin
    for (int q = 0; q < NUM_UC_QUEUES; q++) o_qdepth[q] = u_uc[q];
    for (int m = 0; m < NUM_MC_QUEUES; m++) begin
      o_qdepth[NUM_UC_QUEUES+m] = (u_mc[m] > UMC_W'(cnt_t'('1))) ? '1 : cnt_t'(u_mc[m]);
    end
  end

  assign o_status.shfree = shfree_r;
  assign o_status.shared_used = shared_used_r;
  assign o_status.ll_used = ll_used;
  assign o_status.hr_used = hr_used;
  assign o_status.mc_used = mc_used_r;
  assign o_status.leaked = leaked_r;
  assign o_status.reclaim = reclaim_r;
  assign o_status.reclaim_peak = reclaim_peak_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int CNT_MAX = (1 << CNT_W) - 1;

  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_assert_pipe
    a_rsp_after_req :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid[p] |-> ##ADM_WAIT o_rsp_valid[p]);
    // Led by ##ADM_WAIT: an attempt that spans a reset is disabled, so $past never looks
    // back across one
    a_rsp_only_after_req :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ##ADM_WAIT o_rsp_valid[p] |-> $past(
        i_req_valid[p], ADM_WAIT
    ));
    a_chg_lossy_mc :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_chg_valid[p] |-> !(i_chg[p].mc && i_chg[p].lossless));
    // the multicast DT test by selection against its direct form
    a_mc_dt_select :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_r[p].mc |-> s3_dt[p] == (THR_W'(
        mc_used_r
    ) >= alpha_scale(
        s3_shfree_r[p], i_cfg.alpha_mc
    )));
    // PFC watchdog: a unicast SOP that sees its queue in storm is never admitted
    a_storm_drop :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s4_valid_r[p] && s4_storm_r[p] |-> !s4_rsp[p].admit);
  end

  a_shared_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    shared_sum >= 0 && shared_sum <= (REL_SUM_W + 2)'(CNT_MAX));
  a_mc_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mc_sum >= 0 && mc_sum <= (REL_SUM_W + 2)'(CNT_MAX));
  a_mc_le_shared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mc_used_r <= shared_used_r);

  // The masked release sums (of the releases registered the cycle before) against the
  // per-port terms, taken release by release
  rel_sum_t shared_rel_ref;
  rel_sum_t mc_rel_ref;
  always_comb begin
    shared_rel_ref = '0;
    mc_rel_ref = '0;
    for (int r = 0; r < ADM_NUM_REL; r++) begin
      if (rel_valid[r] && rel[r].kind == REL_MC) begin
        shared_rel_ref = shared_rel_ref + rel_sum_t'(rel[r].ncells);
        mc_rel_ref = mc_rel_ref + rel_sum_t'(rel[r].ncells);
      end else if (rel_valid[r] && rel[r].kind inside {REL_UC, REL_CUT} && !rel[r].lossless
                   && !rel[r].p_only && int'(rel[r].queue) < NUM_UC_QUEUES) begin
        shared_rel_ref = shared_rel_ref + rel_sum_t'(cnt_t'(rel[r].ncells - rel[r].cnt_a));
      end
    end
  end

  a_shared_rel_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> shared_rel == $past(
      shared_rel_ref
  ));
  a_mc_rel_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> mc_rel == $past(
      mc_rel_ref
  ));

  // Each release port carries only its kinds
  for (genvar r = 0; r < ADM_NUM_REL; r++) begin : g_assert_rel
    if (r < 2) begin : g_ing
      a_kind :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rel_valid[r] |-> rel[r].kind inside {REL_UC, REL_MC});
    end else if (r < 4) begin : g_rd
      a_kind :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rel_valid[r] |-> rel[r].kind inside {REL_UC, REL_COPY});
    end else if (r == 4) begin : g_qm
      a_kind :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rel_valid[r] |-> rel[r].kind == REL_CUT);
    end else begin : g_mcr
      a_kind :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rel_valid[r] |-> rel[r].kind == REL_MC);
    end
    a_cnt_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rel_valid[r] |-> rel[r].cnt_a <= rel[r].ncells);
    a_p_only :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rel_valid[r] && rel[r].p_only |-> (rel[r].kind == REL_CUT) && !rel[r].lossless
        && (int'(rel[r].queue) < NUM_UC_QUEUES));
  end
`endif

endmodule
