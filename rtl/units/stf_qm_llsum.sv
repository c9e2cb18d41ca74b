// Cells held per ingress port in each lossless unicast queue, so a queue cut releases
// P and HR exactly: QM_LL_SLOTS tracked queues per egress port, bound on demand.

module stf_qm_llsum
  import stf_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Lossless frames entering (enqueue) and leaving (job), one cycle after the event
    input  qm_ll_rec_t [NUM_PIPES-1:0] i_enq,
    input  qm_ll_rec_t [NUM_PIPES-1:0] i_deq,
    // Cut: the queue's sums as of the cycle before, then cleared
    input  logic                       i_cut_valid,
    input  queue_t                     i_cut_queue,
    output logic                       o_cut_hit,
    output tc_t                        o_cut_tc,
    output cnt_t       [NUM_PORTS-1:0] o_cut_cells
);

  localparam int SLOT_W = (QM_LL_SLOTS > 1) ? $clog2(QM_LL_SLOTS) : 1;
  localparam int SUM_W = CNT_W + 1;  // one extra bit to catch an underflow
  localparam int LANES = 2 * NUM_PIPES;  // enqueues 0, 1, then jobs 0, 1

  typedef logic [QPP_W-1:0] qsel_t;
  typedef logic [SLOT_W-1:0] slot_t;

  function automatic port_t uc_port(input queue_t queue);
    return port_t'(queue >> QPP_W);
  endfunction

  // cells_r[e][k][i]: cells from ingress port i in the queue bound to slot k of egress
  // port e. An enqueue lane carries its own ingress pipe's ports, a job lane its own
  // egress pipe's, so a count is hit by at most one enqueue and one job a cycle.
  logic  [NUM_PORTS-1:0][QM_LL_SLOTS-1:0]                used;
  qsel_t [NUM_PORTS-1:0][QM_LL_SLOTS-1:0]                sel_r;
  tc_t   [NUM_PORTS-1:0][QM_LL_SLOTS-1:0]                tc_r;
  cnt_t  [NUM_PORTS-1:0][QM_LL_SLOTS-1:0][NUM_PORTS-1:0] cells_r;

  // A slot is bound while it holds cells
  always_comb begin
    for (int e = 0; e < NUM_PORTS; e++) begin
      for (int k = 0; k < QM_LL_SLOTS; k++) begin
        used[e][k] = 1'b0;
        for (int i = 0; i < NUM_PORTS; i++) used[e][k] = used[e][k] | (cells_r[e][k][i] != '0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot of each record: a bound slot of its queue, else (enqueue into a queue with
  // no lossless cells) a free slot of its egress port
  // ---------------------------------------------------------------------------
  logic  [NUM_PIPES-1:0]                                 enq_slot_valid;
  logic  [NUM_PIPES-1:0]                                 enq_alloc;
  slot_t [NUM_PIPES-1:0]                                 enq_slot;
  logic  [NUM_PIPES-1:0]                                 deq_slot_valid;
  slot_t [NUM_PIPES-1:0]                                 deq_slot;

  always_comb begin
    for (int r = 0; r < NUM_PIPES; r++) begin
      port_t port;
      qsel_t sel;
      logic [QM_LL_SLOTS-1:0] taken;
      port = uc_port(i_enq[r].queue);
      sel = i_enq[r].queue[QPP_W-1:0];
      enq_slot_valid[r] = 1'b0;
      enq_alloc[r] = 1'b0;
      enq_slot[r] = '0;
      taken = used[port];
      for (int j = 0; j < r; j++) begin
        if (enq_slot_valid[j] && (uc_port(i_enq[j].queue) == port)) begin
          taken[enq_slot[j]] = 1'b1;
          if (i_enq[j].queue[QPP_W-1:0] == sel) begin
            enq_slot_valid[r] = 1'b1;
            enq_slot[r] = enq_slot[j];
          end
        end
      end
      for (int k = 0; k < QM_LL_SLOTS; k++) begin
        if (used[port][k] && (sel_r[port][k] == sel)) begin
          enq_slot_valid[r] = 1'b1;
          enq_slot[r] = slot_t'(k);
        end
      end
      if (!enq_slot_valid[r] && i_enq[r].ll_empty) begin
        for (int k = QM_LL_SLOTS - 1; k >= 0; k--) begin
          if (!taken[k]) begin
            enq_slot_valid[r] = 1'b1;
            enq_alloc[r] = 1'b1;
            enq_slot[r] = slot_t'(k);
          end
        end
      end
      enq_slot_valid[r] = enq_slot_valid[r] && i_enq[r].valid;
      enq_alloc[r] = enq_alloc[r] && enq_slot_valid[r];
    end
    for (int r = 0; r < NUM_PIPES; r++) begin
      port_t port;
      port = uc_port(i_deq[r].queue);
      deq_slot_valid[r] = 1'b0;
      deq_slot[r] = '0;
      for (int k = 0; k < QM_LL_SLOTS; k++) begin
        if (used[port][k] && (sel_r[port][k] == i_deq[r].queue[QPP_W-1:0])) begin
          deq_slot_valid[r] = i_deq[r].valid;
          deq_slot[r] = slot_t'(k);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cut lookup
  // ---------------------------------------------------------------------------
  logic [NUM_PORTS-1:0][QM_LL_SLOTS-1:0] cut_slot;

  always_comb begin
    port_t port;
    port = uc_port(i_cut_queue);
    cut_slot = '0;
    o_cut_hit = 1'b0;
    o_cut_tc = '0;
    o_cut_cells = '0;
    for (int k = 0; k < QM_LL_SLOTS; k++) begin
      if (i_cut_valid && (int'(i_cut_queue) < NUM_UC_QUEUES) && used[port][k]
          && (sel_r[port][k] == i_cut_queue[QPP_W-1:0])) begin
        cut_slot[port][k] = 1'b1;
        o_cut_hit = 1'b1;
        o_cut_tc = tc_r[port][k];
        o_cut_cells = cells_r[port][k];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lanes: the count each record hits, merged with the other lane on the same count
  // ---------------------------------------------------------------------------
  logic   [LANES-1:0]            lane_valid;
  port_t  [LANES-1:0]            lane_e;
  slot_t  [LANES-1:0]            lane_k;
  port_t  [LANES-1:0]            lane_i;
  ccnt_t  [LANES-1:0]            lane_cells;
  logic   [LANES-1:0][SUM_W-1:0] lane_res;

  always_comb begin
    for (int r = 0; r < NUM_PIPES; r++) begin
      lane_valid[r] = enq_slot_valid[r];
      lane_e[r] = uc_port(i_enq[r].queue);
      lane_k[r] = enq_slot[r];
      lane_i[r] = port_t'({PIPE_W'(r), i_enq[r].src[PPORT_W-1:0]});
      lane_cells[r] = i_enq[r].cells;
      lane_valid[NUM_PIPES+r] = deq_slot_valid[r];
      lane_e[NUM_PIPES+r] = port_t'({PIPE_W'(r), i_deq[r].queue[QPP_W+:PPORT_W]});
      lane_k[NUM_PIPES+r] = deq_slot[r];
      lane_i[NUM_PIPES+r] = i_deq[r].src;
      lane_cells[NUM_PIPES+r] = i_deq[r].cells;
    end
    for (int l = 0; l < LANES; l++) begin
      logic [SUM_W-1:0] sum;
      logic             cut;
      cut = cut_slot[lane_e[l]][lane_k[l]];
      sum = cut ? '0 : SUM_W'(cells_r[lane_e[l]][lane_k[l]][lane_i[l]]);
      for (int j = 0; j < LANES; j++) begin
        // an enqueue lane meets only job lanes and the reverse
        if (((j < NUM_PIPES) != (l < NUM_PIPES)) && lane_valid[j] && (lane_e[j] == lane_e[l])
            && (lane_k[j] == lane_k[l]) && (lane_i[j] == lane_i[l])) begin
          if (j < NUM_PIPES) sum = sum + SUM_W'(lane_cells[j]);
          else sum = sum - SUM_W'(lane_cells[j]);
        end
      end
      if (l < NUM_PIPES) lane_res[l] = sum + SUM_W'(lane_cells[l]);
      else lane_res[l] = sum - SUM_W'(lane_cells[l]);
    end
  end

  // ---------------------------------------------------------------------------
  // Decoded write-back
  // ---------------------------------------------------------------------------
  qsel_t [NUM_PORTS-1:0][QM_LL_SLOTS-1:0]                sel_nxt;
  tc_t   [NUM_PORTS-1:0][QM_LL_SLOTS-1:0]                tc_nxt;
  cnt_t  [NUM_PORTS-1:0][QM_LL_SLOTS-1:0][NUM_PORTS-1:0] cells_nxt;

  always_comb begin
    for (int e = 0; e < NUM_PORTS; e++) begin
      for (int k = 0; k < QM_LL_SLOTS; k++) begin
        sel_nxt[e][k] = sel_r[e][k];
        tc_nxt[e][k]  = tc_r[e][k];
        for (int r = 0; r < NUM_PIPES; r++) begin
          if (enq_alloc[r] && (lane_e[r] == port_t'(e)) && (enq_slot[r] == slot_t'(k))) begin
            sel_nxt[e][k] = i_enq[r].queue[QPP_W-1:0];
            tc_nxt[e][k]  = i_enq[r].tc;
          end
        end
        for (int i = 0; i < NUM_PORTS; i++) begin
          int enq_lane;
          int job_lane;
          enq_lane = int'(port_pipe(port_t'(i)));
          job_lane = NUM_PIPES + int'(port_pipe(port_t'(e)));
          cells_nxt[e][k][i] = cut_slot[e][k] ? '0 : cells_r[e][k][i];
          if (lane_valid[job_lane] && (lane_e[job_lane] == port_t'(e))
              && (lane_k[job_lane] == slot_t'(k)) && (lane_i[job_lane] == port_t'(i))) begin
            cells_nxt[e][k][i] = cnt_t'(lane_res[job_lane]);
          end
          if (lane_valid[enq_lane] && (lane_e[enq_lane] == port_t'(e))
              && (lane_k[enq_lane] == slot_t'(k)) && (lane_i[enq_lane] == port_t'(i))) begin
            cells_nxt[e][k][i] = cnt_t'(lane_res[enq_lane]);
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_r <= '0;
      tc_r <= '0;
      cells_r <= '0;
    end else begin
      sel_r <= sel_nxt;
      tc_r <= tc_nxt;
      cells_r <= cells_nxt;
    end
  end

`ifndef SYNTHESIS
  logic [LANES-1:0] lane_underflow;

  always_comb begin
    for (int l = 0; l < LANES; l++) lane_underflow[l] = lane_valid[l] && lane_res[l][CNT_W];
  end

  logic [NUM_PIPES-1:0] enq_bound;  // the queue has a bound slot

  always_comb begin
    for (int r = 0; r < NUM_PIPES; r++) begin
      enq_bound[r] = 1'b0;
      for (int k = 0; k < QM_LL_SLOTS; k++) begin
        if (used[uc_port(i_enq[r].queue)][k]
            && (sel_r[uc_port(i_enq[r].queue)][k] == i_enq[r].queue[QPP_W-1:0])) begin
          enq_bound[r] = 1'b1;
        end
      end
    end
  end

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lane_underflow == '0)
  else $error("stf_qm_llsum: per-port sum below zero");
  for (genvar r = 0; r < NUM_PIPES; r++) begin : g_assert
    a_enq_unicast :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enq[r].valid |-> int'(i_enq[r].queue) < NUM_UC_QUEUES);
    // A bound slot holds cells of the queue, so the queue's own count is not zero
    a_bound_not_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enq[r].valid && enq_bound[r] && !(i_cut_valid && (i_cut_queue == i_enq[r].queue))
        |-> !i_enq[r].ll_empty)
    else $error("stf_qm_llsum: queue with a bound slot seen without lossless cells");
    a_enq_src_pipe :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enq[r].valid |-> port_pipe(i_enq[r].src) == PIPE_W'(r));
    a_deq_unicast :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_deq[r].valid |-> int'(i_deq[r].queue) < NUM_UC_QUEUES);
    a_deq_queue_pipe :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_deq[r].valid |-> port_pipe(uc_port(i_deq[r].queue)) == PIPE_W'(r));
  end
`endif

endmodule
