// Property harness of stf_sch (pipe 0) for SymbiYosys and Verilator: a queue-head model
// of stf_qm, free stf_rd and watchdog inputs, and the pause-bound and progress checks.

module stf_sch_fv
  import stf_pkg::*;
#(
    // Queues of each port that receive frames (the first ones); fewer keep the progress
    // bound within a bounded run's reach
    parameter int ACTIVE_Q = QUEUES_PER_PORT_ALL,
    localparam int QA = QUEUES_PER_PORT_ALL,
    localparam int LEN_SPAN_W = 4,  // head lengths LEN_MIN .. LEN_MIN + 15
    localparam int QUANT_SPAN_W = 4  // quanta QUANT_MIN .. QUANT_MIN + 15
) (
    input  logic                                                             i_clk,
    input  logic                                                             i_rst_n,
    // Configuration, taken during reset
    input  logic [PORTS_PER_PIPE-1:0][             QA-1:0]                   i_sp,
    input  logic [PORTS_PER_PIPE-1:0][             QA-1:0][QUANT_SPAN_W-1:0] i_quant_sel,
    input  logic [     CAL_SLOTS-1:0][        PPORT_W-1:0]                   i_cal,
    input  logic [PORTS_PER_PIPE-1:0][       CREDIT_W-1:0]                   i_credit_init,
    // Port enables of the next cycle, free (stf_csr's o_port_en_nxt)
    input  logic [PORTS_PER_PIPE-1:0]                                        i_port_en_nxt,
    // Queue model: arrivals, the last frame leaving, head loads and the next head
    input  logic [PORTS_PER_PIPE-1:0][             QA-1:0]                   i_arrive,
    input  logic [PORTS_PER_PIPE-1:0][             QA-1:0]                   i_last,
    input  logic [PORTS_PER_PIPE-1:0][             QA-1:0]                   i_load,
    input  logic [PORTS_PER_PIPE-1:0][             QA-1:0][  LEN_SPAN_W-1:0] i_len_sel,
    input  tc_t  [PORTS_PER_PIPE-1:0][             QA-1:0]                   i_tc,
    input  logic [PORTS_PER_PIPE-1:0][         NUM_TC-1:0]                   i_pause,
    input  logic [PORTS_PER_PIPE-1:0][QUEUES_PER_PORT-1:0]                   i_storm,
    // stf_rd and the watchdog drain context, free
    input  logic [PORTS_PER_PIPE-1:0]                                        i_credit,
    input  logic [PORTS_PER_PIPE-1:0]                                        i_rd_need_job,
    input  logic [PORTS_PER_PIPE-1:0]                                        i_rd_can_issue,
    input  logic [PORTS_PER_PIPE-1:0][         BANK_W-1:0]                   i_rd_bank,
    input  logic [PORTS_PER_PIPE-1:0]                                        i_rd_drain,
    input  logic [PORTS_PER_PIPE-1:0]                                        i_rd_stop,
    input  logic [           ROB_W:0]                                        i_rob_free,
    input  logic [     NUM_BANKS-1:0][          RQC_W-1:0]                   i_rq_used,
    input  logic                                                             i_wd_need_job,
    input  logic                                                             i_wd_can_issue,
    input  logic [        BANK_W-1:0]                                        i_wd_bank,
    // For the simulation driver
    output logic [PORTS_PER_PIPE-1:0][             QA-1:0]                   o_nonempty
);

  localparam int LEN_MIN = MIN_FRAME_BYTES;
  localparam int LEN_MAX = LEN_MIN + 2 ** LEN_SPAN_W - 1;
  localparam int QUANT_MIN = LEN_MAX + 1;  // one visit makes any head fit
  localparam int QUANT_MAX = QUANT_MIN + 2 ** QUANT_SPAN_W - 1;
  // stf_qm holds ready low for at least LOAD_MIN cycles after a dequeue (HOLD_CYCLES of
  // stf_sch) and reloads the head within LOAD_MAX
  localparam int LOAD_MIN = 2;
  localparam int LOAD_MAX = 3;
  localparam int SINCE_W = $clog2(LOAD_MAX + 1);
  // Pause bound of the unit: a pause high since c - PAUSE_SCH_LAG stops every normal
  // dequeue of its TC in cycle c ("pause into the choice" of the interface's derivation)
  localparam int PAUSE_SCH_LAG = 2;
  // Progress bound, in cycles the port needs a job. A DWRR turn: a head still loading
  // (LOAD_MAX), at most FRAMES_TURN frames (the deficit is below QUANT_MAX + LEN_MAX),
  // each within FRAME_CYCLES (reload, choice, dequeue, a cycle lost to the other port),
  // then a visit and a pointer move. The waiting queue may find its deficit short: the
  // other queues' turns, its visit, their turns again, its frame.
  localparam int FRAMES_TURN = (QUANT_MAX + LEN_MAX - 1) / LEN_MIN;
  localparam int FRAME_CYCLES = LOAD_MAX + 3;
  localparam int TURN_CYCLES = LOAD_MAX + FRAMES_TURN * FRAME_CYCLES + 2;
  localparam int PROGRESS_BOUND = 2 * (ACTIVE_Q - 1) * TURN_CYCLES + 2 + FRAME_CYCLES;
  localparam int WAIT_W = $clog2(PROGRESS_BOUND + 2);

  // ---------------------------------------------------------------------------
  // Configuration, held from reset
  // ---------------------------------------------------------------------------
  logic [PORTS_PER_PIPE-1:0][QA-1:0] sp_r;
  logic [PORTS_PER_PIPE-1:0][QA-1:0][QUANT_W-1:0] quantum_r;
  logic [CAL_SLOTS-1:0][PPORT_W-1:0] cal_r;
  logic [PORTS_PER_PIPE-1:0][CREDIT_W-1:0] credit_init_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sp_r <= i_sp;
      cal_r <= i_cal;
      credit_init_r <= i_credit_init;
      for (int p = 0; p < PORTS_PER_PIPE; p++) begin
        for (int k = 0; k < QA; k++) begin
          quantum_r[p][k] <= QUANT_W'(QUANT_MIN) + QUANT_W'(i_quant_sel[p][k]);
        end
      end
    end
  end

  // The port enables in use, as stf_sch registers them
  logic [PORTS_PER_PIPE-1:0] port_en_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_en_r <= '1;
    end else begin
      port_en_r <= i_port_en_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  logic [PORTS_PER_PIPE-1:0][QA-1:0] q_ready;
  logic [PORTS_PER_PIPE-1:0][QA-1:0] q_nonempty;
  len_t [PORTS_PER_PIPE-1:0][QA-1:0] q_len;
  tc_t [PORTS_PER_PIPE-1:0][QA-1:0] q_tc;
  logic deq_valid;
  queue_t deq_queue;
  logic grant_valid;
  pport_t grant_port;
  logic job_drain;
  logic job_wd;
  logic wd_grant;
  sch_evt_t evt;
  csr_req_t csr_req;
  csr_rsp_t csr_rsp;

  assign csr_req = '0;  // shapers stay unlimited (reset rates)

  stf_sch #(
      .PIPE(0)
  ) u_sch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_port_en_nxt (i_port_en_nxt),
      .i_sp          (sp_r),
      .i_quantum     (quantum_r),
      .i_cal         (cal_r),
      .i_credit_init (credit_init_r),
      .i_q_ready     (q_ready),
      .i_q_nonempty  (q_nonempty),
      .i_q_len       (q_len),
      .i_q_tc        (q_tc),
      .o_deq_valid   (deq_valid),
      .o_deq_queue   (deq_queue),
      .i_pause       (i_pause),
      .i_credit      (i_credit),
      .i_rd_need_job (i_rd_need_job),
      .i_rd_can_issue(i_rd_can_issue),
      .i_rd_bank     (i_rd_bank),
      .i_rd_drain    (i_rd_drain),
      .i_rd_stop     (i_rd_stop),
      .i_rob_free    (i_rob_free),
      .i_rq_used     (i_rq_used),
      .o_grant_valid (grant_valid),
      .o_grant_port  (grant_port),
      .o_job_drain   (job_drain),
      .i_storm       (i_storm),
      .i_wd_need_job (i_wd_need_job),
      .i_wd_can_issue(i_wd_can_issue),
      .i_wd_bank     (i_wd_bank),
      .o_job_wd      (job_wd),
      .o_wd_grant    (wd_grant),
      .o_evt         (evt),
      .i_csr_req     (csr_req),
      .o_csr_rsp     (csr_rsp)
  );

  // ---------------------------------------------------------------------------
  // Queue heads as stf_qm shows them: a ready head keeps its length and TC until it is
  // dequeued; after a dequeue ready is low for LOAD_MIN to LOAD_MAX cycles while the next
  // head (its fields drawn at the dequeue) loads, or the queue is empty
  // ---------------------------------------------------------------------------
  // Queue k of local port p (pipe 0): unicast queues first, then multicast
  function automatic queue_t queue_id(input int p, input int k);
    if (k < QUEUES_PER_PORT) return queue_t'(p * QUEUES_PER_PORT + k);
    return queue_t'(NUM_UC_QUEUES + p * MC_QUEUES_PER_PORT + k - QUEUES_PER_PORT);
  endfunction

  logic [PORTS_PER_PIPE-1:0][QA-1:0] nonempty_r;
  logic [PORTS_PER_PIPE-1:0][QA-1:0] ready_r;
  len_t [PORTS_PER_PIPE-1:0][QA-1:0] len_r;
  tc_t [PORTS_PER_PIPE-1:0][QA-1:0] tc_r;
  logic [PORTS_PER_PIPE-1:0][QA-1:0][SINCE_W-1:0] since_r;  // cycles without ready
  logic [PORTS_PER_PIPE-1:0][QA-1:0] deq_hit;
  logic deq_known;

  always_comb begin
    deq_known = 1'b0;
    for (int p = 0; p < PORTS_PER_PIPE; p++) begin
      for (int k = 0; k < QA; k++) begin
        deq_hit[p][k] = deq_valid && (deq_queue == queue_id(p, k));
        deq_known = deq_known || deq_hit[p][k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nonempty_r <= '0;
      ready_r <= '0;
      len_r <= '0;
      tc_r <= '0;
      since_r <= '0;
    end else begin
      for (int p = 0; p < PORTS_PER_PIPE; p++) begin
        for (int k = 0; k < QA; k++) begin
          if (deq_hit[p][k]) begin
            nonempty_r[p][k] <= !i_last[p][k] || i_arrive[p][k];
            ready_r[p][k] <= 1'b0;
            since_r[p][k] <= '0;
            len_r[p][k] <= len_t'(LEN_MIN) + len_t'(i_len_sel[p][k]);
            tc_r[p][k] <= i_tc[p][k];
          end else if (!nonempty_r[p][k]) begin
            // An arrival into an empty queue is its head at once or within LOAD_MAX
            nonempty_r[p][k] <= i_arrive[p][k] && (k < ACTIVE_Q);
            ready_r[p][k] <= i_arrive[p][k] && (k < ACTIVE_Q) && i_load[p][k];
            since_r[p][k] <= SINCE_W'(LOAD_MIN);
            len_r[p][k] <= len_t'(LEN_MIN) + len_t'(i_len_sel[p][k]);
            tc_r[p][k] <= i_tc[p][k];
          end else if (!ready_r[p][k]) begin
            // since_r + 1: cycles with ready low, this one included
            if ((int'(since_r[p][k]) + 1 >= LOAD_MIN) &&
                (i_load[p][k] || (int'(since_r[p][k]) + 1 >= LOAD_MAX))) begin
              ready_r[p][k] <= 1'b1;
            end
            if (int'(since_r[p][k]) < LOAD_MAX) since_r[p][k] <= since_r[p][k] + 1'b1;
          end
        end
      end
    end
  end

  assign q_ready = ready_r;
  assign q_nonempty = nonempty_r;
  assign q_len = len_r;
  assign q_tc = tc_r;
  assign o_nonempty = nonempty_r;

  // ---------------------------------------------------------------------------
  // Pause bound: a normal dequeue (enabled port, not the watchdog's drain; told apart a
  // cycle later by o_job_drain and o_job_wd) of a head whose TC has been paused since
  // PAUSE_SCH_LAG cycles before
  // ---------------------------------------------------------------------------
  logic [PAUSE_SCH_LAG-1:0][PORTS_PER_PIPE-1:0][NUM_TC-1:0] pause_hist_r;
  logic deq_paused;
  logic deq_paused_r;
  logic deq_valid_r;
  logic deq_known_r;
  logic deq_ready_r;

  always_comb begin
    deq_paused = 1'b0;
    for (int p = 0; p < PORTS_PER_PIPE; p++) begin
      for (int k = 0; k < QA; k++) begin
        logic held;
        held = i_pause[p][tc_r[p][k]];
        for (int d = 0; d < PAUSE_SCH_LAG; d++) held = held && pause_hist_r[d][p][tc_r[p][k]];
        if (deq_hit[p][k] && held) deq_paused = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pause_hist_r <= '0;
      deq_paused_r <= 1'b0;
      deq_valid_r  <= 1'b0;
      deq_known_r  <= 1'b0;
      deq_ready_r  <= 1'b0;
    end else begin
      pause_hist_r[0] <= i_pause;
      for (int d = 1; d < PAUSE_SCH_LAG; d++) pause_hist_r[d] <= pause_hist_r[d-1];
      deq_paused_r <= deq_paused;
      deq_valid_r  <= deq_valid;
      deq_known_r  <= deq_known;
      deq_ready_r  <= (deq_hit & ready_r) != '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Progress: a queue waits while its port is enabled, it has frames, its head's TC is
  // not paused, it is not stormed and no other SP queue of the port has frames (SP may
  // starve it by design); the wait counts the cycles stf_rd needs a job for the port
  // and ends with the queue's dequeue
  // ---------------------------------------------------------------------------
  logic [PORTS_PER_PIPE-1:0][QA-1:0] servable;
  logic [PORTS_PER_PIPE-1:0][QA-1:0][WAIT_W-1:0] wait_r;
  logic wait_over;
  logic wait_long;

  always_comb begin
    wait_over = 1'b0;
    wait_long = 1'b0;
    for (int p = 0; p < PORTS_PER_PIPE; p++) begin
      for (int k = 0; k < QA; k++) begin
        logic sp_other;
        logic stormed;
        sp_other = 1'b0;
        for (int j = 0; j < QA; j++) begin
          if ((j != k) && sp_r[p][j] && nonempty_r[p][j]) sp_other = 1'b1;
        end
        stormed = (k < QUEUES_PER_PORT) && i_storm[p][k%QUEUES_PER_PORT];
        // Not paused in this cycle or the last: the choice sees the pause a cycle late
        servable[p][k] = port_en_r[p] && nonempty_r[p][k] && !i_pause[p][tc_r[p][k]] &&
            !pause_hist_r[0][p][tc_r[p][k]] && !stormed && !sp_other;
        if (int'(wait_r[p][k]) > PROGRESS_BOUND) wait_over = 1'b1;
        if (int'(wait_r[p][k]) >= PROGRESS_BOUND / 2) wait_long = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else begin
      for (int p = 0; p < PORTS_PER_PIPE; p++) begin
        for (int k = 0; k < QA; k++) begin
          if (deq_hit[p][k] || !servable[p][k]) wait_r[p][k] <= '0;
          else if (i_rd_need_job[p] && (int'(wait_r[p][k]) <= PROGRESS_BOUND)) begin
            wait_r[p][k] <= wait_r[p][k] + 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // No normal dequeue of a TC paused since PAUSE_SCH_LAG cycles before
  p_sch_pause_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(deq_paused_r && !job_wd && !job_drain));
  // Every dequeue is of a ready queue of this pipe's ports
  p_sch_deq_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !deq_valid_r || (deq_known_r && deq_ready_r));
  // A servable backlogged queue is dequeued within PROGRESS_BOUND cycles
  p_sch_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !wait_over);

  // Reachability: a paused head held back, and a queue that waits half the bound
  c_sch_pause_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    q_ready[0][0] && i_pause[0][tc_r[0][0]] && pause_hist_r[PAUSE_SCH_LAG-1][0][tc_r[0][0]] &&
        i_rd_need_job[0] && port_en_r[0] && !sp_r[0][0]);
  c_sch_wait_long :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wait_long);

`ifdef FORMAL
  // Reset in the first cycle; free afterwards (reset under traffic)
  logic fv_first_r = 1'b1;
  always_ff @(posedge i_clk) fv_first_r <= 1'b0;
  m_reset_first :
  assume property (@(posedge i_clk) !fv_first_r || !i_rst_n);
`endif

  logic unused;
  assign unused = ^{grant_valid, grant_port, wd_grant, evt, csr_rsp};

endmodule
