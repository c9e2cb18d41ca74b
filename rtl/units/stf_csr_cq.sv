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

  typedef logic [FIELDS-1:0][BY_W-1:0] acc_row_t;

  logic                                  cq_done;
  logic     [    ROWS-1:0][    FR_W-1:0] enq_f_r;
  logic     [    ROWS-1:0][    BY_W-1:0] enq_b_r;
  logic     [    ROWS-1:0][    FR_W-1:0] ecn_f_r;
  logic     [    ROWS-1:0][    FR_W-1:0] drop_f_r;
  logic     [    ROWS-1:0][    BY_W-1:0] drop_b_r;
  acc_row_t [    ROWS-1:0]               acc_rows;
  logic     [    ROWS-1:0]               row_take;
  logic     [   LANES-1:0][CQ_ROW_W-1:0] copy_row;
  logic     [CQ_ROW_W-1:0]               sweep_row_r;
  logic     [CQ_ROW_W-1:0]               slot_row;
  acc_row_t                              slot_inc;
  logic                                  sweep_valid;

  // The slot: an operation's row, else the sweep's; its accumulators go to the RAM
  assign sweep_valid = cq_done && !i_op_valid;
  assign slot_row = i_op_valid ? i_op_row : sweep_row_r;

  always_comb begin
    for (int l = 0; l < LANES; l++)
    copy_row[l] = CQ_ROW_W'(i_copy[l].queue - queue_t'(NUM_UC_QUEUES));
    for (int r = 0; r < ROWS; r++) begin
      acc_rows[r] = '0;
      acc_rows[r][F_ENQ_FRAMES] = BY_W'(enq_f_r[r]);
      acc_rows[r][F_ENQ_BYTES] = enq_b_r[r];
      acc_rows[r][F_ECN_FRAMES] = BY_W'(ecn_f_r[r]);
      acc_rows[r][F_DROP_FRAMES] = BY_W'(drop_f_r[r]);
      acc_rows[r][F_DROP_BYTES] = drop_b_r[r];
      row_take[r] = cq_done && slot_row == CQ_ROW_W'(r);
    end
  end

  assign slot_inc = acc_rows[slot_row];

  // Accumulators: this cycle's copies, onto the count unless its row takes it. A lane's copy
  // is enqueued or dropped, so each byte accumulator adds at most two lengths.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enq_f_r  <= '0;
      enq_b_r  <= '0;
      ecn_f_r  <= '0;
      drop_f_r <= '0;
      drop_b_r <= '0;
    end else begin
      for (int r = 0; r < ROWS; r++) begin
        logic [1:0] enq_n, ecn_n, drop_n;
        logic [LEN_W:0] enq_len, drop_len;
        enq_n = '0;
        ecn_n = '0;
        drop_n = '0;
        enq_len = '0;
        drop_len = '0;
        for (int l = 0; l < LANES; l++) begin
          if (i_copy[l].valid && copy_row[l] == CQ_ROW_W'(r)) begin
            if (i_copy[l].ok) begin
              enq_n   = enq_n + 1'b1;
              enq_len = enq_len + (LEN_W + 1)'(i_copy[l].len);
            end else begin
              drop_n   = drop_n + 1'b1;
              drop_len = drop_len + (LEN_W + 1)'(i_copy[l].len);
            end
            ecn_n = ecn_n + 2'(i_copy[l].ecn);
          end
        end
        enq_f_r[r]  <= (row_take[r] ? '0 : enq_f_r[r]) + FR_W'(enq_n);
        ecn_f_r[r]  <= (row_take[r] ? '0 : ecn_f_r[r]) + FR_W'(ecn_n);
        drop_f_r[r] <= (row_take[r] ? '0 : drop_f_r[r]) + FR_W'(drop_n);
        enq_b_r[r]  <= (row_take[r] ? '0 : enq_b_r[r]) + BY_W'(enq_len);
        drop_b_r[r] <= (row_take[r] ? '0 : drop_b_r[r]) + BY_W'(drop_len);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_row_r <= '0;
    end else if (sweep_valid) begin
      sweep_row_r <= sweep_row_r + 1'b1;  // ROWS is a power of two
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
      &enq_f_r[r] == 1'b0 && &ecn_f_r[r] == 1'b0 && &drop_f_r[r] == 1'b0 &&
      &enq_b_r[r] == 1'b0 && &drop_b_r[r] == 1'b0);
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
