// Stonefish-TM top: shared-buffer traffic manager for two ingress and two egress
// pipes. Instantiates and connects the units; no logic of its own.

module stf_top
  import stf_pkg::*;
(
  input  logic                                       i_clk,
  input  logic                                       i_rst_n,
  // Ingress AXI4-Stream, one per pipe
  input  logic       [NUM_PIPES-1:0]                 i_ig_tvalid,
  output logic       [NUM_PIPES-1:0]                 o_ig_tready,
  input  logic       [NUM_PIPES-1:0][DATA_W-1:0]     i_ig_tdata,
  input  logic       [NUM_PIPES-1:0][KEEP_W-1:0]     i_ig_tkeep,
  input  logic       [NUM_PIPES-1:0]                 i_ig_tlast,
  input  ig_tuser_t  [NUM_PIPES-1:0]                 i_ig_tuser,
  // Egress AXI4-Stream, one per pipe; tdest = port within the pipe
  output logic       [NUM_PIPES-1:0]                 o_eg_tvalid,
  input  logic       [NUM_PIPES-1:0]                 i_eg_tready,
  output logic       [NUM_PIPES-1:0][DATA_W-1:0]     o_eg_tdata,
  output logic       [NUM_PIPES-1:0][KEEP_W-1:0]     o_eg_tkeep,
  output logic       [NUM_PIPES-1:0]                 o_eg_tlast,
  output pport_t     [NUM_PIPES-1:0]                 o_eg_tdest,
  output eg_tuser_t  [NUM_PIPES-1:0]                 o_eg_tuser,
  // Egress cell credits: one pulse returns one cell credit of that port
  input  logic       [NUM_PORTS-1:0]                 i_eg_credit,
  // PFC: our XOFF request per port and TC; pause state received per port and TC
  output logic       [NUM_PORTS-1:0][NUM_TC-1:0]     o_pfc_xoff,
  input  logic       [NUM_PORTS-1:0][NUM_TC-1:0]     i_pfc_pause,
  // APB4 register slave
  input  logic                                       i_psel,
  input  logic                                       i_penable,
  input  logic                                       i_pwrite,
  input  logic       [15:0]                          i_paddr,
  input  logic       [31:0]                          i_pwdata,
  input  logic       [3:0]                           i_pstrb,
  input  logic       [2:0]                           i_pprot,
  output logic       [31:0]                          o_prdata,
  output logic                                       o_pready,
  output logic                                       o_pslverr,
  // Status
  output logic                                       o_init_done,
  output logic                                       o_irq
);

  // ---------------------------------------------------------------------------
  // Nets between units
  // ---------------------------------------------------------------------------
  cfg_t cfg;
  port_map_t port_en_nxt;  // cfg.port_en of the next cycle, for the schedulers
  logic fcm_init_done;

  // stf_ing <-> stf_adm
  logic        [NUM_PIPES-1:0] adm_req_valid;
  adm_req_t    [NUM_PIPES-1:0] adm_req;
  logic        [NUM_PIPES-1:0] adm_rsp_valid;
  adm_rsp_t    [NUM_PIPES-1:0] adm_rsp;
  logic        [NUM_PIPES-1:0] chg_valid;
  charge_t     [NUM_PIPES-1:0] chg;
  bucket_e     [NUM_PIPES-1:0] chg_bucket;
  logic        [NUM_PIPES-1:0] rel_ing_valid;
  release_t    [NUM_PIPES-1:0] rel_ing;

  // stf_ing <-> stf_fcm
  logic        [NUM_PIPES-1:0] pa_head_valid;
  cell_ptr_t   [NUM_PIPES-1:0] pa_head;
  logic        [NUM_PIPES-1:0] pa_next_valid;
  cell_ptr_t   [NUM_PIPES-1:0] pa_next;
  logic        [NUM_PIPES-1:0] pa_pop;
  logic        [NUM_PIPES-1:0] pa_hold;
  logic        [NUM_PIPES-1:0] ing_free_valid;
  cell_ptr_t   [NUM_PIPES-1:0] ing_free;
  logic        [NUM_PIPES-1:0] ing_free_ready;

  // stf_ing -> stf_buf, stf_qm, stf_mcr
  logic        [NUM_PIPES-1:0] wr_valid;
  cell_wr_t    [NUM_PIPES-1:0] wr;
  logic        [NUM_PIPES-1:0] enq_valid;
  qentry_t     [NUM_PIPES-1:0] enq;
  logic                        qm_near_full;
  logic        [NUM_PIPES-1:0] mc_job_valid;
  mc_job_t     [NUM_PIPES-1:0] mc_job;
  logic                        mc_job_room;

  // stf_qm <-> stf_sch, stf_rd, stf_mcr, stf_lnk
  logic        [NUM_QUEUES-1:0] q_ready;
  logic        [NUM_QUEUES-1:0] q_nonempty;
  info_t       [NUM_QUEUES-1:0] q_head;
  logic        [NUM_QUEUES-1:0] q_cut;
  logic        [NUM_PIPES-1:0] deq_valid;
  queue_t      [NUM_PIPES-1:0] deq_queue;
  logic        [NUM_PIPES-1:0] job_valid;
  qentry_t     [NUM_PIPES-1:0] job;
  logic        [1:0]           cpy_valid;
  qentry_t     [1:0]           cpy;
  logic        [1:0]           cpy_ready;
  logic                        rel_qm_valid;
  release_t                    rel_qm;
  logic        [NODE_BANKS-1:0] nx_en;
  logic        [NODE_BANKS-1:0] nx_we;
  logic        [NODE_BANKS-1:0][NODE_ROW_W-1:0] nx_addr;
  qm_next_t    [NODE_BANKS-1:0] nx_wdata;
  qm_next_t    [NODE_BANKS-1:0] nx_rdata;
  logic        [NODE_BANKS-1:0] nx_uncorr;
  logic        [NODE_BANKS-1:0] nf_en;
  logic        [NODE_BANKS-1:0] nf_we;
  logic        [NODE_BANKS-1:0][NODE_ROW_W-1:0] nf_addr;
  qm_info_t    [NODE_BANKS-1:0] nf_wdata;
  qm_info_t    [NODE_BANKS-1:0] nf_rdata;
  logic        [NODE_BANKS-1:0] nf_uncorr;
  // Copies of a cut multicast queue, ended in stf_mcr
  logic                        cut_cpl_valid;
  cpy_done_t                   cut_cpl;
  queue_t                      cut_cpl_queue;
  logic                        cut_cpl_ready;

  // stf_qm -> stf_sch, stf_cng: each consumer's queues and the head fields it reads
  logic        [NUM_PIPES-1:0][PORTS_PER_PIPE-1:0][QUEUES_PER_PORT_ALL-1:0] sch_q_ready;
  logic        [NUM_PIPES-1:0][PORTS_PER_PIPE-1:0][QUEUES_PER_PORT_ALL-1:0] sch_q_nonempty;
  len_t        [NUM_PIPES-1:0][PORTS_PER_PIPE-1:0][QUEUES_PER_PORT_ALL-1:0] sch_q_len;
  tc_t         [NUM_PIPES-1:0][PORTS_PER_PIPE-1:0][QUEUES_PER_PORT_ALL-1:0] sch_q_tc;
  logic        [NUM_PIPES-1:0][PORTS_PER_PIPE-1:0][QUEUES_PER_PORT-1:0] sch_storm;
  // cfg_t fields of each pipe's ports and queues, to its stf_sch (PORT_EN a cycle ahead)
  logic        [NUM_PIPES-1:0][PORTS_PER_PIPE-1:0] sch_port_en_nxt;
  logic        [NUM_PIPES-1:0][PORTS_PER_PIPE-1:0][QUEUES_PER_PORT_ALL-1:0] sch_sp;
  logic        [NUM_PIPES-1:0][PORTS_PER_PIPE-1:0][QUEUES_PER_PORT_ALL-1:0][QUANT_W-1:0] sch_quantum;
  logic        [NUM_PIPES-1:0][PORTS_PER_PIPE-1:0][CREDIT_W-1:0] sch_credit_init;
  logic        [NUM_UC_QUEUES-1:0] cng_q_ready;
  logic        [NUM_UC_QUEUES-1:0] cng_q_lossless;
  tc_t         [NUM_UC_QUEUES-1:0] cng_q_tc;

  // stf_sch <-> stf_rd
  logic        [NUM_PIPES-1:0][PORTS_PER_PIPE-1:0] rd_need_job;
  logic        [NUM_PIPES-1:0][PORTS_PER_PIPE-1:0] rd_can_issue;
  logic        [NUM_PIPES-1:0][PORTS_PER_PIPE-1:0][BANK_W-1:0] rd_bank;
  logic        [NUM_PIPES-1:0][PORTS_PER_PIPE-1:0] rd_drain;
  logic        [NUM_PIPES-1:0][ROB_W:0] rob_free;
  logic        [NUM_PIPES-1:0] grant_valid;
  pport_t      [NUM_PIPES-1:0] grant_port;
  logic        [NUM_PIPES-1:0] job_drain;

  // PFC watchdog: stf_cng -> stf_adm, stf_sch, stf_csr; drain context stf_sch <-> stf_rd
  ucq_map_t                    storm;
  wd_evt_t                     wd_evt;
  logic        [NUM_PIPES-1:0] job_wd;
  logic        [NUM_PIPES-1:0] wd_need_job;
  logic        [NUM_PIPES-1:0] wd_can_issue;
  logic        [NUM_PIPES-1:0][BANK_W-1:0] wd_bank;
  logic        [NUM_PIPES-1:0] wd_grant;

  // stf_rd <-> stf_buf, stf_fcm, stf_adm, stf_mcr
  logic        [NUM_PIPES-1:0] rd_valid;
  cell_rd_t    [NUM_PIPES-1:0] rd;
  logic        [NUM_PIPES-1:0] rsp_valid;
  cell_rsp_t   [NUM_PIPES-1:0] rsp;
  logic        [NUM_PIPES-1:0][NUM_BANKS-1:0][RQC_W-1:0] rq_used;
  logic        [NUM_BANKS-1:0] rq_busy;
  logic        [NUM_PIPES-1:0] rd_free_valid;
  cell_ptr_t   [NUM_PIPES-1:0] rd_free;
  logic        [NUM_PIPES-1:0] rd_free_ready;
  logic        [NUM_PIPES-1:0] rel_rd_valid;
  release_t    [NUM_PIPES-1:0] rel_rd;
  logic        [NUM_PIPES-1:0] cpy_done_valid;
  cpy_done_t   [NUM_PIPES-1:0] cpy_done;

  // stf_mcr <-> stf_adm, stf_buf, stf_fcm
  logic        [1:0]           chk_valid;
  copy_req_t   [1:0]           chk;
  copy_rsp_t   [1:0]           chk_rsp;
  logic        [1:0]           lr_valid;
  link_rd_t    [1:0]           lr;
  logic        [1:0]           lr_ready;
  logic        [1:0]           lr_rsp_valid;
  link_rsp_t   [1:0]           lr_rsp;
  logic        [1:0]           mcr_free_valid;
  cell_ptr_t   [1:0]           mcr_free;
  logic        [1:0]           mcr_free_ready;
  logic        [MC_REL_LANES-1:0] rel_mcr_valid;
  release_t    [MC_REL_LANES-1:0] rel_mcr;
  cnt_t                        reclaim_cells;

  // stf_buf <-> stf_lnk
  logic        [NUM_BANKS-1:0] lk_en;
  logic        [NUM_BANKS-1:0] lk_we;
  logic        [NUM_BANKS-1:0][ROW_W-1:0] lk_row;
  cell_ptr_t   [NUM_BANKS-1:0] lk_wdata;
  cell_ptr_t   [NUM_BANKS-1:0] lk_rdata;
  logic        [NUM_BANKS-1:0] lk_uncorr;

  // stf_csr -> register windows of stf_cng and stf_sch
  csr_req_t                    csr_ureq;
  csr_rsp_t    [CSR_UNITS-1:0] csr_ursp;

  // stf_adm <-> stf_cng
  logic        [3:0]           cng_valid;
  queue_t      [3:0]           cng_queue;
  cnt_t        [3:0]           cng_depth;
  logic        [3:0]           cng_mark;
  logic        [3:0]           cng_drop;

  // Audit, events, status
  cnt_t        [NUM_PIPES-1:0] held_ing;
  cnt_t        [NUM_PIPES-1:0] held_rd;
  cnt_t                        held_qm;
  cnt_t                        held_mcr;
  ing_evt_t    [NUM_PIPES-1:0] ing_evt;
  rd_evt_t     [NUM_PIPES-1:0] rd_evt;
  sch_evt_t    [NUM_PIPES-1:0] sch_evt;
  mcr_evt_t                    mcr_evt;
  fcm_evt_t                    fcm_evt;
  ecc_evt_t                    fcm_ecc_evt;
  ecc_evt_t    [2:0]           lnk_ecc_evt;
  logic                        inj_done;
  adm_status_t                 adm_status;
  // Leaks reported to stf_adm: qm, rd 0/1, mcr, fcm
  logic        [ADM_NUM_LEAK-1:0] leak_valid;
  cnt_t        [ADM_NUM_LEAK-1:0] leak_cells;
  logic        [NUM_PIPES-1:0][PORTS_PER_PIPE-1:0] rd_stop;
  cnt_t        [NUM_QUEUES-1:0] qdepth;
  cnt_t        [NUM_PG-1:0]     pg_p;
  cnt_t        [NUM_PG-1:0]     pg_hr;

  // ---------------------------------------------------------------------------
  // Ingress and egress pipes
  // ---------------------------------------------------------------------------
  // Queue k of local port i of pipe p: unicast k < QPP, then its multicast queues
  always_comb begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      for (int i = 0; i < PORTS_PER_PIPE; i++) begin
        for (int k = 0; k < QUEUES_PER_PORT_ALL; k++) begin
          queue_t qq;
          port_t  gp;
          gp = port_t'(p * PORTS_PER_PIPE + i);
          qq = (k < QUEUES_PER_PORT) ? uc_queue(gp, QPP_W'(k)) :
              mc_queue(gp, 1'(k - QUEUES_PER_PORT));
          sch_q_ready[p][i][k]    = q_ready[qq];
          sch_q_nonempty[p][i][k] = q_nonempty[qq];
          sch_q_len[p][i][k]      = q_head[qq].len;
          sch_q_tc[p][i][k]       = q_head[qq].tc;
          sch_sp[p][i][k]         = cfg.sp[qq];
          sch_quantum[p][i][k]    = cfg.quantum[qq];
        end
        sch_port_en_nxt[p][i] = port_en_nxt[p*PORTS_PER_PIPE+i];
        sch_credit_init[p][i] = cfg.credit_init[p*PORTS_PER_PIPE+i];
        for (int k = 0; k < QUEUES_PER_PORT; k++) begin
          sch_storm[p][i][k] = storm[UCQ_W'(uc_queue(port_t'(p * PORTS_PER_PIPE + i), QPP_W'(k)))];
        end
      end
    end
    for (int q = 0; q < NUM_UC_QUEUES; q++) begin
      cng_q_ready[q]    = q_ready[q];
      cng_q_lossless[q] = q_head[q].lossless;
      cng_q_tc[q]       = q_head[q].tc;
    end
  end

  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_pipe
    stf_ing #(
      .PIPE(p)
    ) u_ing (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (cfg),
      .i_init_done    (o_init_done),
      .i_tvalid       (i_ig_tvalid[p]),
      .o_tready       (o_ig_tready[p]),
      .i_tdata        (i_ig_tdata[p]),
      .i_tkeep        (i_ig_tkeep[p]),
      .i_tlast        (i_ig_tlast[p]),
      .i_tuser        (i_ig_tuser[p]),
      .o_adm_req_valid(adm_req_valid[p]),
      .o_adm_req      (adm_req[p]),
      .i_adm_rsp_valid(adm_rsp_valid[p]),
      .i_adm_rsp      (adm_rsp[p]),
      .o_chg_valid    (chg_valid[p]),
      .o_chg          (chg[p]),
      .i_chg_bucket   (chg_bucket[p]),
      .o_rel_valid    (rel_ing_valid[p]),
      .o_rel          (rel_ing[p]),
      .i_pa_head_valid(pa_head_valid[p]),
      .i_pa_head      (pa_head[p]),
      .i_pa_next_valid(pa_next_valid[p]),
      .i_pa_next      (pa_next[p]),
      .o_pa_pop       (pa_pop[p]),
      .o_pa_hold      (pa_hold[p]),
      .o_wr_valid     (wr_valid[p]),
      .o_wr           (wr[p]),
      .o_free_valid   (ing_free_valid[p]),
      .o_free_cell    (ing_free[p]),
      .i_free_ready   (ing_free_ready[p]),
      .o_enq_valid    (enq_valid[p]),
      .o_enq          (enq[p]),
      .i_qm_near_full (qm_near_full),
      .o_mc_job_valid (mc_job_valid[p]),
      .o_mc_job       (mc_job[p]),
      .i_mc_job_room  (mc_job_room),
      .o_held_cells   (held_ing[p]),
      .o_evt          (ing_evt[p])
    );

    stf_sch #(
      .PIPE(p)
    ) u_sch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_port_en_nxt (sch_port_en_nxt[p]),
      .i_sp          (sch_sp[p]),
      .i_quantum     (sch_quantum[p]),
      .i_cal         (cfg.cal[p]),
      .i_credit_init (sch_credit_init[p]),
      .i_q_ready     (sch_q_ready[p]),
      .i_q_nonempty  (sch_q_nonempty[p]),
      .i_q_len       (sch_q_len[p]),
      .i_q_tc        (sch_q_tc[p]),
      .o_deq_valid   (deq_valid[p]),
      .o_deq_queue   (deq_queue[p]),
      .i_pause       (i_pfc_pause[p*PORTS_PER_PIPE +: PORTS_PER_PIPE]),
      .i_credit      (i_eg_credit[p*PORTS_PER_PIPE +: PORTS_PER_PIPE]),
      .i_rd_need_job (rd_need_job[p]),
      .i_rd_can_issue(rd_can_issue[p]),
      .i_rd_bank     (rd_bank[p]),
      .i_rd_drain    (rd_drain[p]),
      .i_rd_stop     (rd_stop[p]),
      .i_rob_free    (rob_free[p]),
      .i_rq_used     (rq_used[p]),
      .o_grant_valid (grant_valid[p]),
      .o_grant_port  (grant_port[p]),
      .o_job_drain   (job_drain[p]),
      .i_storm       (sch_storm[p]),
      .i_wd_need_job (wd_need_job[p]),
      .i_wd_can_issue(wd_can_issue[p]),
      .i_wd_bank     (wd_bank[p]),
      .o_job_wd      (job_wd[p]),
      .o_wd_grant    (wd_grant[p]),
      .o_evt         (sch_evt[p]),
      .i_csr_req     (csr_ureq),
      .o_csr_rsp     (csr_ursp[CSR_UNIT_SCH+p])
    );

    stf_rd #(
      .PIPE(p)
    ) u_rd (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (cfg),
      .i_job_valid     (job_valid[p]),
      .i_job           (job[p]),
      .i_job_drain     (job_drain[p]),
      .i_job_wd        (job_wd[p]),
      .o_need_job      (rd_need_job[p]),
      .o_can_issue     (rd_can_issue[p]),
      .o_bank          (rd_bank[p]),
      .o_drain         (rd_drain[p]),
      .o_stop          (rd_stop[p]),
      .o_rob_free      (rob_free[p]),
      .i_grant_valid   (grant_valid[p]),
      .i_grant_port    (grant_port[p]),
      .o_wd_need_job   (wd_need_job[p]),
      .o_wd_can_issue  (wd_can_issue[p]),
      .o_wd_bank       (wd_bank[p]),
      .i_wd_grant      (wd_grant[p]),
      .o_rd_valid      (rd_valid[p]),
      .o_rd            (rd[p]),
      .i_rsp_valid     (rsp_valid[p]),
      .i_rsp           (rsp[p]),
      .o_tvalid        (o_eg_tvalid[p]),
      .i_tready        (i_eg_tready[p]),
      .o_tdata         (o_eg_tdata[p]),
      .o_tkeep         (o_eg_tkeep[p]),
      .o_tlast         (o_eg_tlast[p]),
      .o_tdest         (o_eg_tdest[p]),
      .o_tuser         (o_eg_tuser[p]),
      .o_free_valid    (rd_free_valid[p]),
      .o_free_cell     (rd_free[p]),
      .i_free_ready    (rd_free_ready[p]),
      .o_rel_valid     (rel_rd_valid[p]),
      .o_rel           (rel_rd[p]),
      .o_cpy_done_valid(cpy_done_valid[p]),
      .o_cpy_done      (cpy_done[p]),
      .o_held_cells    (held_rd[p]),
      .o_leak_valid    (leak_valid[1+p]),
      .o_leak_cells    (leak_cells[1+p]),
      .o_evt           (rd_evt[p])
    );
  end

  // ---------------------------------------------------------------------------
  // Shared units
  // ---------------------------------------------------------------------------
  stf_fcm u_fcm (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_cfg           (cfg),
    .o_init_done     (fcm_init_done),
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
    .i_leaked        (adm_status.leaked),
    .o_evt           (fcm_evt),
    .o_ecc_evt       (fcm_ecc_evt),
    .o_leak_valid    (leak_valid[4]),
    .o_leak_cells    (leak_cells[4])
  );

  stf_buf u_buf (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_wr_valid    (wr_valid),
    .i_wr          (wr),
    .i_rd_valid    (rd_valid),
    .i_rd          (rd),
    .o_rsp_valid   (rsp_valid),
    .o_rsp         (rsp),
    .o_rq_used     (rq_used),
    .o_rq_busy     (rq_busy),
    .i_lr_valid    (lr_valid),
    .i_lr          (lr),
    .o_lr_ready    (lr_ready),
    .o_lr_rsp_valid(lr_rsp_valid),
    .o_lr_rsp      (lr_rsp),
    .o_lk_en       (lk_en),
    .o_lk_we       (lk_we),
    .o_lk_row      (lk_row),
    .o_lk_wdata    (lk_wdata),
    .i_lk_rdata    (lk_rdata),
    .i_lk_uncorr   (lk_uncorr)
  );

  stf_lnk u_lnk (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_cfg      (cfg),
    .i_lk_en    (lk_en),
    .i_lk_we    (lk_we),
    .i_lk_row   (lk_row),
    .i_lk_wdata (lk_wdata),
    .o_lk_rdata (lk_rdata),
    .o_lk_uncorr(lk_uncorr),
    .i_nx_en    (nx_en),
    .i_nx_we    (nx_we),
    .i_nx_addr  (nx_addr),
    .i_nx_wdata (nx_wdata),
    .o_nx_rdata (nx_rdata),
    .o_nx_uncorr(nx_uncorr),
    .i_nf_en    (nf_en),
    .i_nf_we    (nf_we),
    .i_nf_addr  (nf_addr),
    .i_nf_wdata (nf_wdata),
    .o_nf_rdata (nf_rdata),
    .o_nf_uncorr(nf_uncorr),
    .o_ecc_evt  (lnk_ecc_evt),
    .o_inj_done (inj_done)
  );

  stf_adm u_adm (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_cfg          (cfg),
    .i_req_valid    (adm_req_valid),
    .i_req          (adm_req),
    .o_rsp_valid    (adm_rsp_valid),
    .o_rsp          (adm_rsp),
    .i_chg_valid    (chg_valid),
    .i_chg          (chg),
    .o_chg_bucket   (chg_bucket),
    .i_rel_ing_valid(rel_ing_valid),
    .i_rel_ing      (rel_ing),
    .i_rel_rd_valid (rel_rd_valid),
    .i_rel_rd       (rel_rd),
    .i_rel_mcr_valid(rel_mcr_valid),
    .i_rel_mcr      (rel_mcr),
    .i_leak_valid   (leak_valid),
    .i_reclaim_cells(reclaim_cells),
    .i_leak_cells   (leak_cells),
    .i_rel_qm_valid (rel_qm_valid),
    .i_rel_qm       (rel_qm),
    .i_cpy_valid    (chk_valid),
    .i_cpy          (chk),
    .o_cpy          (chk_rsp),
    .o_cng_valid    (cng_valid),
    .o_cng_queue    (cng_queue),
    .o_cng_depth    (cng_depth),
    .i_cng_mark     (cng_mark),
    .i_cng_drop     (cng_drop),
    .i_storm        (storm),
    .o_pfc_xoff     (o_pfc_xoff),
    .o_pg_p         (pg_p),
    .o_pg_hr        (pg_hr),
    .o_qdepth       (qdepth),
    .o_status       (adm_status)
  );

  stf_cng u_cng (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_port_en(cfg.port_en),
    .i_lossless_tc(cfg.lossless_tc),
    .i_tc_qmap(cfg.tc_qmap),
    .i_valid(cng_valid),
    .i_queue(cng_queue),
    .i_depth(cng_depth),
    .o_mark (cng_mark),
    .o_drop (cng_drop),
    .i_pause  (i_pfc_pause),
    .i_q_ready   (cng_q_ready),
    .i_q_lossless(cng_q_lossless),
    .i_q_tc      (cng_q_tc),
    .o_storm  (storm),
    .o_wd_evt (wd_evt),
    .i_csr_req(csr_ureq),
    .o_csr_rsp(csr_ursp[CSR_UNIT_CNG])
  );

  stf_qm u_qm (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_cfg       (cfg),
    .i_enq_valid (enq_valid),
    .i_enq       (enq),
    .o_near_full (qm_near_full),
    .i_cpy_valid (cpy_valid),
    .i_cpy       (cpy),
    .o_cpy_ready (cpy_ready),
    .i_deq_valid (deq_valid),
    .i_deq_queue (deq_queue),
    .o_job_valid (job_valid),
    .o_job       (job),
    .o_q_ready   (q_ready),
    .o_q_nonempty(q_nonempty),
    .o_q_head    (q_head),
    .o_nx_en     (nx_en),
    .o_nx_we     (nx_we),
    .o_nx_addr   (nx_addr),
    .o_nx_wdata  (nx_wdata),
    .i_nx_rdata  (nx_rdata),
    .i_nx_uncorr (nx_uncorr),
    .o_nf_en     (nf_en),
    .o_nf_we     (nf_we),
    .o_nf_addr   (nf_addr),
    .o_nf_wdata  (nf_wdata),
    .i_nf_rdata  (nf_rdata),
    .i_nf_uncorr (nf_uncorr),
    .o_rel_valid (rel_qm_valid),
    .o_rel       (rel_qm),
    .o_held_cells(held_qm),
    .o_leak_valid(leak_valid[0]),
    .o_leak_cells(leak_cells[0]),
    .o_q_cut     (q_cut),
    .o_cpl_valid (cut_cpl_valid),
    .o_cpl       (cut_cpl),
    .o_cpl_queue (cut_cpl_queue),
    .i_cpl_ready (cut_cpl_ready)
  );

  stf_mcr u_mcr (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_cfg         (cfg),
    .i_job_valid   (mc_job_valid),
    .i_job         (mc_job),
    .o_job_room    (mc_job_room),
    .o_cpy_valid   (cpy_valid),
    .o_cpy         (cpy),
    .i_cpy_ready   (cpy_ready),
    .o_chk_valid   (chk_valid),
    .o_chk         (chk),
    .i_chk         (chk_rsp),
    .i_done_valid  (cpy_done_valid),
    .i_done        (cpy_done),
    .i_done_rel    (rel_rd),
    .i_cut_valid   (cut_cpl_valid),
    .i_cut         (cut_cpl),
    .i_cut_queue   (cut_cpl_queue),
    .o_cut_ready   (cut_cpl_ready),
    .o_lr_valid    (lr_valid),
    .o_lr          (lr),
    .i_lr_ready    (lr_ready),
    .i_lr_rsp_valid(lr_rsp_valid),
    .i_lr_rsp      (lr_rsp),
    .o_free_valid  (mcr_free_valid),
    .o_free_cell   (mcr_free),
    .i_free_ready  (mcr_free_ready),
    .o_rel_valid   (rel_mcr_valid),
    .o_rel         (rel_mcr),
    .o_held_cells  (held_mcr),
    .o_reclaim_cells(reclaim_cells),
    .o_leak_valid  (leak_valid[3]),
    .o_leak_cells  (leak_cells[3]),
    .o_evt         (mcr_evt)
  );

  stf_csr u_csr (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_psel         (i_psel),
    .i_penable      (i_penable),
    .i_pwrite       (i_pwrite),
    .i_paddr        (i_paddr),
    .i_pwdata       (i_pwdata),
    .i_pstrb        (i_pstrb),
    .i_pprot        (i_pprot),
    .o_prdata       (o_prdata),
    .o_pready       (o_pready),
    .o_pslverr      (o_pslverr),
    .o_cfg          (cfg),
    .o_port_en_nxt  (port_en_nxt),
    .i_fcm_init_done(fcm_init_done),
    .o_init_done    (o_init_done),
    .o_irq          (o_irq),
    .i_ing_evt      (ing_evt),
    .i_rd_evt       (rd_evt),
    .i_mcr_evt      (mcr_evt),
    .i_sch_evt      (sch_evt),
    .i_fcm_evt      (fcm_evt),
    .i_ecc_evt      ({fcm_ecc_evt, lnk_ecc_evt}),
    .i_inj_done     (inj_done),
    .i_adm_status   (adm_status),
    .i_qdepth       (qdepth),
    .i_q_cut        (q_cut),
    .i_wd_evt       (wd_evt),
    .i_pg_p         (pg_p),
    .i_pg_hr        (pg_hr),
    .i_pfc_xoff     (o_pfc_xoff),
    .i_pfc_pause    (i_pfc_pause),
    .i_adm_req_valid(adm_req_valid),
    .i_adm_req      (adm_req),
    .o_ureq         (csr_ureq),
    .i_ursp         (csr_ursp)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // A copy refused at the hand-off is seen at the ports: both pipes' tready low the cycle
  // after (write queues near full), which bounds replication's hand-off stall
  a_cpy_refusal_tready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((cpy_valid & ~cpy_ready) != '0) |=> (o_ig_tready == '0));
`endif

endmodule
