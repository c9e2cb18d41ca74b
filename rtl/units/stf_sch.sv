// Egress scheduler, one per pipe: per port strict priority over DWRR with byte
// deficits, pause mask by the head's TC, port calendar with credit checks, and the
// PFC watchdog's storm picker and drain grants.

module stf_sch
  import stf_pkg::*;
#(
    parameter int PIPE = 0
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    // Configuration of this pipe's ports and queues (cfg_t fields, sliced in stf_top);
    // PORT_EN as it stands in the next cycle (stf_csr), registered here
    input  logic     [PORTS_PER_PIPE-1:0]                                 i_port_en_nxt,
    input  logic     [PORTS_PER_PIPE-1:0][QUEUES_PER_PORT_ALL-1:0]              i_sp,
    input  logic     [PORTS_PER_PIPE-1:0][QUEUES_PER_PORT_ALL-1:0][QUANT_W-1:0] i_quantum,
    input  logic     [     CAL_SLOTS-1:0][PPORT_W-1:0]                    i_cal,
    input  logic     [PORTS_PER_PIPE-1:0][CREDIT_W-1:0]                   i_credit_init,
    // Cached queue heads (stf_qm) of this pipe's queues: queue k of local port p (unicast
    // 0 ... QPP - 1, then multicast), only the head fields read here
    input  logic     [PORTS_PER_PIPE-1:0][QUEUES_PER_PORT_ALL-1:0] i_q_ready,
    input  logic     [PORTS_PER_PIPE-1:0][QUEUES_PER_PORT_ALL-1:0] i_q_nonempty,
    input  len_t     [PORTS_PER_PIPE-1:0][QUEUES_PER_PORT_ALL-1:0] i_q_len,
    input  tc_t      [PORTS_PER_PIPE-1:0][QUEUES_PER_PORT_ALL-1:0] i_q_tc,
    output logic                                      o_deq_valid,
    output queue_t                                    o_deq_queue,
    // Received pause state and credit returns of this pipe's ports
    input  logic     [PORTS_PER_PIPE-1:0][NUM_TC-1:0] i_pause,
    input  logic     [PORTS_PER_PIPE-1:0]             i_credit,
    // stf_rd: port state and grants
    input  logic     [PORTS_PER_PIPE-1:0]             i_rd_need_job,
    input  logic     [PORTS_PER_PIPE-1:0]             i_rd_can_issue,
    input  logic     [PORTS_PER_PIPE-1:0][BANK_W-1:0] i_rd_bank,
    input  logic     [PORTS_PER_PIPE-1:0]             i_rd_drain,
    // The port's next read ends a frame cut by a disable: it may take the kept credit
    input  logic     [PORTS_PER_PIPE-1:0]             i_rd_stop,
    input  logic     [           ROB_W:0]             i_rob_free,
    input  logic     [     NUM_BANKS-1:0][ RQC_W-1:0] i_rq_used,
    output logic                                      o_grant_valid,
    output pport_t                                    o_grant_port,
    output logic                                      o_job_drain,
    // PFC watchdog: stormed queues (this pipe's unicast queues) leave the normal choice
    // and go to the drain context
    input  logic     [PORTS_PER_PIPE-1:0][QUEUES_PER_PORT-1:0] i_storm,
    input  logic                                      i_wd_need_job,
    input  logic                                      i_wd_can_issue,
    input  logic     [        BANK_W-1:0]             i_wd_bank,
    output logic                                      o_job_wd,
    output logic                                      o_wd_grant,
    output sch_evt_t                                  o_evt,
    // Register window (interface specification, "Register map")
    input  csr_req_t                                  i_csr_req,
    output csr_rsp_t                                  o_csr_rsp
);

  localparam int QA = QUEUES_PER_PORT_ALL;
  localparam int QSEL_MAX = QA - 1;
  localparam int DEF_W = QUANT_W + 1;  // deficit < head length + quantum
  localparam int HOLD_CYCLES = 2;  // stf_qm loads the next head after a dequeue
  localparam int HOLD_W = $clog2(HOLD_CYCLES + 1);
  localparam int SLOT_W = $clog2(CAL_SLOTS);
  localparam int ROOM_W = RQC_W + 1;

  typedef logic [QSEL_W-1:0] qsel_t;
  typedef logic [DEF_W-1:0] deficit_t;
  typedef logic [CREDIT_W-1:0] credit_t;

  function automatic port_t global_port(input int p);
    return port_t'(PIPE * PORTS_PER_PIPE + p);
  endfunction

  // Queue k of port p: unicast queues first, then the multicast queues
  function automatic queue_t port_queue(input int p, input int k);
    if (k < QUEUES_PER_PORT) begin
      return uc_queue(global_port(p), QPP_W'(k));
    end
    return mc_queue(global_port(p), 1'(k - QUEUES_PER_PORT));
  endfunction

  function automatic qsel_t qsel_inc(input qsel_t k);
    return (k == qsel_t'(QSEL_MAX)) ? '0 : k + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Per-port choice: SP (highest index) over DWRR. DWRR evaluates one queue a cycle, the
  // one at the port's pointer: its deficit is read from the port's table at the pointer.
  // ---------------------------------------------------------------------------
  logic     [PORTS_PER_PIPE-1:0][NUM_TC-1:0] pause_r;
  deficit_t [PORTS_PER_PIPE-1:0][    QA-1:0] def_tab;  // deficit table, one per port
  qsel_t    [PORTS_PER_PIPE-1:0]             dw_ptr_r;
  qsel_t    [PORTS_PER_PIPE-1:0]             dw_ptr_nxt;
  logic     [PORTS_PER_PIPE-1:0][HOLD_W-1:0] hold_r;
  logic     [PORTS_PER_PIPE-1:0][HOLD_W-1:0] hold_nxt;
  logic     [PORTS_PER_PIPE-1:0]             choice_valid_r;
  logic     [PORTS_PER_PIPE-1:0]             choice_valid_nxt;
  qsel_t    [PORTS_PER_PIPE-1:0]             choice_k_r;
  qsel_t    [PORTS_PER_PIPE-1:0]             choice_k_nxt;
  logic     [PORTS_PER_PIPE-1:0]             choice_dwrr_r;
  logic     [PORTS_PER_PIPE-1:0]             choice_dwrr_nxt;
  len_t     [PORTS_PER_PIPE-1:0]             choice_len_r;
  len_t     [PORTS_PER_PIPE-1:0]             choice_len_nxt;
  logic     [PORTS_PER_PIPE-1:0]             choice_drain_r;  // chosen with the port disabled

  logic     [PORTS_PER_PIPE-1:0][    QA-1:0] q_elig;
  logic     [PORTS_PER_PIPE-1:0][    QA-1:0] q_sp;
  logic     [PORTS_PER_PIPE-1:0][    QA-1:0] q_storm;  // unicast queue in storm
  logic     [PORTS_PER_PIPE-1:0]             port_en_r;  // PORT_EN now, from a flop
  logic     [PORTS_PER_PIPE-1:0][    QA-1:0] shp_conform;  // queue and port buckets, registered
  logic     [PORTS_PER_PIPE-1:0][    QA-1:0] shp_ok;
  logic     [PORTS_PER_PIPE-1:0]             deq_port;  // one-hot, this cycle
  logic     [PORTS_PER_PIPE-1:0]             active;
  // Deficit table lanes: one read at the pointer, one write a cycle
  deficit_t [PORTS_PER_PIPE-1:0]             def_rd;
  logic     [PORTS_PER_PIPE-1:0]             def_we;
  qsel_t    [PORTS_PER_PIPE-1:0]             def_widx;
  deficit_t [PORTS_PER_PIPE-1:0]             def_wdata;

  // The port enables from a flop: the dequeue and the choice see no port input late
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_en_r <= '1;
    end else begin
      port_en_r <= i_port_en_nxt;
    end
  end

  always_comb begin
    for (int p = 0; p < PORTS_PER_PIPE; p++) begin
      for (int k = 0; k < QA; k++) begin
        q_sp[p][k] = i_sp[p][k];
        q_storm[p][k] = (k < QUEUES_PER_PORT) && i_storm[p][k%QUEUES_PER_PORT];
        // A disabled port drains its queues whatever their pause state and shapers; a
        // stormed queue drains through the watchdog drain context only
        shp_ok[p][k] = shp_conform[p][k] || !port_en_r[p];
        q_elig[p][k] = i_q_ready[p][k] && !q_storm[p][k] &&
            !(pause_r[p][i_q_tc[p][k]] && port_en_r[p]) && shp_ok[p][k];
      end
    end
  end

  always_comb begin
    logic [QA-1:0] sp_mask;
    logic [QA-1:0] sp_load;
    logic [QA-1:0] rr_mask;
    logic [QA-1:0] dw_upper;
    logic [QA-1:0] dw_pick;
    logic [QA-1:0] sp_top;  // one-hot: the highest SP candidate
    logic sp_above;
    len_t sp_len;
    logic sp_any;
    logic sp_hold;  // the highest SP candidate is loading its head
    logic dw_any;
    logic at_ptr;  // the pointer's queue is in the round
    logic here;  // ... and its head is known
    logic fits;
    logic visit;
    qsel_t sp_k;
    qsel_t dw_k;
    qsel_t ptr;
    deficit_t quantum;
    for (int p = 0; p < PORTS_PER_PIPE; p++) begin
      ptr = dw_ptr_r[p];
      active[p] = !deq_port[p] && (hold_r[p] == '0);
      sp_mask = q_elig[p] & q_sp[p];
      // An SP queue loading its next head (stf_qm drops ready for a few cycles after a
      // dequeue) still has frames: it holds the port's choice until its head is known,
      // or a lower SP queue or DWRR would send ahead of it
      sp_load = q_sp[p] & ~q_storm[p] & i_q_nonempty[p] & ~i_q_ready[p] & shp_ok[p];
      // The round takes part of every DWRR queue that has frames: one that is loading
      // its next head (stf_qm drops ready for a few cycles after a dequeue) holds the
      // pointer instead of being skipped, or each visit would send one frame.
      // A queue its shapers hold back is not in the round: it earns no quantum.
      rr_mask = ~q_sp[p] & ~q_storm[p] &
          (q_elig[p] | (i_q_nonempty[p] & ~i_q_ready[p] & shp_ok[p]));
      sp_any = |(sp_mask | sp_load);
      dw_any = |rr_mask;
      sp_k = '0;
      sp_hold = 1'b0;
      for (int k = 0; k < QA; k++) begin
        if (sp_mask[k] || sp_load[k]) begin
          sp_k = qsel_t'(k);
          sp_hold = sp_load[k];
        end
      end
      // Its head length as an AND-OR on the one-hot, not a mux on the encoded index
      sp_above = 1'b0;
      for (int k = QA - 1; k >= 0; k--) begin
        sp_top[k] = (sp_mask[k] || sp_load[k]) && !sp_above;
        sp_above  = sp_above || sp_mask[k] || sp_load[k];
      end
      sp_len = '0;
      for (int k = 0; k < QA; k++) sp_len = sp_len | (sp_top[k] ? i_q_len[p][k] : '0);
      // Where the pointer goes when its queue leaves the round: the first queue in the
      // round above it, else the lowest
      for (int k = 0; k < QA; k++) begin
        dw_upper[k] = rr_mask[k] && (qsel_t'(k) > ptr);
      end
      dw_pick = (|dw_upper) ? dw_upper : rr_mask;
      dw_k = '0;
      for (int k = QA - 1; k >= 0; k--) begin
        if (dw_pick[k]) dw_k = qsel_t'(k);
      end
      // Only the pointer's queue meets its deficit: one read, one compare, one add
      def_rd[p] = def_tab[p][ptr];
      quantum = deficit_t'(i_quantum[p][0]);
      for (int k = 1; k < QA; k++) begin
        if (ptr == qsel_t'(k)) quantum = deficit_t'(i_quantum[p][k]);
      end
      at_ptr = rr_mask[ptr];
      here = at_ptr && q_elig[p][ptr] && !q_sp[p][ptr];
      fits = deficit_t'(i_q_len[p][ptr]) <= def_rd[p];
      // A DWRR visit whose head does not fit adds the quantum and moves on
      visit = active[p] && !sp_any && here && !fits;

      choice_valid_nxt[p] = active[p] && (sp_any ? !sp_hold : (here && fits));
      choice_k_nxt[p] = sp_any ? sp_k : ptr;
      choice_dwrr_nxt[p] = !sp_any;
      choice_len_nxt[p] = sp_any ? sp_len : i_q_len[p][ptr];

      dw_ptr_nxt[p] = ptr;
      if (visit) begin
        dw_ptr_nxt[p] = qsel_inc(ptr);
      end else if (active[p] && !sp_any && dw_any && !at_ptr) begin
        dw_ptr_nxt[p] = dw_k;
      end

      // A DWRR dequeue is of the pointer's queue (the pointer stays on a choice), so the
      // read at the pointer serves its charge. A visit needs the port active, which it is
      // not in its dequeue cycle: one write a cycle.
      // The deficit is kept while the queue is not ready: stf_qm drops ready for a few
      // cycles after every dequeue while it loads the next head, so ready low does not
      // mean empty. A visit adds a quantum only when the head does not fit, so the kept
      // credit stays below one quantum plus one frame.
      def_we[p] = (deq_port[p] && choice_dwrr_r[p]) || visit;
      def_widx[p] = ptr;
      def_wdata[p] = deq_port[p] ? def_rd[p] - deficit_t'(choice_len_r[p]) : def_rd[p] + quantum;

      if (deq_port[p]) begin
        hold_nxt[p] = HOLD_W'(HOLD_CYCLES);
      end else if (hold_r[p] != '0) begin
        hold_nxt[p] = hold_r[p] - 1'b1;
      end else begin
        hold_nxt[p] = '0;
      end
    end
  end

  // Deficit tables: QA entries a port (under 4,096 bits in every build), one read port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      def_tab <= '0;
    end else begin
      for (int p = 0; p < PORTS_PER_PIPE; p++) begin
        if (def_we[p]) def_tab[p][def_widx[p]] <= def_wdata[p];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Dequeue: one port a cycle, round robin among ports that need a frame
  // ---------------------------------------------------------------------------
  logic   [PORTS_PER_PIPE-1:0] deq_req;
  pport_t                      deq_idx;
  logic                        deq_any;
  logic                        job_drain_r;

  always_comb begin
    for (int p = 0; p < PORTS_PER_PIPE; p++) begin
      // A choice made before a port-enable change waits for one made after it
      // A choice made before its queue entered storm is dropped
      deq_req[p] = i_rd_need_job[p] && choice_valid_r[p] && (hold_r[p] == '0) &&
          (choice_drain_r[p] == !port_en_r[p]) && !q_storm[p][choice_k_r[p]];
    end
  end

  stf_rr_arb #(
      .N(PORTS_PER_PIPE)
  ) u_deq_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (deq_req),
      .i_advance  (1'b1),
      .o_gnt      (deq_port),
      .o_gnt_idx  (deq_idx),
      .o_gnt_valid(deq_any)
  );

  // ---------------------------------------------------------------------------
  // Storm picker: round robin over this pipe's stormed queues with a head, picked a
  // cycle ahead; dequeued in a cycle without a normal dequeue when the drain context
  // needs a frame
  // ---------------------------------------------------------------------------
  localparam int WDQ = PORTS_PER_PIPE * QUEUES_PER_PORT;  // unicast queues of the pipe
  localparam int WDQ_W = $clog2(WDQ);
  localparam int WDQ_BASE = PIPE * WDQ;

  logic   [  WDQ-1:0] wd_cand;
  logic   [  WDQ-1:0] wd_upper;
  logic   [  WDQ-1:0] wd_pick;
  logic   [WDQ_W-1:0] wd_pick_idx;
  logic   [WDQ_W-1:0] wd_ptr_r;
  logic               wd_pick_valid_r;
  logic   [WDQ_W-1:0] wd_pick_idx_r;
  logic               wd_hold_r;  // job of last cycle's dequeue not yet in the context
  logic               job_wd_r;
  logic               wd_deq;
  queue_t             wd_queue;
  logic   [  WDQ-1:0] wd_storm;  // unicast queue j = local port x QPP + k of this pipe
  logic   [  WDQ-1:0] wd_ready;

  always_comb begin
    for (int j = 0; j < WDQ; j++) begin
      wd_storm[j] = i_storm[j/QUEUES_PER_PORT][j%QUEUES_PER_PORT];
      wd_ready[j] = i_q_ready[j/QUEUES_PER_PORT][j%QUEUES_PER_PORT];
      wd_cand[j]  = wd_storm[j] && wd_ready[j];
      wd_upper[j] = wd_cand[j] && (WDQ_W'(j) >= wd_ptr_r);
    end
    wd_pick = (|wd_upper) ? wd_upper : wd_cand;
    wd_pick_idx = '0;
    for (int j = WDQ - 1; j >= 0; j--) begin
      if (wd_pick[j]) wd_pick_idx = WDQ_W'(j);
    end
    wd_queue = queue_t'(WDQ_BASE) + queue_t'(wd_pick_idx_r);
    // The pick is a cycle old: the queue must still be stormed and ready
    wd_deq = wd_pick_valid_r && i_wd_need_job && !wd_hold_r && !deq_any &&
        wd_storm[wd_pick_idx_r] && wd_ready[wd_pick_idx_r];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wd_ptr_r <= '0;
      wd_pick_valid_r <= 1'b0;
      wd_pick_idx_r <= '0;
      wd_hold_r <= 1'b0;
      job_wd_r <= 1'b0;
    end else begin
      if (wd_deq) wd_ptr_r <= wd_pick_idx_r + 1'b1;  // wraps: WDQ is a power of two
      // Not over a dequeue: the queue's ready may still show the old head
      wd_pick_valid_r <= (|wd_cand) && !wd_deq;
      wd_pick_idx_r <= wd_pick_idx;
      wd_hold_r <= wd_deq;
      job_wd_r <= wd_deq;
    end
  end

  // The granted port is one-hot: its chosen queue (from registers) is ORed in, so the
  // grant sees one AND-OR level, not a chain over every queue of the pipe
  queue_t [PORTS_PER_PIPE-1:0] choice_queue;

  always_comb begin
    o_deq_valid = deq_any || wd_deq;
    o_deq_queue = deq_any ? '0 : wd_queue;
    for (int p = 0; p < PORTS_PER_PIPE; p++) begin
      choice_queue[p] = '0;
      for (int k = 0; k < QA; k++) begin
        if (choice_k_r[p] == qsel_t'(k)) choice_queue[p] = port_queue(p, k);
      end
      if (deq_port[p]) o_deq_queue = o_deq_queue | choice_queue[p];
    end
  end

  assign o_job_drain = job_drain_r;
  assign o_job_wd = job_wd_r;

  // Register window: the request registered on arrival, the shapers' answer registered
  csr_req_t csr_req_r;
  csr_rsp_t shp_csr_rsp;
  csr_rsp_t csr_rsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      csr_req_r <= '0;
      csr_rsp_r <= '0;
    end else begin
      csr_req_r <= i_csr_req;
      csr_rsp_r <= shp_csr_rsp;
    end
  end

  assign o_csr_rsp = csr_rsp_r;

  // Shapers: drain dequeues charge nothing
  stf_sch_shp #(
      .PIPE(PIPE)
  ) u_shp (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_deq_valid(deq_any && port_en_r[deq_idx]),
      .i_deq_port (deq_idx),
      .i_deq_sel  (choice_k_r[deq_idx]),
      .i_deq_len  (choice_len_r[deq_idx]),
      .o_conform  (shp_conform),
      .i_csr_req  (csr_req_r),
      .o_csr_rsp  (shp_csr_rsp)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pause_r <= '0;
      dw_ptr_r <= '0;
      hold_r <= '0;
      choice_valid_r <= '0;
      choice_k_r <= '0;
      choice_dwrr_r <= '0;
      choice_len_r <= '0;
      choice_drain_r <= '0;
      job_drain_r <= 1'b0;
    end else begin
      pause_r <= i_pause;
      dw_ptr_r <= dw_ptr_nxt;
      hold_r <= hold_nxt;
      choice_valid_r <= choice_valid_nxt;
      choice_k_r <= choice_k_nxt;
      choice_dwrr_r <= choice_dwrr_nxt;
      choice_len_r <= choice_len_nxt;
      choice_drain_r <= ~port_en_r;
      job_drain_r <= deq_any && !port_en_r[deq_idx];
    end
  end

  // ---------------------------------------------------------------------------
  // Calendar and grant
  // ---------------------------------------------------------------------------
  logic     [        SLOT_W-1:0] slot_r;
  logic     [        SLOT_W-1:0] slot_next;
  pport_t                        cal_next;
  logic     [PORTS_PER_PIPE-1:0] cal_upper_r;  // ports at or after this slot's port
  logic     [PORTS_PER_PIPE-1:0] cal_upper_nxt;
  logic     [     NUM_BANKS-1:0] bank_room;
  logic     [PORTS_PER_PIPE-1:0] grant_elig;
  logic     [PORTS_PER_PIPE-1:0] grant_upper;
  logic     [PORTS_PER_PIPE-1:0] grant_pick;
  logic     [PORTS_PER_PIPE-1:0] grant_onehot;
  logic                          rob_ok;
  logic                          grant_valid_r;
  logic     [        BANK_W-1:0] grant_bank_r;
  logic     [        BANK_W-1:0] grant_bank;
  credit_t  [PORTS_PER_PIPE-1:0] credit_used_r;
  credit_t  [PORTS_PER_PIPE-1:0] credit_used_nxt;
  logic     [PORTS_PER_PIPE-1:0] credit_ok_r;  // a credit left: used < CREDIT_INIT
  logic     [PORTS_PER_PIPE-1:0] credit_ok_nxt;
  // Two credits left: one is kept for the last sent beat of a frame cut by a disable
  logic     [PORTS_PER_PIPE-1:0] credit_two_r;
  logic     [PORTS_PER_PIPE-1:0] credit_two_nxt;
  logic     [PORTS_PER_PIPE-1:0] credit_take;
  logic     [PORTS_PER_PIPE-1:0] credit_ovf;
  sch_evt_t                      evt_r;

  // The next slot's port is looked up a cycle ahead, off the grant path
  assign slot_next = slot_r + 1'b1;
  assign cal_next = i_cal[slot_next];
  assign rob_ok = (i_rob_free != '0);

  always_comb begin
    for (int p = 0; p < PORTS_PER_PIPE; p++) begin
      cal_upper_nxt[p] = (pport_t'(p) >= cal_next);
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      // The read granted last cycle is on its way to the bank queue
      bank_room[b] = (ROOM_W'(i_rq_used[b]) +
                      ROOM_W'(grant_valid_r && (grant_bank_r == BANK_W'(b)))) <
                     ROOM_W'(RQ_PER_PIPE);
    end
    for (int p = 0; p < PORTS_PER_PIPE; p++) begin
      grant_elig[p] = i_rd_can_issue[p] && bank_room[i_rd_bank[p]] &&
          (i_rd_drain[p] || ((i_rd_stop[p] ? credit_ok_r[p] : credit_two_r[p]) && rob_ok));
    end
    // The slot's port if eligible, else the next eligible port after it
    grant_upper  = grant_elig & cal_upper_r;
    grant_pick   = (|grant_upper) ? grant_upper : grant_elig;
    grant_onehot = '0;
    for (int p = PORTS_PER_PIPE - 1; p >= 0; p--) begin
      if (grant_pick[p]) grant_onehot = PORTS_PER_PIPE'(1) << p;
    end
    o_grant_valid = |grant_elig;
    // Drain reads of the watchdog context take only cycles without a normal grant
    o_wd_grant = !(|grant_elig) && i_wd_can_issue && bank_room[i_wd_bank];
    o_grant_port = '0;
    grant_bank = '0;
    for (int p = 0; p < PORTS_PER_PIPE; p++) begin
      o_grant_port = o_grant_port | (grant_onehot[p] ? pport_t'(p) : '0);
      grant_bank   = grant_bank | (grant_onehot[p] ? i_rd_bank[p] : '0);
    end
  end

  // Credit counters: the sums and compares are formed from registers and the late
  // take/return only selects among them
  always_comb begin
    credit_t used_inc;
    credit_t used_dec;
    credit_t init;
    logic [CREDIT_W:0] used_r_p1;  // used + 1, compared for two credits left
    logic [CREDIT_W:0] used_inc_p1;
    for (int p = 0; p < PORTS_PER_PIPE; p++) begin
      init = i_credit_init[p];
      used_inc = credit_used_r[p] + 1'b1;
      used_dec = credit_used_r[p] - 1'b1;
      used_r_p1 = {1'b0, credit_used_r[p]} + 1'b1;
      used_inc_p1 = {1'b0, credit_used_r[p]} + (CREDIT_W + 1)'(2);
      credit_take[p] = grant_onehot[p] && !i_rd_drain[p];
      // A return with every credit home is an excess: dropped and counted
      credit_ovf[p] = i_credit[p] && (credit_used_r[p] == '0) && !credit_take[p];
      if (credit_take[p] && !i_credit[p]) begin
        credit_used_nxt[p] = used_inc;
        credit_ok_nxt[p]   = used_inc < init;
        credit_two_nxt[p]  = used_inc_p1 < {1'b0, init};
      end else if (!credit_take[p] && i_credit[p] && !credit_ovf[p]) begin
        credit_used_nxt[p] = used_dec;
        credit_ok_nxt[p]   = used_dec < init;
        credit_two_nxt[p]  = credit_used_r[p] < init;
      end else begin
        credit_used_nxt[p] = credit_used_r[p];
        credit_ok_nxt[p]   = credit_used_r[p] < init;
        credit_two_nxt[p]  = used_r_p1 < {1'b0, init};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
      cal_upper_r <= '1;
      grant_valid_r <= 1'b0;
      grant_bank_r <= '0;
      credit_used_r <= '0;
      credit_ok_r <= '0;
      credit_two_r <= '0;
      evt_r <= '0;
    end else begin
      slot_r <= slot_next;
      cal_upper_r <= cal_upper_nxt;
      grant_valid_r <= o_grant_valid || o_wd_grant;
      grant_bank_r <= o_grant_valid ? grant_bank : i_wd_bank;
      credit_used_r <= credit_used_nxt;
      credit_ok_r <= credit_ok_nxt;
      credit_two_r <= credit_two_nxt;
      evt_r <= '0;
      for (int p = 0; p < PORTS_PER_PIPE; p++) begin
        evt_r.credit_ovf[global_port(p)] <= credit_ovf[p];
      end
    end
  end

  assign o_evt = evt_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [PORTS_PER_PIPE-1:0][NUM_TC-1:0] pause_d1;
  logic [PORTS_PER_PIPE-1:0][NUM_TC-1:0] pause_d2;
  always_ff @(posedge i_clk) begin
    pause_d1 <= i_pause;
    pause_d2 <= pause_d1;
  end

  // o_deq_queue ORs the granted port's queue in
  a_deq_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(deq_port));
  a_deq_needed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    deq_any |-> i_rd_need_job[deq_idx] && i_q_ready[deq_idx][choice_k_r[deq_idx]]);
  a_deq_no_repeat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    deq_any |=> !deq_any || (deq_idx != $past(
      deq_idx
  )));
  // A TC paused for three cycles is never dequeued on an enabled port
  a_pause_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    deq_any && port_en_r[deq_idx] |->
      !(i_pause[deq_idx][i_q_tc[deq_idx][choice_k_r[deq_idx]]] &&
        pause_d1[deq_idx][i_q_tc[deq_idx][choice_k_r[deq_idx]]] &&
        pause_d2[deq_idx][i_q_tc[deq_idx][choice_k_r[deq_idx]]]));
  // Strict priority at the choice (the cycle before the dequeue): no SP queue of the port
  // above the dequeued one, and none at all for a DWRR dequeue, was eligible or loading
  // its next head, counting only queues not stormed and not held by their shapers
  logic [PORTS_PER_PIPE-1:0][QA-1:0] sp_above_d1;  // an SP queue above k was servable
  logic [PORTS_PER_PIPE-1:0]         sp_some_d1;
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PORTS_PER_PIPE; p++) begin
      logic [QA-1:0] servable;
      for (int j = 0; j < QA; j++) begin
        servable[j] = i_sp[p][j] && !((j < QUEUES_PER_PORT) && i_storm[p][j%QUEUES_PER_PORT]) &&
            (shp_conform[p][j] || !port_en_r[p]) &&
            ((i_q_ready[p][j] && !(pause_r[p][i_q_tc[p][j]] && port_en_r[p])) ||
             (i_q_nonempty[p][j] && !i_q_ready[p][j]));
      end
      sp_some_d1[p] <= |servable;
      for (int k = 0; k < QA; k++) begin
        sp_above_d1[p][k] <= |(servable >> (k + 1));
      end
    end
  end
  a_sp_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    deq_any |-> (choice_dwrr_r[deq_idx] ? !sp_some_d1[deq_idx] :
                                          !sp_above_d1[deq_idx][choice_k_r[deq_idx]]));
  // PFC watchdog: stormed queues leave only through the drain context, one job at a time,
  // in cycles without a normal dequeue; drain reads only in cycles without a normal grant
  a_storm_not_normal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    deq_any |-> !q_storm[deq_idx][choice_k_r[deq_idx]]);
  a_wd_deq_storm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wd_deq |-> !deq_any && wd_storm[wd_pick_idx_r] && wd_ready[wd_pick_idx_r] &&
      (port_pipe(
      queue_port(o_deq_queue)
  ) == PIPE_W'(PIPE)));
  a_wd_deq_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wd_deq |=> !wd_deq);
  a_wd_grant_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wd_grant |-> !o_grant_valid && i_wd_can_issue && bank_room[i_wd_bank]);
  a_wd_grant_no_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wd_grant |-> (credit_take == '0));
  // An enabled port dequeues only a queue whose buckets conformed at its choice (storm
  // picker dequeues are drains: no shapers)
  logic [PORTS_PER_PIPE-1:0][QA-1:0] shp_conform_d1;
  always_ff @(posedge i_clk) shp_conform_d1 <= shp_conform;
  a_deq_conform :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    deq_any && port_en_r[deq_idx] |-> shp_conform_d1[deq_idx][choice_k_r[deq_idx]]);
  // Storm picker dequeues are not DWRR, and deq_idx and the choice do not describe them
  a_deficit_covers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    deq_any && choice_dwrr_r[deq_idx] |->
      deficit_t'(choice_len_r[deq_idx]) <= def_tab[deq_idx][choice_k_r[deq_idx]]);
  // The charge lane reads the deficit at the pointer: a DWRR dequeue is of that queue
  a_deq_at_ptr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    deq_any && choice_dwrr_r[deq_idx] |-> choice_k_r[deq_idx] == dw_ptr_r[deq_idx]);
  a_grant_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_grant_valid |-> i_rd_can_issue[o_grant_port]);
  a_grant_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_grant_valid |-> bank_room[i_rd_bank[o_grant_port]]);
  a_grant_credit_rob :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_grant_valid && !i_rd_drain[o_grant_port] |->
      credit_ok_r[o_grant_port] && (i_rob_free != '0));
  // Only the read ending a cut frame may take the kept credit
  a_grant_kept_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_grant_valid && !i_rd_drain[o_grant_port] && !i_rd_stop[o_grant_port] |->
      credit_two_r[o_grant_port]);
  for (genvar p = 0; p < PORTS_PER_PIPE; p++) begin : g_credit_chk
    a_credit_no_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      credit_take[p] |-> credit_used_r[p] != '1);
    a_credit_nonneg :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      credit_take[p] |-> credit_used_r[p] < i_credit_init[p]);
  end
  // The chosen head's length is the one at the chosen queue
  for (genvar p = 0; p < PORTS_PER_PIPE; p++) begin : g_len_check
    a_choice_len :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      choice_len_nxt[p] == i_q_len[p][choice_k_nxt[p]]);
  end
  // Register window: the answer CSR_RSP_LAT cycles after the request
  a_csr_answer_lat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_csr_rsp.hit |-> $past(i_csr_req.setup, CSR_RSP_LAT));
`endif

endmodule
