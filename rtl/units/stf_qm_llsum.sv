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

  typedef logic [QPP_W-1:0] qsel_t;
  typedef logic [SLOT_W-1:0] slot_t;

  function automatic port_t uc_port(input queue_t queue);
    return port_t'(queue >> QPP_W);
  endfunction

  logic  [NUM_PORTS-1:0][QM_LL_SLOTS-1:0]                used_r;
  qsel_t [NUM_PORTS-1:0][QM_LL_SLOTS-1:0]                sel_r;
  tc_t   [NUM_PORTS-1:0][QM_LL_SLOTS-1:0]                tc_r;
  cnt_t  [NUM_PORTS-1:0][QM_LL_SLOTS-1:0]                total_r;
  cnt_t  [NUM_PORTS-1:0][QM_LL_SLOTS-1:0][NUM_PORTS-1:0] cells_r;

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
      taken = used_r[port];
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
        if (used_r[port][k] && (sel_r[port][k] == sel)) begin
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
        if (used_r[port][k] && (sel_r[port][k] == i_deq[r].queue[QPP_W-1:0])) begin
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
      if (i_cut_valid && (int'(i_cut_queue) < NUM_UC_QUEUES) && used_r[port][k]
          && (sel_r[port][k] == i_cut_queue[QPP_W-1:0])) begin
        cut_slot[port][k] = 1'b1;
        o_cut_hit = 1'b1;
        o_cut_tc = tc_r[port][k];
        o_cut_cells = cells_r[port][k];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sums
  // ---------------------------------------------------------------------------
  logic  [NUM_PORTS-1:0][QM_LL_SLOTS-1:0]                used_nxt;
  qsel_t [NUM_PORTS-1:0][QM_LL_SLOTS-1:0]                sel_nxt;
  tc_t   [NUM_PORTS-1:0][QM_LL_SLOTS-1:0]                tc_nxt;
  cnt_t  [NUM_PORTS-1:0][QM_LL_SLOTS-1:0]                total_nxt;
  cnt_t  [NUM_PORTS-1:0][QM_LL_SLOTS-1:0][NUM_PORTS-1:0] cells_nxt;
  logic                                                  underflow;

  always_comb begin
    underflow = 1'b0;
    for (int e = 0; e < NUM_PORTS; e++) begin
      for (int k = 0; k < QM_LL_SLOTS; k++) begin
        logic [SUM_W-1:0] total;
        logic [NUM_PORTS-1:0][SUM_W-1:0] cells;
        sel_nxt[e][k] = sel_r[e][k];
        tc_nxt[e][k] = tc_r[e][k];
        total = cut_slot[e][k] ? '0 : SUM_W'(total_r[e][k]);
        for (int i = 0; i < NUM_PORTS; i++) begin
          cells[i] = cut_slot[e][k] ? '0 : SUM_W'(cells_r[e][k][i]);
        end
        for (int r = 0; r < NUM_PIPES; r++) begin
          if (enq_slot_valid[r] && (uc_port(
                  i_enq[r].queue
              ) == port_t'(e)) && (enq_slot[r] == slot_t'(k))) begin
            total = total + SUM_W'(i_enq[r].cells);
            cells[i_enq[r].src] = cells[i_enq[r].src] + SUM_W'(i_enq[r].cells);
            if (enq_alloc[r]) begin
              sel_nxt[e][k] = i_enq[r].queue[QPP_W-1:0];
              tc_nxt[e][k]  = i_enq[r].tc;
            end
          end
        end
        for (int r = 0; r < NUM_PIPES; r++) begin
          if (deq_slot_valid[r] && (uc_port(
                  i_deq[r].queue
              ) == port_t'(e)) && (deq_slot[r] == slot_t'(k))) begin
            total = total - SUM_W'(i_deq[r].cells);
            cells[i_deq[r].src] = cells[i_deq[r].src] - SUM_W'(i_deq[r].cells);
          end
        end
        if (total[CNT_W]) underflow = 1'b1;
        total_nxt[e][k] = cnt_t'(total);
        used_nxt[e][k]  = (total != '0);
        for (int i = 0; i < NUM_PORTS; i++) begin
          if (cells[i][CNT_W]) underflow = 1'b1;
          cells_nxt[e][k][i] = cnt_t'(cells[i]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
      sel_r <= '0;
      tc_r <= '0;
      total_r <= '0;
      cells_r <= '0;
    end else begin
      used_r <= used_nxt;
      sel_r <= sel_nxt;
      tc_r <= tc_nxt;
      total_r <= total_nxt;
      cells_r <= cells_nxt;
    end
  end

`ifndef SYNTHESIS
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !underflow)
  else $error("stf_qm_llsum: per-port sum below zero");
  for (genvar r = 0; r < NUM_PIPES; r++) begin : g_assert
    a_enq_unicast :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enq[r].valid |-> int'(i_enq[r].queue) < NUM_UC_QUEUES);
    a_deq_unicast :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_deq[r].valid |-> int'(i_deq[r].queue) < NUM_UC_QUEUES);
  end
  for (genvar e = 0; e < NUM_PORTS; e++) begin : g_assert_port
    for (genvar k = 0; k < QM_LL_SLOTS; k++) begin : g_slot
      a_free_slot_empty :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !used_r[e][k] |-> (total_r[e][k] == '0) && (cells_r[e][k] == '0));
    end
  end
`endif

endmodule
