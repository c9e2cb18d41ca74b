// Queued cells of each queue, for its cut: lossy cells, MIN cells and lossless cells,
// updated the cycle after the events, one update block per event lane.

module stf_qm_cnt
  import stf_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // Enqueues (unicast 0, 1, copies 0, 1) and jobs of the cycle before
    input  qm_cnt_ev_t [QM_ENQ_SRC-1:0] i_enq,
    input  qm_cnt_ev_t [ NUM_PIPES-1:0] i_job,
    // Cut taking effect this cycle: the queue's counts after this cycle's update,
    // cleared in the next one (its enqueues of this cycle stay)
    input  logic                        i_cut_now,
    input  queue_t                      i_cut_queue,
    output cnt_t                        o_cut_lossy,
    output cnt_t                        o_cut_min,
    output cnt_t                        o_cut_cells
);

  localparam int LANES = QM_ENQ_SRC + NUM_PIPES;  // E0, E1, C0, C1, J0, J1
  localparam int DELTA_W = CCNT_W + 3;  // signed sum over the lanes of one queue
  localparam int SUM_W = CNT_W + 1;  // one extra bit to catch an underflow
  localparam int UCQ_LOW_W = UCQ_W - PIPE_W;  // unicast queue within its egress pipe
  localparam int MCQ_LOW_W = MCQ_W - PIPE_W;

  typedef logic [UCQ_W-1:0] ucq_t;
  typedef logic [MCQ_W-1:0] mcq_t;
  typedef logic signed [DELTA_W-1:0] delta_t;

  function automatic logic lane_is_job(input int l);
    return l >= QM_ENQ_SRC;
  endfunction

  function automatic logic lane_is_cpy(input int l);
    return (l >= NUM_PIPES) && (l < QM_ENQ_SRC);
  endfunction

  // Unicast enqueues never meet copies; the jobs of two pipes never meet (a pipe owns
  // its ports' queues)
  function automatic logic lanes_may_meet(input int a, input int b);
    if (lane_is_job(a) && lane_is_job(b)) return a == b;
    if (!lane_is_job(a) && !lane_is_job(b)) return lane_is_cpy(a) == lane_is_cpy(b);
    return 1'b1;
  endfunction

  function automatic mcq_t mc_index(input queue_t queue);
    return mcq_t'(queue - queue_t'(NUM_UC_QUEUES));
  endfunction

  function automatic logic [SUM_W-1:0] delta_ext(input delta_t delta);
    return {{(SUM_W - DELTA_W) {delta[DELTA_W-1]}}, delta};
  endfunction

  function automatic logic [PIPE_W-1:0] queue_pipe(input queue_t queue);
    return port_pipe(queue_port(queue));
  endfunction

  cnt_t [NUM_UC_QUEUES-1:0] lossy_uc_r;
  cnt_t [NUM_MC_QUEUES-1:0] lossy_mc_r;
  cnt_t [NUM_UC_QUEUES-1:0] min_r;
  cnt_t [NUM_UC_QUEUES-1:0] ll_r;
  cnt_t [NUM_UC_QUEUES-1:0] lossy_uc_nxt;
  cnt_t [NUM_MC_QUEUES-1:0] lossy_mc_nxt;
  cnt_t [NUM_UC_QUEUES-1:0] min_nxt;
  cnt_t [NUM_UC_QUEUES-1:0] ll_nxt;

  // The cut of the cycle before clears its queue in this cycle's update
  logic                     zero_valid_r;
  queue_t                   zero_queue_r;

  // ---------------------------------------------------------------------------
  // Lanes and their own deltas (jobs subtract)
  // ---------------------------------------------------------------------------
  qm_cnt_ev_t [LANES-1:0] ev;
  logic       [LANES-1:0] ev_uc;
  delta_t     [LANES-1:0] d_lossy;
  delta_t     [LANES-1:0] d_min;
  delta_t     [LANES-1:0] d_ll;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      delta_t cells;
      delta_t cnt_a;
      ev[l] = lane_is_job(l) ? i_job[l-QM_ENQ_SRC] : i_enq[l];
      ev_uc[l] = int'(ev[l].queue) < NUM_UC_QUEUES;
      cells = delta_t'(ev[l].cells);
      cnt_a = delta_t'(ev[l].cnt_a);
      if (lane_is_job(l)) begin
        cells = -cells;
        cnt_a = -cnt_a;
      end
      d_lossy[l] = (ev[l].valid && !ev[l].lossless) ? cells : '0;
      d_min[l] = (ev[l].valid && !ev[l].lossless && ev_uc[l]) ? cnt_a : '0;
      d_ll[l] = (ev[l].valid && ev[l].lossless && ev_uc[l]) ? cells : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Per lane: its queue's counts, plus every lane's delta on the same queue
  // ---------------------------------------------------------------------------
  logic [LANES-1:0][SUM_W-1:0] res_lossy;
  logic [LANES-1:0][SUM_W-1:0] res_min;
  logic [LANES-1:0][SUM_W-1:0] res_ll;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      ucq_t   uidx;
      mcq_t   midx;
      cnt_t   base_lossy;
      cnt_t   base_min;
      cnt_t   base_ll;
      delta_t m_lossy;
      delta_t m_min;
      delta_t m_ll;
      uidx = ucq_t'(ev[l].queue);
      midx = mc_index(ev[l].queue);
      // A job lane reads only its own pipe's queues
      if (lane_is_job(l)) begin
        uidx = ucq_t'({PIPE_W'(l - QM_ENQ_SRC), uidx[UCQ_LOW_W-1:0]});
        midx = mcq_t'({PIPE_W'(l - QM_ENQ_SRC), midx[MCQ_LOW_W-1:0]});
      end
      base_min = min_r[uidx];
      base_ll  = ll_r[uidx];
      if (lane_is_cpy(l)) base_lossy = lossy_mc_r[midx];
      else if (!lane_is_job(l)) base_lossy = lossy_uc_r[uidx];
      else base_lossy = ev_uc[l] ? lossy_uc_r[uidx] : lossy_mc_r[midx];
      if (zero_valid_r && (zero_queue_r == ev[l].queue)) begin
        base_lossy = '0;
        base_min   = '0;
        base_ll    = '0;
      end
      m_lossy = '0;
      m_min   = '0;
      m_ll    = '0;
      for (int j = 0; j < LANES; j++) begin
        if (lanes_may_meet(l, j) && (ev[j].queue == ev[l].queue)) begin
          m_lossy = m_lossy + d_lossy[j];
          m_min   = m_min + d_min[j];
          m_ll    = m_ll + d_ll[j];
        end
      end
      res_lossy[l] = SUM_W'(base_lossy) + delta_ext(m_lossy);
      res_min[l]   = SUM_W'(base_min) + delta_ext(m_min);
      res_ll[l]    = SUM_W'(base_ll) + delta_ext(m_ll);
    end
  end

  // ---------------------------------------------------------------------------
  // Decoded write-back: the first lane on a queue writes (all its lanes agree)
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int q = 0; q < NUM_UC_QUEUES; q++) begin
      int job_lane;
      logic zero;
      job_lane = QM_ENQ_SRC + int'(queue_pipe(queue_t'(q)));
      zero = zero_valid_r && (zero_queue_r == queue_t'(q));
      lossy_uc_nxt[q] = zero ? '0 : lossy_uc_r[q];
      min_nxt[q] = zero ? '0 : min_r[q];
      ll_nxt[q] = zero ? '0 : ll_r[q];
      for (int l = LANES - 1; l >= 0; l--) begin
        if (((l < NUM_PIPES) || (l == job_lane)) && ev[l].valid
            && (ev[l].queue == queue_t'(q))) begin
          lossy_uc_nxt[q] = cnt_t'(res_lossy[l]);
          min_nxt[q] = cnt_t'(res_min[l]);
          ll_nxt[q] = cnt_t'(res_ll[l]);
        end
      end
    end
    for (int m = 0; m < NUM_MC_QUEUES; m++) begin
      int   job_lane;
      queue_t queue;
      queue = queue_t'(NUM_UC_QUEUES + m);
      job_lane = QM_ENQ_SRC + int'(queue_pipe(queue));
      lossy_mc_nxt[m] = (zero_valid_r && (zero_queue_r == queue)) ? '0 : lossy_mc_r[m];
      for (int l = LANES - 1; l >= 0; l--) begin
        if ((lane_is_cpy(l) || (l == job_lane)) && ev[l].valid && (ev[l].queue == queue)) begin
          lossy_mc_nxt[m] = cnt_t'(res_lossy[l]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lossy_uc_r <= '0;
      lossy_mc_r <= '0;
      min_r <= '0;
      ll_r <= '0;
      zero_valid_r <= 1'b0;
      zero_queue_r <= '0;
    end else begin
      lossy_uc_r <= lossy_uc_nxt;
      lossy_mc_r <= lossy_mc_nxt;
      min_r <= min_nxt;
      ll_r <= ll_nxt;
      zero_valid_r <= i_cut_now;
      zero_queue_r <= i_cut_queue;
    end
  end

  // ---------------------------------------------------------------------------
  // Cut capture: the cut queue's counts as this cycle's update leaves them
  // ---------------------------------------------------------------------------
  always_comb begin
    logic   cut_uc;
    cnt_t   base_lossy;
    cnt_t   base_min;
    cnt_t   base_ll;
    delta_t m_lossy;
    delta_t m_min;
    delta_t m_ll;
    cut_uc = int'(i_cut_queue) < NUM_UC_QUEUES;
    base_lossy = cut_uc ? lossy_uc_r[ucq_t'(i_cut_queue)] : lossy_mc_r[mc_index(i_cut_queue)];
    base_min = cut_uc ? min_r[ucq_t'(i_cut_queue)] : '0;
    base_ll = cut_uc ? ll_r[ucq_t'(i_cut_queue)] : '0;
    if (zero_valid_r && (zero_queue_r == i_cut_queue)) begin
      base_lossy = '0;
      base_min   = '0;
      base_ll    = '0;
    end
    m_lossy = '0;
    m_min   = '0;
    m_ll    = '0;
    for (int l = 0; l < LANES; l++) begin
      if (ev[l].queue == i_cut_queue) begin
        m_lossy = m_lossy + d_lossy[l];
        m_min   = m_min + d_min[l];
        m_ll    = m_ll + d_ll[l];
      end
    end
    o_cut_lossy = base_lossy + cnt_t'(delta_ext(m_lossy));
    o_cut_min   = base_min + cnt_t'(delta_ext(m_min));
    // both parts: the sum of the bases runs beside the lane compares
    o_cut_cells = (base_lossy + base_ll) + cnt_t'(delta_ext(m_lossy + m_ll));
  end

`ifndef SYNTHESIS
  logic [LANES-1:0] lane_underflow;
  cnt_t             zero_expect;  // lossy cells the cut queue holds after this update

  always_comb begin
    zero_expect = '0;
    for (int l = 0; l < LANES; l++) begin
      if (ev[l].queue == zero_queue_r) zero_expect = zero_expect + cnt_t'(delta_ext(d_lossy[l]));
    end
  end

  // A cut queue keeps only the enqueues of its cut cycle
  a_cut_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    zero_valid_r |=> $past(zero_expect) == ((int'($past(zero_queue_r)) < NUM_UC_QUEUES)
      ? lossy_uc_r[ucq_t'($past(zero_queue_r))] : lossy_mc_r[mc_index($past(zero_queue_r))]))
  else $error("stf_qm_cnt: cut queue not cleared");

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      lane_underflow[l] = ev[l].valid
          && (res_lossy[l][SUM_W-1] || res_min[l][SUM_W-1] || res_ll[l][SUM_W-1]);
    end
  end

  a_count_never_negative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lane_underflow == '0)
  else $error("stf_qm_cnt: queue count below zero");
  for (genvar l = 0; l < LANES; l++) begin : g_assert_lane
    if (l < NUM_PIPES) begin : g_uc
      a_enq_unicast :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ev[l].valid |-> int'(ev[l].queue) < NUM_UC_QUEUES);
    end else if (lane_is_cpy(l)) begin : g_cpy
      a_cpy_multicast :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ev[l].valid |-> int'(ev[l].queue) >= NUM_UC_QUEUES);
    end else begin : g_job
      a_job_pipe :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ev[l].valid |-> queue_pipe(ev[l].queue) == PIPE_W'(l - QM_ENQ_SRC));
      // A cut queue was broken, so not ready, the cycle before and in its cut cycle
      a_job_not_cut :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ev[l].valid && zero_valid_r |-> ev[l].queue != zero_queue_r);
    end
  end
  for (genvar q = 0; q < NUM_UC_QUEUES; q++) begin : g_assert_queue
    a_parts_fit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (SUM_W'(ll_r[q]) + SUM_W'(lossy_uc_r[q]) <= SUM_W'(NUM_CELLS)) && (min_r[q] <= lossy_uc_r[q]));
  end
`endif

endmodule
