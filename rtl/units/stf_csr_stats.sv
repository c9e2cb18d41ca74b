// Statistics of stf_csr: per-queue 64-bit counters in counter RAMs (one bank per event
// lane), port, error and PFC counters in swept RAMs, error logs, PG state and watermarks,
// and their register reads and writes (interface specification, "Statistics").

module stf_csr_stats
  import stf_pkg::*;
(
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    output logic                                     o_clear_done,
    // Register access from stf_csr: hit and wait answered in the setup phase; a read's
    // data, or a counter write's end, comes with o_rd_done (4 or more access cycles)
    input  csr_req_t                                 i_req,
    output logic                                     o_hit,
    output logic                                     o_wait,
    output logic                                     o_rd_done,
    output logic      [            31:0]             o_rd_data,
    // Events and state
    input  ing_evt_t  [   NUM_PIPES-1:0]             i_ing_evt,
    input  rd_evt_t   [   NUM_PIPES-1:0]             i_rd_evt,
    input  mcr_evt_t                                 i_mcr_evt,
    input  sch_evt_t  [   NUM_PIPES-1:0]             i_sch_evt,
    input  fcm_evt_t                                 i_fcm_evt,
    input  ecc_evt_t  [NUM_ECC_MEMS-1:0]             i_ecc_evt,
    input  logic                                     i_inj_done,
    input  logic      [  NUM_QUEUES-1:0]             i_q_cut,
    input  cnt_t      [  NUM_QUEUES-1:0]             i_qdepth,
    input  cnt_t      [      NUM_PG-1:0]             i_pg_p,
    input  cnt_t      [      NUM_PG-1:0]             i_pg_hr,
    input  logic      [   NUM_PORTS-1:0][NUM_TC-1:0] i_pfc_xoff,
    input  logic      [   NUM_PORTS-1:0][NUM_TC-1:0] i_pfc_pause,
    // Interrupt events, registered
    output stat_irq_t                                o_irq
);

  // ---------------------------------------------------------------------------
  // Lanes and fields
  // ---------------------------------------------------------------------------
  localparam int EQ_ROWS = PORTS_PER_PIPE * QUEUES_PER_PORT_ALL;  // queues of one pipe's ports
  localparam int EQ_W = $clog2(EQ_ROWS);
  localparam int MQ_W = $clog2(NUM_MC_QUEUES);

  // Frame-fate and copy queue lanes
  localparam int F_ENQ_FRAMES = 0;  // adder 0: enqueued or (alternate) dropped frames
  localparam int F_ENQ_BYTES = 1;  // adder 1: enqueued or dropped bytes
  localparam int F_ECN_FRAMES = 2;
  localparam int F_DROP_FRAMES = 3;
  localparam int F_DROP_BYTES = 4;
  localparam int FQ_FIELDS = 5;
  localparam int FQ_ADDERS = 3;
  // Egress queue lanes
  localparam int F_TX_FRAMES = 0;  // adder 0: transmitted or (alternate) drained frames
  localparam int F_TX_BYTES = 1;
  localparam int E_DROP_FRAMES = 2;
  localparam int E_DROP_BYTES = 3;
  localparam int E_FIELDS = 4;
  localparam int E_ADDERS = 2;

  // Register index k of Q_CNT and P_CNT
  localparam int K_ENQ_FRAMES = 0;
  localparam int K_ENQ_BYTES = 1;
  localparam int K_TX_FRAMES = 2;
  localparam int K_TX_BYTES = 3;
  localparam int K_DROP_FRAMES = 4;
  localparam int K_DROP_BYTES = 5;
  localparam int K_ECN_FRAMES = 6;
  localparam int K_RX_FRAMES = 0;  // P_CNT

  localparam int FC_W = $clog2(STAT_ERR_CTRS);

  localparam int ECC_ADDR_W = 31;
  localparam int ERR_CELL_W = 16;

  // Read kinds, decoded in the setup phase
  localparam int SW_ROW_W = $clog2(6 * NUM_PORTS + STAT_ERR_CTRS);  // stf_csr_sweep rows
  localparam int SW_ERR_BASE = 6 * NUM_PORTS;
  localparam int PFC_ROW_W = PORT_W + TC_W;
  localparam int FC_INC_W = $clog2(NUM_QUEUES + 1);

  // Access kinds, decoded in the setup phase
  typedef enum logic [2:0] {
    RK_ZERO  = 3'd0,  // mapped, reads 0
    RK_QCNT  = 3'd1,  // queue counter: FQ or CQ lanes and the queue's EQ lane
    RK_SWEEP = 3'd2,  // port or error counter: the swept lane
    RK_PFC   = 3'd3,
    RK_VAL   = 3'd4   // 32-bit register or log, value taken at setup
  } rd_kind_e;

  typedef struct packed {
    rd_kind_e kind;
    logic ctr;  // 64-bit counter: a low-word read latches the high word
    logic high;  // high-word address: returns the latch, a write holds its data
    logic wable;  // counter with a register write
    logic [2:0] k;
    logic mc;  // queue counter of a multicast queue
    logic [PIPE_W-1:0] pipe;  // pipe of the queue
    logic pfc_pause;  // PAUSE_CNT, else XOFF_CNT
  } rd_ctl_t;

  typedef logic [STAT_W-1:0] stat_t;

  // ---------------------------------------------------------------------------
  // Events, registered on arrival
  // ---------------------------------------------------------------------------
  stat_fate_t  [   NUM_PIPES-1:0]                fate_r;
  stat_copy_t  [             1:0]                copy_r;
  stat_tx_t    [   NUM_PIPES-1:0]                tx_r;
  stat_drain_t [   NUM_PIPES-1:0]                drain_r;
  logic        [             1:0]                sup_src_r;
  logic        [             1:0]                sup_dis_r;
  logic        [             1:0]                cpy_drop_r;
  logic        [             1:0]                cpy_wred_r;
  logic        [   NUM_PIPES-1:0][NUM_PORTS-1:0] credit_ovf_r;
  fcm_evt_t                                      fcm_evt_r;
  ecc_evt_t    [NUM_ECC_MEMS-1:0]                ecc_evt_r;
  logic                                          inj_done_r;
  logic        [  NUM_QUEUES-1:0]                q_cut_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fate_r <= '0;
      copy_r <= '0;
      tx_r <= '0;
      drain_r <= '0;
      sup_src_r <= '0;
      sup_dis_r <= '0;
      cpy_drop_r <= '0;
      cpy_wred_r <= '0;
      credit_ovf_r <= '0;
      fcm_evt_r <= '0;
      ecc_evt_r <= '0;
      inj_done_r <= 1'b0;
      q_cut_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PIPES; p++) begin
        fate_r[p] <= i_ing_evt[p].fate;
        tx_r[p] <= i_rd_evt[p].tx;
        drain_r[p] <= i_rd_evt[p].drain;
        credit_ovf_r[p] <= i_sch_evt[p].credit_ovf;
      end
      copy_r <= i_mcr_evt.copy;
      sup_src_r <= i_mcr_evt.sup_src;
      sup_dis_r <= i_mcr_evt.sup_dis;
      cpy_drop_r <= i_mcr_evt.cpy_drop;
      cpy_wred_r <= i_mcr_evt.wred;
      fcm_evt_r <= i_fcm_evt;
      ecc_evt_r <= i_ecc_evt;
      inj_done_r <= i_inj_done || i_fcm_evt.inj_done;
      q_cut_r <= i_q_cut;
    end
  end

  always_comb begin
    o_irq = '0;
    for (int m = 0; m < NUM_ECC_MEMS; m++) begin
      o_irq.ecc_corr   = o_irq.ecc_corr | (ecc_evt_r[m].corr != '0);
      o_irq.ecc_uncorr = o_irq.ecc_uncorr | (ecc_evt_r[m].uncorr != '0);
    end
    o_irq.dbl_free = fcm_evt_r.dbl_free != '0;
    o_irq.dbl_alloc = fcm_evt_r.dbl_alloc != '0;
    o_irq.audit = fcm_evt_r.audit_err;
    o_irq.credit_ovf = |credit_ovf_r;
    o_irq.q_cut = |q_cut_r;
    o_irq.inj_done = inj_done_r;
  end

  // ---------------------------------------------------------------------------
  // Counter lanes
  // ---------------------------------------------------------------------------
  // Row of a queue in its pipe's egress lane: unicast queues, then multicast
  function automatic logic [EQ_W-1:0] eq_row(input queue_t q);
    logic [PPORT_W:0] mc_local;  // {port in pipe, multicast queue}
    mc_local = (PPORT_W + 1)'(q - queue_t'(NUM_UC_QUEUES));
    if (int'(q) < NUM_UC_QUEUES) return EQ_W'(q[PPORT_W+QPP_W-1:0]);
    return EQ_W'(PORTS_PER_PIPE * QUEUES_PER_PORT) + EQ_W'(mc_local);
  endfunction

  logic [NUM_PIPES-1:0]                           fq_valid;
  logic [NUM_PIPES-1:0][FQ_ADDERS-1:0][LEN_W-1:0] fq_inc;
  logic [NUM_PIPES-1:0]                           eq_valid;
  logic [NUM_PIPES-1:0][     EQ_W-1:0]            eq_row_sel;
  logic [NUM_PIPES-1:0][ E_ADDERS-1:0][LEN_W-1:0] eq_inc;
  logic [NUM_PIPES-1:0]                           eq_drain;

  always_comb begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      fq_valid[p] = fate_r[p].valid && fate_r[p].q_known;
      // A drop adds to the alternate fields (fate_r[p].drop selects them)
      fq_inc[p] = '0;
      fq_inc[p][F_ENQ_FRAMES] = LEN_W'(1);
      fq_inc[p][F_ENQ_BYTES] = fate_r[p].len;
      fq_inc[p][F_ECN_FRAMES] = LEN_W'(!fate_r[p].drop && fate_r[p].ecn);

      // A pipe's transmit and drain never meet: both leave with its one release a cycle
      eq_valid[p] = tx_r[p].valid || drain_r[p].valid;
      eq_row_sel[p] = tx_r[p].valid ? eq_row(tx_r[p].queue) : eq_row(drain_r[p].queue);
      eq_inc[p] = '0;
      eq_inc[p][F_TX_FRAMES] = LEN_W'(1);
      eq_inc[p][F_TX_BYTES] = tx_r[p].valid ? tx_r[p].len : drain_r[p].len;
      eq_drain[p] = !tx_r[p].valid;  // a drain adds to the alternate fields
    end
  end

  logic      [STAT_ERR_CTRS-1:0][ FC_INC_W-1:0]             err_inc;
  logic      [ NUM_ECC_MEMS-1:0]                            ecc_addr_valid_r;
  logic      [ NUM_ECC_MEMS-1:0][   NODE_W-1:0]             ecc_addr_r;
  logic                                                     err_cell_valid_r;
  cell_ptr_t                                                err_cell_r;

  // Register accesses: decoded in the setup phase and registered; the operation takes a
  // slot of every lane it needs in one cycle (op_issue), once all of them are ready
  logic                                                     op_pend_r;
  logic                                                     op_ready;
  logic                                                     op_issue;
  logic      [        UCQ_W-1:0]                            op_fq_row_r;
  logic      [         MQ_W-1:0]                            op_cq_row_r;
  logic      [         EQ_W-1:0]                            op_eq_row_r;
  logic      [     SW_ROW_W-1:0]                            op_sw_row_r;
  logic      [    PFC_ROW_W-1:0]                            op_pfc_row_r;
  logic                                                     op_write_r;
  stat_t                                                    op_wval_r;
  logic      [             31:0]                            hold_r;  // high word of a write
  logic      [    NUM_PIPES-1:0]                            fq_ready;
  logic                                                     cq_ready;
  logic      [    NUM_PIPES-1:0]                            eq_ready;
  logic                                                     sw_ready;
  logic                                                     pfc_ready;
  logic      [    NUM_PIPES-1:0]                            fq_op;
  logic                                                     cq_op;
  logic      [    NUM_PIPES-1:0]                            eq_op;
  logic      [    FQ_FIELDS-1:0]                            q_force;  // FQ/CQ field written
  logic      [     E_FIELDS-1:0]                            e_force;  // EQ field written
  stat_t                                                    e_force_val;
  logic      [    NUM_PIPES-1:0][FQ_FIELDS-1:0][STAT_W-1:0] fq_word;
  logic      [    FQ_FIELDS-1:0][   STAT_W-1:0]             cq_word;
  logic      [    NUM_PIPES-1:0][ E_FIELDS-1:0][STAT_W-1:0] eq_word;
  stat_t                                                    sw_word;
  logic      [              1:0][   STAT_W-1:0]             pfc_word;
  logic      [    NUM_PIPES-1:0]                            fq_done;
  logic                                                     cq_done;
  logic      [    NUM_PIPES-1:0]                            eq_done;
  logic                                                     sw_done;
  logic                                                     pfc_done;
  rd_ctl_t                                                  rd_ctl_r;

  // Field of a queue lane written by Q_CNT index k (none where the lane has no such field)
  function automatic logic [FQ_FIELDS-1:0] fq_field_of(input logic [2:0] k);
    logic [FQ_FIELDS-1:0] f;
    f = '0;
    unique case (int'(k))
      K_ENQ_FRAMES: f[F_ENQ_FRAMES] = 1'b1;
      K_ENQ_BYTES: f[F_ENQ_BYTES] = 1'b1;
      K_DROP_FRAMES: f[F_DROP_FRAMES] = 1'b1;
      K_DROP_BYTES: f[F_DROP_BYTES] = 1'b1;
      K_ECN_FRAMES: f[F_ECN_FRAMES] = 1'b1;
      default: ;
    endcase
    return f;
  endfunction

  function automatic logic [E_FIELDS-1:0] e_field_of(input logic [2:0] k);
    logic [E_FIELDS-1:0] f;
    f = '0;
    unique case (int'(k))
      K_TX_FRAMES: f[F_TX_FRAMES] = 1'b1;
      K_TX_BYTES: f[F_TX_BYTES] = 1'b1;
      K_DROP_FRAMES: f[E_DROP_FRAMES] = 1'b1;
      K_DROP_BYTES: f[E_DROP_BYTES] = 1'b1;
      default: ;
    endcase
    return f;
  endfunction

  // A queue counter written: the lane of pipe or copy lane 0 takes the value, the others
  // that keep the field 0; transmit counters live in the EQ lane alone
  assign q_force = op_write_r ? fq_field_of(rd_ctl_r.k) : '0;
  assign e_force = op_write_r ? e_field_of(rd_ctl_r.k) : '0;
  assign e_force_val = (int'(rd_ctl_r.k) == K_TX_FRAMES || int'(rd_ctl_r.k) == K_TX_BYTES) ?
      op_wval_r : '0;

  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_pipe_lane
    assign fq_op[p] = op_issue && rd_ctl_r.kind == RK_QCNT && !rd_ctl_r.mc;
    assign eq_op[p] = op_issue && rd_ctl_r.kind == RK_QCNT && rd_ctl_r.pipe == PIPE_W'(p);

    stf_csr_ctr #(
        .ROWS  (NUM_UC_QUEUES),
        .FIELDS(FQ_FIELDS),
        .ADDERS(FQ_ADDERS),
        .INC_W (LEN_W)
    ) u_fq (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .o_clear_done  (fq_done[p]),
        .i_evt_valid   (fq_valid[p]),
        .i_evt_row     (fate_r[p].queue[UCQ_W-1:0]),
        .i_evt_inc     (fq_inc[p]),
        .i_evt_alt     (fate_r[p].drop),
        .o_op_ready    (fq_ready[p]),
        .i_op_valid    (fq_op[p]),
        .i_op_row      (op_fq_row_r),
        .i_op_inc      ('0),
        .i_op_force    (q_force),
        .i_op_force_val((p == 0) ? op_wval_r : '0),
        .o_op_word     (fq_word[p])
    );

    stf_csr_ctr #(
        .ROWS  (EQ_ROWS),
        .FIELDS(E_FIELDS),
        .ADDERS(E_ADDERS),
        .INC_W (LEN_W)
    ) u_eq (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .o_clear_done  (eq_done[p]),
        .i_evt_valid   (eq_valid[p]),
        .i_evt_row     (eq_row_sel[p]),
        .i_evt_inc     (eq_inc[p]),
        .i_evt_alt     (eq_drain[p]),
        .o_op_ready    (eq_ready[p]),
        .i_op_valid    (eq_op[p]),
        .i_op_row      (op_eq_row_r),
        .i_op_inc      ('0),
        .i_op_force    (e_force),
        .i_op_force_val(e_force_val),
        .o_op_word     (eq_word[p])
    );
  end

  // Multicast queues: both copy lanes in one swept RAM (always ready)
  assign cq_op = op_issue && rd_ctl_r.kind == RK_QCNT && rd_ctl_r.mc;

  stf_csr_cq u_cq (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_clear_done  (cq_done),
      .i_copy        (copy_r),
      .o_op_ready    (cq_ready),
      .i_op_valid    (cq_op),
      .i_op_row      (op_cq_row_r),
      .i_op_force    (q_force),
      .i_op_force_val(op_wval_r),
      .o_op_word     (cq_word)
  );

  // ---------------------------------------------------------------------------
  // Swept lanes: port and error counters, PFC transitions; error logs
  // ---------------------------------------------------------------------------
  stf_csr_errs u_errs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_fate          (fate_r),
      .i_drain         (drain_r),
      .i_sup_src       (sup_src_r),
      .i_sup_dis       (sup_dis_r),
      .i_cpy_drop      (cpy_drop_r),
      .i_cpy_wred      (cpy_wred_r),
      .i_credit_ovf    (credit_ovf_r),
      .i_fcm_evt       (fcm_evt_r),
      .i_ecc_evt       (ecc_evt_r),
      .i_q_cut         (q_cut_r),
      .o_inc           (err_inc),
      .o_ecc_addr_valid(ecc_addr_valid_r),
      .o_ecc_addr      (ecc_addr_r),
      .o_err_cell_valid(err_cell_valid_r),
      .o_err_cell      (err_cell_r)
  );

  stf_csr_sweep #(
      .ERR_INC_W(FC_INC_W)
  ) u_sweep (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_clear_done  (sw_done),
      .i_fate        (fate_r),
      .i_tx          (tx_r),
      .i_drain       (drain_r),
      .i_err_inc     (err_inc),
      .o_op_ready    (sw_ready),
      .i_op_valid    (op_issue && rd_ctl_r.kind == RK_SWEEP),
      .i_op_row      (op_sw_row_r),
      .i_op_force    (op_write_r),
      .i_op_force_val(op_wval_r),
      .o_op_word     (sw_word)
  );

  stf_csr_pfc u_pfc (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_clear_done  (pfc_done),
      .i_pfc_xoff    (i_pfc_xoff),
      .i_pfc_pause   (i_pfc_pause),
      .o_op_ready    (pfc_ready),
      .i_op_valid    (op_issue && rd_ctl_r.kind == RK_PFC),
      .i_op_row      (op_pfc_row_r),
      .i_op_force    ({op_write_r && rd_ctl_r.pfc_pause, op_write_r && !rd_ctl_r.pfc_pause}),
      .i_op_force_val(op_wval_r),
      .o_op_word     (pfc_word)
  );

  assign o_clear_done = (&fq_done) && cq_done && (&eq_done) && sw_done && pfc_done;

  // ---------------------------------------------------------------------------
  // Watermarks: sampled every cycle; a register write restarts one at the current value
  // ---------------------------------------------------------------------------
  cnt_t   [    NUM_PG-1:0] hr_wm_r;
  cnt_t   [NUM_QUEUES-1:0] q_wm_r;
  logic                    wm_hr_clr;
  logic                    wm_q_clr;
  pg_t                     wm_pg;
  queue_t                  wm_queue;

  assign wm_hr_clr = i_req.wr && i_req.addr[15:10] == 6'b100110 && i_req.addr[5] &&
      int'(i_req.addr[9:6]) < NUM_PORTS;
  assign wm_q_clr = i_req.wr && i_req.addr[15:10] == 6'b100111 &&
      int'(i_req.addr[9:2]) < NUM_QUEUES;
  assign wm_pg = pg_t'({i_req.addr[6+:PORT_W], i_req.addr[2+:TC_W]});
  assign wm_queue = queue_t'(i_req.addr[9:2]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hr_wm_r <= '0;
      q_wm_r  <= '0;
    end else begin
      for (int g = 0; g < NUM_PG; g++) begin
        if (wm_hr_clr && wm_pg == pg_t'(g)) hr_wm_r[g] <= i_pg_hr[g];
        else if (i_pg_hr[g] > hr_wm_r[g]) hr_wm_r[g] <= i_pg_hr[g];
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (wm_q_clr && wm_queue == queue_t'(q)) q_wm_r[q] <= i_qdepth[q];
        else if (i_qdepth[q] > q_wm_r[q]) q_wm_r[q] <= i_qdepth[q];
      end
    end
  end

  // ---------------------------------------------------------------------------

  // ---------------------------------------------------------------------------
  // Register decode, setup phase
  // ---------------------------------------------------------------------------
  logic    [         15:0] addr;
  logic                    dec_hit;
  rd_ctl_t                 dec_ctl;
  stat_t                   dec_val;
  pg_t                     dec_pg;
  logic    [          9:0] qidx;  // queue of a Q_CNT address
  queue_t                  dec_queue;
  logic    [ SW_ROW_W-1:0] dec_sw_row;
  logic    [PFC_ROW_W-1:0] dec_pfc_row;
  logic                    dec_wait;

  assign addr = i_req.addr;

  // Swept-lane row of an error counter (its DROP64 window index)
  function automatic logic [SW_ROW_W-1:0] err_row(input int c);
    return SW_ROW_W'(SW_ERR_BASE + c);
  endfunction

  always_comb begin
    dec_hit = 1'b0;
    dec_ctl = '0;
    dec_ctl.kind = RK_ZERO;
    dec_val = '0;
    dec_queue = '0;
    dec_sw_row = '0;
    dec_pfc_row = '0;
    dec_pg = pg_t'({addr[6+:PORT_W], addr[2+:TC_W]});
    qidx = 10'(addr[15:6] - 10'h180);  // (addr - 0x6000) / 0x40
    if (addr[15:12] >= 4'h6 && addr[15:12] <= 4'h8) begin  // Q_CNT[q][k]
      dec_queue = queue_t'(qidx);
      if (int'(qidx) < NUM_QUEUES) begin
        dec_hit = 1'b1;
        dec_ctl.ctr = 1'b1;
        dec_ctl.high = addr[2];
        dec_ctl.k = addr[5:3];
        dec_ctl.kind = (addr[5:3] == 3'd7) ? RK_ZERO : RK_QCNT;
        dec_ctl.wable = (addr[5:3] != 3'd7);
        dec_ctl.mc = int'(qidx) >= NUM_UC_QUEUES;
        dec_ctl.pipe = port_pipe(queue_port(dec_queue));
      end
    end else if (addr[15:10] == 6'b100100) begin  // 0x9000: P_CNT[i][k]
      dec_sw_row = SW_ROW_W'({addr[5:3], addr[6+:PORT_W]});  // k x NUM_PORTS + i
      if (int'(addr[9:6]) < NUM_PORTS) begin
        dec_hit = 1'b1;
        dec_ctl.ctr = 1'b1;
        dec_ctl.high = addr[2];
        dec_ctl.kind = (addr[5:3] >= 3'd6) ? RK_ZERO : RK_SWEEP;
        dec_ctl.wable = (addr[5:3] < 3'd6);
      end
    end else if (addr[15:8] == 8'h94) begin  // 0x9400: 64-bit error counters
      dec_sw_row = err_row(int'(addr[7:3]));
      if (int'(addr[7:3]) < NUM_DROP_REASONS || int'(addr[7:3]) == STAT_C_CPY_WRED ||
          int'(addr[7:3]) >= STAT_C_ECC_CORR) begin
        dec_hit = 1'b1;
        dec_ctl.ctr = 1'b1;
        dec_ctl.high = addr[2];
        dec_ctl.kind = RK_SWEEP;
        dec_ctl.wable = 1'b1;
      end
    end else if (addr[15:10] == 6'b100110) begin  // 0x9800: PG_CELLS, PG_HR_WM
      if (int'(addr[9:6]) < NUM_PORTS) begin
        dec_hit = 1'b1;
        dec_ctl.kind = RK_VAL;
        if (addr[5])
          dec_val = {
            32'd0, i_pfc_xoff[addr[6+:PORT_W]][addr[2+:TC_W]], 15'd0, 16'(hr_wm_r[dec_pg])
          };
        else dec_val = {32'd0, 16'(i_pg_hr[dec_pg]), 16'(i_pg_p[dec_pg])};
      end
    end else if (addr[15:10] == 6'b100111) begin  // 0x9C00: QDEPTH_WM[q]
      if (int'(addr[9:2]) < NUM_QUEUES) begin
        dec_hit = 1'b1;
        dec_ctl.kind = RK_VAL;
        dec_val = STAT_W'(q_wm_r[addr[2+:QUEUE_W]]);
      end
    end else if (addr[15:11] == 5'b10100) begin  // 0xA000: XOFF_CNT, PAUSE_CNT
      dec_pfc_row = PFC_ROW_W'({addr[7+:PORT_W], addr[3+:TC_W]});
      if (int'(addr[10:7]) < NUM_PORTS) begin
        dec_hit = 1'b1;
        dec_ctl.ctr = 1'b1;
        dec_ctl.high = addr[2];
        dec_ctl.kind = RK_PFC;
        dec_ctl.wable = 1'b1;
        dec_ctl.pfc_pause = addr[6];
      end
    end else if (addr[15:8] == 8'h30) begin  // RX/TX/DROP_FRAMES[i]: low words of P_CNT
      dec_sw_row = SW_ROW_W'({
        (addr[3:2] == 2'd0) ? 3'(K_RX_FRAMES) : (addr[3:2] == 2'd1) ? 3'(K_TX_FRAMES) :
            3'(K_DROP_FRAMES),
        addr[4+:PORT_W]
      });
      if (int'(addr[7:4]) < NUM_PORTS && addr[3:2] != 2'd3) begin
        dec_hit = 1'b1;
        dec_ctl.ctr = 1'b1;
        dec_ctl.kind = RK_SWEEP;
      end
    end else if (addr[15:8] == 8'h32) begin  // DROP[r]
      dec_sw_row = err_row(int'(addr[2+:FC_W]));
      if (int'(addr[7:2]) < NUM_DROP_REASONS) begin
        dec_hit = 1'b1;
        dec_ctl.ctr = 1'b1;
        dec_ctl.kind = RK_SWEEP;
      end
    end else if (addr[15:8] == 8'h33) begin  // ECC and error page
      dec_hit = 1'b1;
      dec_ctl.kind = RK_SWEEP;
      dec_ctl.ctr = 1'b1;
      if (addr[7:5] == 3'b000) begin  // ECC_CORR[m], ECC_UNCORR[m]
        dec_sw_row = err_row((addr[2] ? STAT_C_ECC_UNCORR : STAT_C_ECC_CORR) + int'(addr[4:3]));
      end else if (addr[7:4] == 4'h2) begin  // ECC_ADDR[m]
        dec_ctl.kind = RK_VAL;
        dec_ctl.ctr = 1'b0;
        dec_val = STAT_W'({ecc_addr_valid_r[addr[3:2]], ECC_ADDR_W'(ecc_addr_r[addr[3:2]])});
      end else begin
        unique case (addr[7:0])
          8'h40:   dec_sw_row = err_row(STAT_C_DBL_FREE);
          8'h44:   dec_sw_row = err_row(STAT_C_DBL_ALLOC);
          8'h48: begin
            dec_ctl.kind = RK_VAL;
            dec_ctl.ctr = 1'b0;
            dec_val = STAT_W'({err_cell_valid_r, 15'd0, ERR_CELL_W'(err_cell_r)});
          end
          8'h4C:   dec_sw_row = err_row(STAT_C_AUDIT);
          8'h50:   dec_sw_row = err_row(STAT_C_SUP_SRC);
          8'h54:   dec_sw_row = err_row(STAT_C_SUP_DIS);
          8'h58:   dec_sw_row = err_row(STAT_C_CPY_DROP);
          8'h5C:   dec_sw_row = err_row(STAT_C_CREDIT_OVF);
          8'h60:   dec_sw_row = err_row(STAT_C_Q_CUT);
          8'h64:   dec_sw_row = err_row(STAT_C_CPY_WRED);
          default: dec_hit = 1'b0;
        endcase
      end
    end
    // Reads wait for their data; a counter write of a low word for its slot
    dec_wait = dec_hit && (!i_req.write || (dec_ctl.wable && !dec_ctl.high));
  end

  assign o_hit  = i_req.setup && dec_hit;
  assign o_wait = i_req.setup && dec_wait;

  // ---------------------------------------------------------------------------
  // Operation: setup phase s registers the rows, the access kind and the write value; the
  // slot is the first cycle t > s with every lane of the access ready (a queue lane whose
  // skid holds an event is not). t + 2: the lane words registered; t + 3: field select
  // registered, their sum; low word out, high word latched (o_rd_done).
  // One access in flight (APB), so the control taken at setup holds to t + 3.
  // ---------------------------------------------------------------------------
  typedef struct packed {
    stat_t sum;
    stat_t carry;
  } csa_t;

  logic  [ 3:1] op_v_r;  // op_v_r[n]: cycle t + n
  stat_t        rd_val_r;
  stat_t [ 2:0] opnd;
  stat_t [ 2:0] opnd_r;
  csa_t         csa_abc;
  stat_t        total;
  logic  [31:0] hi_latch_r;
  logic         clear_done_r;

  // 3:2 carry-save adder: a + b + c = sum + carry (mod 2^64)
  function automatic csa_t csa3(input stat_t a, input stat_t b, input stat_t c);
    csa_t r;
    r.sum   = a ^ b ^ c;
    r.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return r;
  endfunction

  always_comb begin
    unique case (rd_ctl_r.kind)
      RK_QCNT:  op_ready = (rd_ctl_r.mc ? cq_ready : &fq_ready) && eq_ready[rd_ctl_r.pipe];
      RK_SWEEP: op_ready = sw_ready;
      RK_PFC:   op_ready = pfc_ready;
      default:  op_ready = 1'b1;
    endcase
  end

  assign op_issue = op_pend_r && op_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_pend_r <= 1'b0;
      op_write_r <= 1'b0;
      op_v_r    <= '0;
      rd_ctl_r  <= '0;
      hold_r    <= '0;
    end else begin
      op_pend_r <= o_wait || (op_pend_r && !op_ready);
      op_v_r    <= {op_v_r[2:1], op_issue};
      if (i_req.setup) begin
        rd_ctl_r   <= dec_ctl;
        op_write_r <= i_req.write;
      end
      // A high-word write holds its data for the next low-word write, which takes it
      if (i_req.wr && dec_hit && dec_ctl.wable && dec_ctl.high) hold_r <= i_req.wdata;
      else if (o_wait && i_req.write) hold_r <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_req.setup) begin
      op_fq_row_r  <= dec_queue[UCQ_W-1:0];
      op_cq_row_r  <= MQ_W'(dec_queue - queue_t'(NUM_UC_QUEUES));
      op_eq_row_r  <= eq_row(dec_queue);
      op_sw_row_r  <= dec_sw_row;
      op_pfc_row_r <= dec_pfc_row;
      op_wval_r    <= {hold_r, i_req.wdata};
      rd_val_r     <= dec_val;
    end
  end

  // Field of lane data for register index k, or 0 where the lane keeps no such counter
  function automatic stat_t fq_field(input logic [FQ_FIELDS-1:0][STAT_W-1:0] d,
                                     input logic [2:0] k);
    unique case (int'(k))
      K_ENQ_FRAMES: return d[F_ENQ_FRAMES];
      K_ENQ_BYTES: return d[F_ENQ_BYTES];
      K_DROP_FRAMES: return d[F_DROP_FRAMES];
      K_DROP_BYTES: return d[F_DROP_BYTES];
      K_ECN_FRAMES: return d[F_ECN_FRAMES];
      default: return '0;
    endcase
  endfunction

  function automatic stat_t e_field(input logic [E_FIELDS-1:0][STAT_W-1:0] d, input logic [2:0] k);
    unique case (int'(k))
      K_TX_FRAMES: return d[F_TX_FRAMES];
      K_TX_BYTES: return d[F_TX_BYTES];
      K_DROP_FRAMES: return d[E_DROP_FRAMES];
      K_DROP_BYTES: return d[E_DROP_BYTES];
      default: return '0;
    endcase
  endfunction

  // t + 2: field k of each lane that keeps the counter
  always_comb begin
    opnd = '0;
    unique case (rd_ctl_r.kind)
      RK_QCNT: begin
        for (int p = 0; p < NUM_PIPES; p++) begin
          opnd[p] = rd_ctl_r.mc ? ((p == 0) ? fq_field(cq_word, rd_ctl_r.k) : '0) :
              fq_field(fq_word[p], rd_ctl_r.k);
        end
        opnd[2] = e_field(eq_word[rd_ctl_r.pipe], rd_ctl_r.k);
      end
      RK_SWEEP: opnd[0] = sw_word;
      RK_PFC:   opnd[0] = pfc_word[rd_ctl_r.pfc_pause];
      RK_VAL:   opnd[0] = rd_val_r;
      default:  ;
    endcase
  end

  // t + 3: one carry-save level, then one carry-propagate add
  assign csa_abc = csa3(opnd_r[0], opnd_r[1], opnd_r[2]);
  assign total   = csa_abc.sum + csa_abc.carry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hi_latch_r   <= '0;
      clear_done_r <= 1'b0;
    end else begin
      clear_done_r <= o_clear_done;
      if (op_v_r[3] && rd_ctl_r.ctr && !rd_ctl_r.high && !op_write_r) hi_latch_r <= total[63:32];
    end
  end

  always_ff @(posedge i_clk) begin
    opnd_r <= opnd;
  end

  assign o_rd_done = op_v_r[3];
  always_comb begin
    if (!clear_done_r || op_write_r) o_rd_data = '0;  // counter RAMs not yet cleared
    else if (rd_ctl_r.high) o_rd_data = hi_latch_r;
    else o_rd_data = total[31:0];
  end

  // free_cells is read in stf_csr; watermark writes clear
  logic unused_in;
  assign unused_in = ^{i_req.strb, fcm_evt_r.free_cells, fcm_evt_r.inj_done, i_mcr_evt.copy,
                       rd_ctl_r.wable};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if (CNT_W > 16 || CELL_W > ERR_CELL_W ||
      NODE_W > ECC_ADDR_W || NUM_QUEUES > 256) begin : g_width_check
    $error("stf_csr_stats: a field of the register map is narrower than its source");
  end

`ifndef SYNTHESIS
  // Lane event never dropped: one egress event per pipe a cycle, events in range
  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_lane_check
    a_tx_drain_exclusive :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(tx_r[p].valid && drain_r[p].valid));
    a_tx_queue_of_pipe :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) tx_r[p].valid |-> port_pipe(
        queue_port(tx_r[p].queue)
    ) == PIPE_W'(p));
    a_drain_queue_of_pipe :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_r[p].valid |-> port_pipe(
        queue_port(drain_r[p].queue)
    ) == PIPE_W'(p));
    a_fate_uc_queue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fate_r[p].valid && fate_r[p].q_known |-> int'(fate_r[p].queue) < NUM_UC_QUEUES);
  end
  for (genvar l = 0; l < 2; l++) begin : g_copy_check
    a_copy_mc_queue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      copy_r[l].valid |-> int'(copy_r[l].queue) >= NUM_UC_QUEUES);
  end
  a_events_after_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (|{fate_r[0].valid, fate_r[NUM_PIPES-1].valid, copy_r[0].valid, copy_r[1].valid,
       tx_r[0].valid, tx_r[NUM_PIPES-1].valid}) |-> o_clear_done);
  // One access in flight; the setup-phase registers hold until its end
  a_one_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req.setup |-> !op_pend_r && op_v_r == '0);
  a_op_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) op_issue |-> ##3 o_rd_done);
  // A queue counter's lanes take their slot in the same cycle (a one-cycle snapshot)
  a_q_lanes_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (|{fq_op, cq_op, eq_op}) |-> op_issue && $onehot(
      eq_op
  ) && (&fq_op || cq_op));
  a_high_from_latch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_done && rd_ctl_r.high && !op_write_r && clear_done_r |-> o_rd_data == hi_latch_r);
  // Accesses that do not wait never start an operation
  a_wait_starts_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req.setup && !o_wait |=> !op_pend_r);
  // The carry-save sum equals the plain sum
  a_total_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_done |-> total == opnd_r[0] + opnd_r[1] + opnd_r[2]);
`endif

endmodule
