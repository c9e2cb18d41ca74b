// Cover points of the test plan, bound into stf_top in the coverage build only.
// Each point counts the cycles in which the case it names happens.

module stf_cover
  import stf_pkg::*;
(
    input logic                                       i_clk,
    input logic                                       i_rst_n,
    // Ingress and egress ports of stf_top
    input logic        [NUM_PIPES-1:0]                i_ig_tvalid,
    input logic        [NUM_PIPES-1:0]                i_eg_tready,
    input logic        [NUM_PIPES-1:0]                o_eg_tvalid,
    input eg_tuser_t   [NUM_PIPES-1:0]                o_eg_tuser,
    input logic        [NUM_PORTS-1:0][NUM_TC-1:0]    o_pfc_xoff,
    input logic        [NUM_PORTS-1:0][NUM_TC-1:0]    i_pfc_pause,
    // Nets between units
    input ing_evt_t    [NUM_PIPES-1:0]                ing_evt,
    input rd_evt_t     [NUM_PIPES-1:0]                rd_evt,
    input mcr_evt_t                                   mcr_evt,
    input sch_evt_t    [NUM_PIPES-1:0]                sch_evt,
    input ecc_evt_t                                   fcm_ecc_evt,
    input ecc_evt_t    [2:0]                          lnk_ecc_evt,
    input logic        [NUM_PIPES-1:0]                chg_valid,
    input bucket_e     [NUM_PIPES-1:0]                chg_bucket,
    input charge_t     [NUM_PIPES-1:0]                chg,
    input logic        [ADM_NUM_LEAK-1:0]             leak_valid,
    input logic        [NUM_PIPES-1:0]                wr_valid,
    input cell_wr_t    [NUM_PIPES-1:0]                wr,
    input logic        [NUM_PIPES-1:0]                enq_valid,
    input qentry_t     [NUM_PIPES-1:0]                enq,
    input logic        [NUM_PIPES-1:0]                deq_valid,
    input queue_t      [NUM_PIPES-1:0]                deq_queue,
    input logic        [NUM_PIPES-1:0]                job_valid,
    input qentry_t     [NUM_PIPES-1:0]                job,
    input logic        [NUM_PIPES-1:0]                job_drain,
    input logic        [NUM_PIPES-1:0]                rsp_valid,
    input cell_rsp_t   [NUM_PIPES-1:0]                rsp,
    input logic        [1:0]                          cpy_valid,
    input logic        [1:0]                          cpy_ready,
    input logic        [NUM_QUEUES-1:0]               q_cut,
    // Unit internals
    input logic        [NUM_PIPES-1:0]                adm_sop_test,     // stf_adm cycle 3
    input cnt_t                                       adm_sop_shfree,   // SHFREE it uses
    input logic        [NUM_PIPES-1:0]                ing_eop_now,      // admitted frame's EOP
    input drop_e       [NUM_PIPES-1:0]                ing_eop_reason,
    input logic        [NUM_PIPES-1:0]                ing_eop_mc,
    input ccnt_t       [NUM_PIPES-1:0]                ing_eop_cells,
    input logic        [NUM_PIPES-1:0]                ing_min_only_cut,  // MIN-only frame meets SHARED
    input logic        [NUM_PIPES-1:0]                fcm_alloc,
    input logic        [2*NUM_PIPES-1:0]              fcm_free,
    input logic                                       qm_cut_ports,     // lossless frame released by a cut
    input logic        [NUM_PIPES-1:0]                rd_cut_sent,      // disable cuts a frame being sent
    input logic        [NUM_PIPES-1:0]                sch_kept_credit,  // grant on the kept credit
    input logic                                       mcr_pkt_release,  // a packet's whole charge released
    // PFC watchdog and WRED
    input port_map_t                                  port_en,
    input ucq_map_t                                   storm,
    input wd_evt_t                                    wd_evt,
    input logic        [3:0]                          cng_valid,
    input queue_t      [3:0]                          cng_queue,
    input logic        [3:0]                          cng_mark,
    input logic        [3:0]                          cng_drop,
    input logic        [NUM_UC_QUEUES-1:0]            cng_q_lossless,
    // Shapers (stf_sch, stf_sch_shp of each pipe): queue k of local port p
    input logic        [NUM_PIPES-1:0][PORTS_PER_PIPE-1:0][QUEUES_PER_PORT_ALL-1:0] sch_q_ready,
    input logic        [NUM_PIPES-1:0][PORTS_PER_PIPE-1:0][QUEUES_PER_PORT_ALL-1:0] sch_q_sp,
    input logic        [NUM_PIPES-1:0][PORTS_PER_PIPE-1:0][QUEUES_PER_PORT_ALL-1:0] sch_q_storm,
    input tc_t         [NUM_PIPES-1:0][PORTS_PER_PIPE-1:0][QUEUES_PER_PORT_ALL-1:0] sch_q_tc,
    input logic        [NUM_PIPES-1:0][PORTS_PER_PIPE-1:0][NUM_TC-1:0]              sch_pause,
    input logic        [NUM_PIPES-1:0][PORTS_PER_PIPE-1:0]                          sch_port_en,
    input logic        [NUM_PIPES-1:0][SHP_BUCKETS-1:0]                             shp_conform,
    // Statistics counter lanes (stf_csr_ctr): FQ of pipe 0 and 1, then EQ of pipe 0 and 1
    input logic        [2*NUM_PIPES-1:0]              stat_op_read,     // S0 slot is a register read
    input logic                                       stat_op_high,     // the access is a high word (held to t + 3)
    input logic        [2*NUM_PIPES-1:0]              stat_s1_valid,
    input logic        [2*NUM_PIPES-1:0]              stat_fwd          // S1 base from the write before
);

  localparam int TOGGLE_CYCLES = 10;  // a received pause off and on again within this
  localparam int TOGGLE_W = $clog2(TOGGLE_CYCLES + 1);
  localparam int JUMBO_CELLS = 71;  // 9,000 bytes and more

  // Banks written by each pipe's frame in progress
  logic [NUM_PIPES-1:0][NUM_BANKS-1:0] banks_r;
  logic [NUM_PIPES-1:0] jumbo_mc_err_all_banks;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      banks_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PIPES; p++) begin
        banks_r[p] <= (ing_eop_now[p] ? '0 : banks_r[p]) |
            (wr_valid[p] ? NUM_BANKS'(1) << wr[p].ptr.bank : '0);
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      jumbo_mc_err_all_banks[p] = ing_eop_now[p] && ing_eop_mc[p] && ing_eop_reason[p] == DR_ERROR &&
          int'(ing_eop_cells[p]) >= JUMBO_CELLS && banks_r[p] == '1;
    end
  end

  // Received pause of one (port, TC) set again within TOGGLE_CYCLES of its clear
  logic [NUM_PG-1:0] pause_prev_r;
  logic [NUM_PG-1:0][TOGGLE_W-1:0] since_clear_r;
  logic [NUM_PG-1:0] pause_retoggled;
  logic [NUM_PG-1:0] xoff_prev_r;
  logic [NUM_PG-1:0] pause;

  assign pause = i_pfc_pause;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pause_prev_r <= '0;
      since_clear_r <= '0;
      xoff_prev_r <= '0;
    end else begin
      pause_prev_r <= pause;
      xoff_prev_r <= o_pfc_xoff;
      for (int g = 0; g < NUM_PG; g++) begin
        if (pause_prev_r[g] && !pause[g]) since_clear_r[g] <= TOGGLE_W'(TOGGLE_CYCLES);
        else if (since_clear_r[g] != '0) since_clear_r[g] <= since_clear_r[g] - 1'b1;
      end
    end
  end

  always_comb begin
    for (int g = 0; g < NUM_PG; g++) begin
      pause_retoggled[g] = !pause_prev_r[g] && pause[g] && since_clear_r[g] != '0;
    end
  end

  // Drop reasons seen at ingress (either pipe)
  function automatic logic ing_drop(input ing_evt_t [NUM_PIPES-1:0] evt, input drop_e reason);
    logic hit;
    hit = 1'b0;
    for (int p = 0; p < NUM_PIPES; p++) hit = hit || (evt[p].fate.valid && evt[p].fate.drop && evt[p].fate.reason == reason);
    return hit;
  endfunction

  logic same_queue_enq_deq;
  logic headroom_charge;
  logic xoff_frame_lossless;  // a cell of a frame started before XOFF, charged in XOFF
  logic mc_copy_drained;
  logic link_uncorr_send;
  logic ecn_ce_sent;
  logic [NUM_PIPES-1:0] drain_frame;

  always_comb begin
    same_queue_enq_deq = 1'b0;
    headroom_charge = 1'b0;
    xoff_frame_lossless = 1'b0;
    mc_copy_drained = 1'b0;
    link_uncorr_send = 1'b0;
    ecn_ce_sent = 1'b0;
    for (int p = 0; p < NUM_PIPES; p++) begin
      for (int d = 0; d < NUM_PIPES; d++) begin
        same_queue_enq_deq = same_queue_enq_deq ||
            (enq_valid[p] && deq_valid[d] && enq[p].queue == deq_queue[d]);
      end
      headroom_charge = headroom_charge || (chg_valid[p] && chg_bucket[p] == BKT_HEADROOM);
      xoff_frame_lossless = xoff_frame_lossless || (chg_valid[p] && chg[p].lossless &&
          !chg[p].mc && !chg[p].headroom && o_pfc_xoff[chg[p].src][chg[p].tc]);
      mc_copy_drained = mc_copy_drained || (job_valid[p] && job_drain[p] && job[p].info.mc);
      link_uncorr_send = link_uncorr_send || (rsp_valid[p] && rsp[p].link_err && !rsp[p].drain);
      ecn_ce_sent = ecn_ce_sent || (o_eg_tvalid[p] && i_eg_tready[p] && o_eg_tuser[p].ecn_ce);
      drain_frame[p] = rd_evt[p].drain.valid && !rd_evt[p].drain.mc;
    end
  end

  // PFC watchdog: storm queues dequeued are the drain; a storm on a disabled port
  logic storm_drain;
  logic storm_port_disabled;
  logic [2:0] wred_hit;  // drop, mark, a verdict at a queue whose head frame is lossless (mark only)

  always_comb begin
    storm_drain = 1'b0;
    storm_port_disabled = 1'b0;
    wred_hit = '0;
    for (int p = 0; p < NUM_PIPES; p++) begin
      storm_drain = storm_drain || (deq_valid[p] && int'(deq_queue[p]) < NUM_UC_QUEUES &&
          storm[UCQ_W'(deq_queue[p])]);
    end
    for (int q = 0; q < NUM_UC_QUEUES; q++) begin
      storm_port_disabled = storm_port_disabled || (storm[q] && !port_en[q / QUEUES_PER_PORT]);
    end
    for (int k = 0; k < 4; k++) begin
      wred_hit[0] = wred_hit[0] || (cng_valid[k] && cng_drop[k]);
      wred_hit[1] = wred_hit[1] || (cng_valid[k] && cng_mark[k] && !cng_drop[k]);
      wred_hit[2] = wred_hit[2] || (cng_valid[k] && (cng_mark[k] || cng_drop[k]) &&
          int'(cng_queue[k]) < NUM_UC_QUEUES && cng_q_lossless[UCQ_W'(cng_queue[k])]);
    end
  end

  // Shapers: a queue with a ready head, unpaused and not in storm, on an enabled port,
  // held back by its own bucket (the port's conforms), or by its port's bucket alone
  localparam int QA = QUEUES_PER_PORT_ALL;

  logic sp_held_by_queue;
  logic dwrr_held_by_queue;
  logic held_by_port;

  always_comb begin
    logic wants;
    logic queue_ok;
    logic port_ok;
    sp_held_by_queue = 1'b0;
    dwrr_held_by_queue = 1'b0;
    held_by_port = 1'b0;
    for (int p = 0; p < NUM_PIPES; p++) begin
      for (int i = 0; i < PORTS_PER_PIPE; i++) begin
        port_ok = shp_conform[p][SHP_QBUCKETS+i];
        for (int k = 0; k < QA; k++) begin
          wants = sch_port_en[p][i] && sch_q_ready[p][i][k] && !sch_q_storm[p][i][k] &&
              !sch_pause[p][i][sch_q_tc[p][i][k]];
          queue_ok = shp_conform[p][i*QA+k];
          sp_held_by_queue = sp_held_by_queue || (wants && sch_q_sp[p][i][k] && !queue_ok && port_ok);
          dwrr_held_by_queue = dwrr_held_by_queue ||
              (wants && !sch_q_sp[p][i][k] && !queue_ok && port_ok);
          held_by_port = held_by_port || (wants && queue_ok && !port_ok);
        end
      end
    end
  end

  // Statistics: the counter RAM's word replaced by the forward path (the previous slot
  // wrote the row in the cycle of this slot's read), for an event and for a register read
  logic [2*NUM_PIPES-1:0] stat_op_read_s1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_op_read_s1_r <= '0;
    end else begin
      stat_op_read_s1_r <= stat_op_read;
    end
  end

  // Admission and buffer
  c_both_pipes_sop_last_shared_cell: cover property (@(posedge i_clk) disable iff (!i_rst_n) adm_sop_test == '1 && adm_sop_shfree <= cnt_t'(1));
  c_two_allocations: cover property (@(posedge i_clk) disable iff (!i_rst_n) fcm_alloc == '1);
  c_four_frees: cover property (@(posedge i_clk) disable iff (!i_rst_n) fcm_free == '1);
  c_min_only_drop: cover property (@(posedge i_clk) disable iff (!i_rst_n) ing_min_only_cut != '0);
  c_headroom_charge: cover property (@(posedge i_clk) disable iff (!i_rst_n) headroom_charge);
  c_xoff_frame_stays_lossless: cover property (@(posedge i_clk) disable iff (!i_rst_n) xoff_frame_lossless);
  c_xoff_set: cover property (@(posedge i_clk) disable iff (!i_rst_n) (o_pfc_xoff & ~xoff_prev_r) != '0);
  c_xon: cover property (@(posedge i_clk) disable iff (!i_rst_n) (~o_pfc_xoff & xoff_prev_r) != '0);
  // Drop reasons of the test plan
  c_drop_bad_sideband: cover property (@(posedge i_clk) disable iff (!i_rst_n) ing_drop(ing_evt, DR_BAD_SIDEBAND));
  c_drop_port_disabled: cover property (@(posedge i_clk) disable iff (!i_rst_n) ing_drop(ing_evt, DR_PORT_DISABLED));
  c_drop_dt_limit: cover property (@(posedge i_clk) disable iff (!i_rst_n) ing_drop(ing_evt, DR_DT_LIMIT));
  c_drop_giant: cover property (@(posedge i_clk) disable iff (!i_rst_n) ing_drop(ing_evt, DR_GIANT));
  c_drop_runt: cover property (@(posedge i_clk) disable iff (!i_rst_n) ing_drop(ing_evt, DR_RUNT));
  c_drop_error: cover property (@(posedge i_clk) disable iff (!i_rst_n) ing_drop(ing_evt, DR_ERROR));
  c_drain_disabled: cover property (@(posedge i_clk) disable iff (!i_rst_n) drain_frame != '0);
  c_jumbo_mc_error_all_banks: cover property (@(posedge i_clk) disable iff (!i_rst_n) jumbo_mc_err_all_banks != '0);
  // Queues and multicast
  c_enq_deq_same_queue: cover property (@(posedge i_clk) disable iff (!i_rst_n) same_queue_enq_deq);
  c_queue_cut: cover property (@(posedge i_clk) disable iff (!i_rst_n) q_cut != '0);
  c_queue_cut_lossless: cover property (@(posedge i_clk) disable iff (!i_rst_n) qm_cut_ports);
  c_two_copies: cover property (@(posedge i_clk) disable iff (!i_rst_n) (cpy_valid & cpy_ready) == 2'b11);
  c_copy_sup_src: cover property (@(posedge i_clk) disable iff (!i_rst_n) mcr_evt.sup_src != '0);
  c_copy_sup_dis: cover property (@(posedge i_clk) disable iff (!i_rst_n) mcr_evt.sup_dis != '0);
  c_copy_refused: cover property (@(posedge i_clk) disable iff (!i_rst_n) mcr_evt.cpy_drop != '0);
  c_mc_packet_release: cover property (@(posedge i_clk) disable iff (!i_rst_n) mcr_pkt_release);
  c_mc_copy_drained_port_disabled: cover property (@(posedge i_clk) disable iff (!i_rst_n) mc_copy_drained);
  // Egress, credits and pause
  c_port_disabled_mid_frame: cover property (@(posedge i_clk) disable iff (!i_rst_n) rd_cut_sent != '0);
  c_kept_credit_used: cover property (@(posedge i_clk) disable iff (!i_rst_n) sch_kept_credit != '0);
  c_credit_overflow: cover property (@(posedge i_clk) disable iff (!i_rst_n) (sch_evt[0].credit_ovf | sch_evt[1].credit_ovf) != '0);
  c_pause_toggle_few_cycles: cover property (@(posedge i_clk) disable iff (!i_rst_n) pause_retoggled != '0);
  c_ecn_ce_sent: cover property (@(posedge i_clk) disable iff (!i_rst_n) ecn_ce_sent);
  // Memory errors
  c_ecc_corr_link: cover property (@(posedge i_clk) disable iff (!i_rst_n) lnk_ecc_evt[0].corr != '0);
  c_ecc_corr_next: cover property (@(posedge i_clk) disable iff (!i_rst_n) lnk_ecc_evt[1].corr != '0);
  c_ecc_corr_info: cover property (@(posedge i_clk) disable iff (!i_rst_n) lnk_ecc_evt[2].corr != '0);
  c_ecc_corr_free: cover property (@(posedge i_clk) disable iff (!i_rst_n) fcm_ecc_evt.corr != '0);
  c_leak_counted: cover property (@(posedge i_clk) disable iff (!i_rst_n) leak_valid != '0);
  c_link_uncorr_frame_cut: cover property (@(posedge i_clk) disable iff (!i_rst_n) link_uncorr_send);
  // PFC watchdog and WRED
  c_wd_storm_entry: cover property (@(posedge i_clk) disable iff (!i_rst_n) wd_evt.entry);
  c_wd_storm_drain: cover property (@(posedge i_clk) disable iff (!i_rst_n) storm_drain);
  c_wd_storm_restore: cover property (@(posedge i_clk) disable iff (!i_rst_n) wd_evt.exit);
  c_wd_storm_port_disabled: cover property (@(posedge i_clk) disable iff (!i_rst_n) storm_port_disabled);
  c_wred_drop: cover property (@(posedge i_clk) disable iff (!i_rst_n) wred_hit[0]);
  c_wred_mark: cover property (@(posedge i_clk) disable iff (!i_rst_n) wred_hit[1]);
  c_wred_mark_lossless: cover property (@(posedge i_clk) disable iff (!i_rst_n) wred_hit[2]);
  // Shapers and statistics
  c_shaper_sp_queue_held: cover property (@(posedge i_clk) disable iff (!i_rst_n) sp_held_by_queue);
  c_shaper_dwrr_queue_held: cover property (@(posedge i_clk) disable iff (!i_rst_n) dwrr_held_by_queue);
  c_shaper_port_held: cover property (@(posedge i_clk) disable iff (!i_rst_n) held_by_port);
  c_stat_fwd_event: cover property (@(posedge i_clk) disable iff (!i_rst_n) (stat_s1_valid & stat_fwd & ~stat_op_read_s1_r) != '0);
  // a low-word read: the word it takes is the value returned (a high-word read returns the latch)
  c_stat_fwd_read: cover property (@(posedge i_clk) disable iff (!i_rst_n) (stat_s1_valid & stat_fwd & stat_op_read_s1_r) != '0 && !stat_op_high);
  // Reset under traffic
  c_reset_under_traffic: cover property (@(posedge i_clk) !i_rst_n && $past(i_rst_n) && $past(i_ig_tvalid != '0 || o_eg_tvalid != '0));

endmodule

bind stf_top stf_cover u_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_ig_tvalid     (i_ig_tvalid),
    .i_eg_tready     (i_eg_tready),
    .o_eg_tvalid     (o_eg_tvalid),
    .o_eg_tuser      (o_eg_tuser),
    .o_pfc_xoff      (o_pfc_xoff),
    .i_pfc_pause     (i_pfc_pause),
    .ing_evt         (ing_evt),
    .rd_evt          (rd_evt),
    .mcr_evt         (mcr_evt),
    .sch_evt         (sch_evt),
    .fcm_ecc_evt     (fcm_ecc_evt),
    .lnk_ecc_evt     (lnk_ecc_evt),
    .chg_valid       (chg_valid),
    .chg_bucket      (chg_bucket),
    .chg             (chg),
    .leak_valid      (leak_valid),
    .wr_valid        (wr_valid),
    .wr              (wr),
    .enq_valid       (enq_valid),
    .enq             (enq),
    .deq_valid       (deq_valid),
    .deq_queue       (deq_queue),
    .job_valid       (job_valid),
    .job             (job),
    .job_drain       (job_drain),
    .rsp_valid       (rsp_valid),
    .rsp             (rsp),
    .cpy_valid       (cpy_valid),
    .cpy_ready       (cpy_ready),
    .q_cut           (q_cut),
    .adm_sop_test    (u_adm.s3_valid_r),
    .adm_sop_shfree  (u_adm.s3_shfree_r[0]),
    .ing_eop_now     ({g_pipe[1].u_ing.eop_now, g_pipe[0].u_ing.eop_now}),
    .ing_eop_reason  ({g_pipe[1].u_ing.eop_reason, g_pipe[0].u_ing.eop_reason}),
    .ing_eop_mc      ({g_pipe[1].u_ing.frame_r.mc, g_pipe[0].u_ing.frame_r.mc}),
    .ing_eop_cells   ({g_pipe[1].u_ing.s6_ncells_r, g_pipe[0].u_ing.s6_ncells_r}),
    .ing_min_only_cut({g_pipe[1].u_ing.dt_hit, g_pipe[0].u_ing.dt_hit}),
    .fcm_alloc       (u_fcm.alloc),
    .fcm_free        (u_fcm.s1_valid_r),
    .qm_cut_ports    (u_qm.u_cut.rel_valid_r && u_qm.u_cut.rel_r.lossless),
    .rd_cut_sent     ({|(g_pipe[1].u_rd.sw_mark | g_pipe[1].u_rd.sw_pend),
                       |(g_pipe[0].u_rd.sw_mark | g_pipe[0].u_rd.sw_pend)}),
    .sch_kept_credit ({|(g_pipe[1].u_sch.grant_onehot & rd_stop[1] & ~g_pipe[1].u_sch.credit_two_r),
                       |(g_pipe[0].u_sch.grant_onehot & rd_stop[0] & ~g_pipe[0].u_sch.credit_two_r)}),
    .mcr_pkt_release (|rel_mcr_valid),
    .port_en         (cfg.port_en),
    .storm           (storm),
    .wd_evt          (wd_evt),
    .cng_valid       (cng_valid),
    .cng_queue       (cng_queue),
    .cng_mark        (cng_mark),
    .cng_drop        (cng_drop),
    .cng_q_lossless  (cng_q_lossless),
    .sch_q_ready     ({g_pipe[1].u_sch.i_q_ready, g_pipe[0].u_sch.i_q_ready}),
    .sch_q_sp        ({g_pipe[1].u_sch.q_sp, g_pipe[0].u_sch.q_sp}),
    .sch_q_storm     ({g_pipe[1].u_sch.q_storm, g_pipe[0].u_sch.q_storm}),
    .sch_q_tc        ({g_pipe[1].u_sch.i_q_tc, g_pipe[0].u_sch.i_q_tc}),
    .sch_pause       ({g_pipe[1].u_sch.pause_r, g_pipe[0].u_sch.pause_r}),
    .sch_port_en     ({g_pipe[1].u_sch.port_en_r, g_pipe[0].u_sch.port_en_r}),
    .shp_conform     ({g_pipe[1].u_sch.u_shp.conform, g_pipe[0].u_sch.u_shp.conform}),
    .stat_op_read    ({u_csr.u_stats.g_pipe_lane[1].u_eq.i_op_valid && !u_csr.u_stats.op_write_r,
                       u_csr.u_stats.g_pipe_lane[0].u_eq.i_op_valid && !u_csr.u_stats.op_write_r,
                       u_csr.u_stats.g_pipe_lane[1].u_fq.i_op_valid && !u_csr.u_stats.op_write_r,
                       u_csr.u_stats.g_pipe_lane[0].u_fq.i_op_valid && !u_csr.u_stats.op_write_r}),
    .stat_op_high    (u_csr.u_stats.rd_ctl_r.high),
    .stat_s1_valid   ({u_csr.u_stats.g_pipe_lane[1].u_eq.s1_valid_r, u_csr.u_stats.g_pipe_lane[0].u_eq.s1_valid_r,
                       u_csr.u_stats.g_pipe_lane[1].u_fq.s1_valid_r, u_csr.u_stats.g_pipe_lane[0].u_fq.s1_valid_r}),
    .stat_fwd        ({u_csr.u_stats.g_pipe_lane[1].u_eq.last_valid_r &&
                           u_csr.u_stats.g_pipe_lane[1].u_eq.last_row_r == u_csr.u_stats.g_pipe_lane[1].u_eq.s1_row_r,
                       u_csr.u_stats.g_pipe_lane[0].u_eq.last_valid_r &&
                           u_csr.u_stats.g_pipe_lane[0].u_eq.last_row_r == u_csr.u_stats.g_pipe_lane[0].u_eq.s1_row_r,
                       u_csr.u_stats.g_pipe_lane[1].u_fq.last_valid_r &&
                           u_csr.u_stats.g_pipe_lane[1].u_fq.last_row_r == u_csr.u_stats.g_pipe_lane[1].u_fq.s1_row_r,
                       u_csr.u_stats.g_pipe_lane[0].u_fq.last_valid_r &&
                           u_csr.u_stats.g_pipe_lane[0].u_fq.last_row_r == u_csr.u_stats.g_pipe_lane[0].u_fq.s1_row_r})
);
