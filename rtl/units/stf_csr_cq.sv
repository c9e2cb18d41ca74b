// Multicast queue counters of the statistics: the copies of both copy lanes pend in narrow
// accumulators per queue, swept one queue a cycle into a counter RAM. A copy lane may take
// a copy every cycle, so a register access takes the sweep's slot, not an event's.

module stf_csr_cq
  import stf_pkg::*;
#(
    localparam int ROWS = NUM_MC_QUEUES,
    localparam int CQ_ROW_W = $clog2(ROWS),
    localparam int FIELDS = 5  // enqueued frames, bytes, ECN frames, dropped frames, bytes
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    output logic                                  o_clear_done,
    input  stat_copy_t [         1:0]             i_copy,
    // Register access: a read (i_op_force 0) or a write; the row two cycles after the slot
    output logic                                  o_op_ready,
    input  logic                                  i_op_valid,
    input  logic       [CQ_ROW_W-1:0]             i_op_row,
    input  logic       [  FIELDS-1:0]             i_op_force,
    input  logic       [  STAT_W-1:0]             i_op_force_val,
    output logic       [  FIELDS-1:0][STAT_W-1:0] o_op_word
);

  localparam int F_ENQ_FRAMES = 0;
  localparam int F_ENQ_BYTES = 1;
  localparam int F_ECN_FRAMES = 2;
  localparam int F_DROP_FRAMES = 3;
  localparam int F_DROP_BYTES = 4;
  localparam int LANES = 2;
  // Operations come at least OP_SPACING cycles apart (one access in flight), so a row waits
  // at most GAP cycles between slots; accumulators hold what can come in that time
  localparam int OP_SPACING = 5;
  localparam int GAP = ROWS + ROWS / (OP_SPACING - 1) + 2;
  localparam int FR_W = $clog2(LANES * GAP + 1);
  localparam int BY_W = $clog2(LANES * ((1 << LEN_W) - 1) * GAP + 1);

  typedef logic [FIELDS-1:0][BY_W-1:0] slot_inc_t;

  typedef struct packed {
    logic [FR_W-1:0] enq_f;
    logic [BY_W-1:0] enq_b;
    logic [FR_W-1:0] ecn_f;
    logic [FR_W-1:0] drop_f;
    logic [BY_W-1:0] drop_b;
  } acc_t;

  logic                                    cq_done;
  acc_t       [    ROWS-1:0]               acc_r;
  logic       [    ROWS-1:0]               row_take;
  logic       [   LANES-1:0][CQ_ROW_W-1:0] copy_row;
  stat_copy_t [   LANES-1:0]               copy_r;  // the copy lanes, registered on arrival
  logic       [   LANES-1:0]               lane_wr;  // the lane writes its row's accumulators
  logic       [   LANES-1:0]               lane_take;  // ... which the slot takes this cycle
  acc_t       [   LANES-1:0]               lane_inc;  // its copies
  acc_t       [   LANES-1:0]               lane_acc;  // its row's accumulators plus its copies
  logic       [CQ_ROW_W-1:0]               sweep_row_r;
  logic       [CQ_ROW_W-1:0]               slot_row;
  acc_t                                    slot_acc;
  slot_inc_t                               slot_inc;
  logic                                    sweep_valid;
  logic                                    same_row;
  // The sweep's row as the slot would take it, compared a cycle ahead: the operation's
  // valid then only selects between a registered and an input compare
  logic       [CQ_ROW_W-1:0]               sweep_row_nxt;
  logic       [   LANES-1:0][CQ_ROW_W-1:0] copy_row_nxt;
  logic       [    ROWS-1:0]               sweep_hot_r;  // one-hot of sweep_row_r
  logic       [   LANES-1:0]               sweep_lane_r;  // sweep_row_r == copy_row

  // The slot: an operation's row, else the sweep's; its accumulators go to the RAM
  assign sweep_valid = cq_done && !i_op_valid;
  assign slot_row = i_op_valid ? i_op_row : sweep_row_r;
  assign slot_acc = acc_r[slot_row];

  always_comb begin
    slot_inc = '0;
    slot_inc[F_ENQ_FRAMES] = BY_W'(slot_acc.enq_f);
    slot_inc[F_ENQ_BYTES] = slot_acc.enq_b;
    slot_inc[F_ECN_FRAMES] = BY_W'(slot_acc.ecn_f);
    slot_inc[F_DROP_FRAMES] = BY_W'(slot_acc.drop_f);
    slot_inc[F_DROP_BYTES] = slot_acc.drop_b;
    for (int r = 0; r < ROWS; r++) begin
      row_take[r] = cq_done && (i_op_valid ? (i_op_row == CQ_ROW_W'(r)) : sweep_hot_r[r]);
    end
  end

  // Copies are counted from a register: the operation's slot is the only late input of
  // the accumulators, and it only selects
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_r <= '0;
    end else begin
      copy_r <= i_copy;
    end
  end

  // Each copy lane adds into its queue's accumulators (one read-modify-write of the row a
  // lane); two copies of one queue in a cycle both go through lane 1. A row the slot takes
  // restarts at this cycle's copies.
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      copy_row[l] = CQ_ROW_W'(copy_r[l].queue - queue_t'(NUM_UC_QUEUES));
    end
    same_row   = copy_r[0].valid && copy_r[1].valid && copy_row[0] == copy_row[1];
    lane_wr[0] = copy_r[0].valid && !same_row;
    lane_wr[1] = copy_r[1].valid;
    for (int l = 0; l < LANES; l++) begin
      lane_take[l] = cq_done && (i_op_valid ? (i_op_row == copy_row[l]) : sweep_lane_r[l]);
      lane_inc[l]  = '0;
      for (int m = 0; m < LANES; m++) begin
        if (m == l || (l == 1 && m == 0 && same_row)) begin
          if (copy_r[m].ok) begin
            lane_inc[l].enq_f = lane_inc[l].enq_f + 1'b1;
            lane_inc[l].enq_b = lane_inc[l].enq_b + BY_W'(copy_r[m].len);
          end else begin
            lane_inc[l].drop_f = lane_inc[l].drop_f + 1'b1;
            lane_inc[l].drop_b = lane_inc[l].drop_b + BY_W'(copy_r[m].len);
          end
          lane_inc[l].ecn_f = lane_inc[l].ecn_f + FR_W'(copy_r[m].ecn);
        end
      end
      lane_acc[l].enq_f  = acc_r[copy_row[l]].enq_f + lane_inc[l].enq_f;
      lane_acc[l].enq_b  = acc_r[copy_row[l]].enq_b + lane_inc[l].enq_b;
      lane_acc[l].ecn_f  = acc_r[copy_row[l]].ecn_f + lane_inc[l].ecn_f;
      lane_acc[l].drop_f = acc_r[copy_row[l]].drop_f + lane_inc[l].drop_f;
      lane_acc[l].drop_b = acc_r[copy_row[l]].drop_b + lane_inc[l].drop_b;
      if (lane_take[l]) lane_acc[l] = lane_inc[l];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r <= '0;
    end else begin
      for (int r = 0; r < ROWS; r++) begin
        if (lane_wr[1] && copy_row[1] == CQ_ROW_W'(r)) acc_r[r] <= lane_acc[1];
        else if (lane_wr[0] && copy_row[0] == CQ_ROW_W'(r)) acc_r[r] <= lane_acc[0];
        else if (row_take[r]) acc_r[r] <= '0;
      end
    end
  end

  assign sweep_row_nxt = sweep_valid ? sweep_row_r + 1'b1 : sweep_row_r;  // ROWS: a power of 2

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      copy_row_nxt[l] = CQ_ROW_W'(i_copy[l].queue - queue_t'(NUM_UC_QUEUES));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_row_r  <= '0;
      sweep_hot_r  <= ROWS'(1);
      sweep_lane_r <= {LANES{CQ_ROW_W'(queue_t'(0) - queue_t'(NUM_UC_QUEUES)) == '0}};
    end else begin
      sweep_row_r <= sweep_row_nxt;
      for (int r = 0; r < ROWS; r++) sweep_hot_r[r] <= (sweep_row_nxt == CQ_ROW_W'(r));
      for (int l = 0; l < LANES; l++) sweep_lane_r[l] <= (sweep_row_nxt == copy_row_nxt[l]);
    end
  end

  stf_csr_ctr #(
      .ROWS  (ROWS),
      .FIELDS(FIELDS),
      .INC_W (BY_W),
      .SKID  (1'b0)
  ) u_ram (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_clear_done  (cq_done),
      .i_evt_valid   (sweep_valid),
      .i_evt_row     (sweep_row_r),
      .i_evt_inc     (slot_inc),
      .i_evt_alt     (1'b0),
      .o_op_ready    (o_op_ready),
      .i_op_valid    (i_op_valid),
      .i_op_row      (i_op_row),
      .i_op_inc      (slot_inc),
      .i_op_force    (i_op_force),
      .i_op_force_val(i_op_force_val),
      .o_op_word     (o_op_word)
  );

  assign o_clear_done = cq_done;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if ((1 << CQ_ROW_W) != ROWS) begin : g_rows_check
    $error("stf_csr_cq: the sweep wraps at a power of two");
  end

`ifndef SYNTHESIS
  // No accumulator reaches its maximum before its row's slot
  for (genvar r = 0; r < ROWS; r++) begin : g_acc_check
    a_acc_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      &acc_r[r].enq_f == 1'b0 && &acc_r[r].ecn_f == 1'b0 && &acc_r[r].drop_f == 1'b0 &&
      &acc_r[r].enq_b == 1'b0 && &acc_r[r].drop_b == 1'b0);
  end
  a_sweep_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_hot_r == ROWS'(1) << sweep_row_r);
  for (genvar l = 0; l < LANES; l++) begin : g_sweep_lane_check
    a_sweep_lane :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sweep_lane_r[l] == (sweep_row_r == copy_row[l]));
  end
  a_op_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_op_valid |=> !i_op_valid [* OP_SPACING - 1]);
  for (genvar l = 0; l < LANES; l++) begin : g_copy_check
    a_copy_mc_queue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_copy[l].valid |-> int'(i_copy[l].queue) >= NUM_UC_QUEUES);
  end
`endif

endmodule
