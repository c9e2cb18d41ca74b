// Swept counter lane of the statistics: the port counters and the error counters pend in
// narrow accumulators, swept one counter a cycle into a 64-bit counter RAM. A register
// access takes the sweep's slot and adds its row's accumulator, so it reads exactly.

module stf_csr_sweep
  import stf_pkg::*;
#(
    parameter  int ERR_INC_W = 8,                         // width of an error counter's increment
    localparam int P_KINDS   = 6,                         // P_CNT index k = 0 ... 5
    localparam int ERR_BASE  = P_KINDS * NUM_PORTS,       // row k x NUM_PORTS + i, then errors
    localparam int ROWS      = ERR_BASE + STAT_ERR_CTRS,
    localparam int SW_ROW_W  = $clog2(ROWS)
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    output logic                                           o_clear_done,
    // Registered events of stf_csr_stats, error increments of stf_csr_errs
    input  stat_fate_t  [    NUM_PIPES-1:0]                i_fate,
    input  stat_tx_t    [    NUM_PIPES-1:0]                i_tx,
    input  stat_drain_t [    NUM_PIPES-1:0]                i_drain,
    input  logic        [STAT_ERR_CTRS-1:0][ERR_INC_W-1:0] i_err_inc,
    // Register access: a read (i_op_force 0) or a write; the row three cycles after the slot
    output logic                                           o_op_ready,
    input  logic                                           i_op_valid,
    input  logic        [     SW_ROW_W-1:0]                i_op_row,
    input  logic                                           i_op_force,
    input  logic        [       STAT_W-1:0]                i_op_force_val,
    output logic        [       STAT_W-1:0]                o_op_word
);

  localparam int K_RX_FRAMES = 0;
  localparam int K_RX_BYTES = 1;
  localparam int K_TX_FRAMES = 2;
  localparam int K_TX_BYTES = 3;
  localparam int K_DROP_FRAMES = 4;
  localparam int K_DROP_BYTES = 5;
  localparam int SRC_LANES = 2 * NUM_PIPES;  // fates and drains: adds a cycle into one port
  // Operations come at least OP_SPACING cycles apart (one access in flight), so a row waits
  // at most GAP cycles between slots; accumulators hold what can come in that time
  localparam int OP_SPACING = 5;
  localparam int GAP = ROWS + ROWS / (OP_SPACING - 1) + 2;
  localparam int FR_W = $clog2(SRC_LANES * GAP + 1);
  localparam int BY_W = $clog2(SRC_LANES * ((1 << LEN_W) - 1) * GAP + 1);
  localparam int LSUM_W = $clog2(SRC_LANES * ((1 << LEN_W) - 1) + 1);  // lengths of a cycle
  localparam int ER_W = ERR_INC_W + $clog2(GAP);
  localparam int ACC_W = (BY_W > ER_W) ? BY_W : ER_W;

  typedef logic [ACC_W-1:0] acc_t;

  logic                               sw_done;
  logic [    NUM_PORTS-1:0][FR_W-1:0] rx_f_r;
  logic [    NUM_PORTS-1:0][BY_W-1:0] rx_b_r;
  logic [    NUM_PORTS-1:0][FR_W-1:0] tx_f_r;
  logic [    NUM_PORTS-1:0][BY_W-1:0] tx_b_r;
  logic [    NUM_PORTS-1:0][FR_W-1:0] dr_f_r;
  logic [    NUM_PORTS-1:0][BY_W-1:0] dr_b_r;
  logic [STAT_ERR_CTRS-1:0][ER_W-1:0] err_r;
  acc_t [         ROWS-1:0]           acc_rows;
  logic [         ROWS-1:0]           row_take;
  logic [     SW_ROW_W-1:0]           sweep_row_r;
  logic [     SW_ROW_W-1:0]           slot_row;
  acc_t                               slot_inc;
  logic                               sweep_valid;

  // The slot: an operation's row, else the sweep's; its accumulator goes to the RAM
  assign sweep_valid = sw_done && !i_op_valid;
  assign slot_row = i_op_valid ? i_op_row : sweep_row_r;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      acc_rows[K_RX_FRAMES*NUM_PORTS+i]   = ACC_W'(rx_f_r[i]);
      acc_rows[K_RX_BYTES*NUM_PORTS+i]    = ACC_W'(rx_b_r[i]);
      acc_rows[K_TX_FRAMES*NUM_PORTS+i]   = ACC_W'(tx_f_r[i]);
      acc_rows[K_TX_BYTES*NUM_PORTS+i]    = ACC_W'(tx_b_r[i]);
      acc_rows[K_DROP_FRAMES*NUM_PORTS+i] = ACC_W'(dr_f_r[i]);
      acc_rows[K_DROP_BYTES*NUM_PORTS+i]  = ACC_W'(dr_b_r[i]);
    end
    for (int c = 0; c < STAT_ERR_CTRS; c++) acc_rows[ERR_BASE+c] = ACC_W'(err_r[c]);
    for (int r = 0; r < ROWS; r++) row_take[r] = sw_done && slot_row == SW_ROW_W'(r);
  end

  assign slot_inc = acc_rows[slot_row];

  // Increments of a port: each source lane's frame or length where the lane names the port
  // (a transmit by the pipe of its egress port)
  typedef logic [SRC_LANES-1:0][LEN_W-1:0] lens_t;
  logic  [NUM_PORTS-1:0][$clog2(SRC_LANES+1)-1:0] rx_f_inc;
  logic  [NUM_PORTS-1:0][$clog2(SRC_LANES+1)-1:0] tx_f_inc;
  logic  [NUM_PORTS-1:0][$clog2(SRC_LANES+1)-1:0] dr_f_inc;
  lens_t [NUM_PORTS-1:0]                          rx_b_inc;
  lens_t [NUM_PORTS-1:0]                          tx_b_inc;
  lens_t [NUM_PORTS-1:0]                          dr_b_inc;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      rx_f_inc[i] = '0;
      tx_f_inc[i] = '0;
      dr_f_inc[i] = '0;
      rx_b_inc[i] = '0;
      tx_b_inc[i] = '0;
      dr_b_inc[i] = '0;
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (i_fate[p].valid && i_fate[p].src == port_t'(i)) begin
          rx_f_inc[i] = rx_f_inc[i] + 1'b1;
          rx_b_inc[i][p] = i_fate[p].len;
          if (i_fate[p].drop) begin
            dr_f_inc[i] = dr_f_inc[i] + 1'b1;
            dr_b_inc[i][p] = i_fate[p].len;
          end
        end
        if (i_drain[p].valid && !i_drain[p].mc && i_drain[p].src == port_t'(i)) begin
          dr_f_inc[i] = dr_f_inc[i] + 1'b1;
          dr_b_inc[i][NUM_PIPES+p] = i_drain[p].len;
        end
        if (port_pipe(
                port_t'(i)
            ) == PIPE_W'(p) && i_tx[p].valid && i_tx[p].port == port_t'(i)) begin
          tx_f_inc[i] = tx_f_inc[i] + 1'b1;
          tx_b_inc[i][p] = i_tx[p].len;
        end
      end
    end
  end

  // The lengths of a cycle: carry-save levels and one narrow add; then one add into the
  // accumulator
  function automatic logic [LSUM_W-1:0] len_sum(input lens_t lens);
    logic [LSUM_W-1:0] s, c, d;
    s = LSUM_W'(lens[0]);
    c = LSUM_W'(lens[1]);
    for (int l = 2; l < SRC_LANES; l++) begin
      d = LSUM_W'(lens[l]);
      {s, c} = {s ^ c ^ d, ((s & c) | (s & d) | (c & d)) << 1};
    end
    return s + c;
  endfunction

  // Accumulators: the increments of this cycle, onto the count unless its row takes it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_f_r <= '0;
      rx_b_r <= '0;
      tx_f_r <= '0;
      tx_b_r <= '0;
      dr_f_r <= '0;
      dr_b_r <= '0;
      err_r  <= '0;
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        rx_f_r[i] <= (row_take[K_RX_FRAMES*NUM_PORTS+i] ? '0 : rx_f_r[i]) + FR_W'(rx_f_inc[i]);
        tx_f_r[i] <= (row_take[K_TX_FRAMES*NUM_PORTS+i] ? '0 : tx_f_r[i]) + FR_W'(tx_f_inc[i]);
        dr_f_r[i] <= (row_take[K_DROP_FRAMES*NUM_PORTS+i] ? '0 : dr_f_r[i]) + FR_W'(dr_f_inc[i]);
        rx_b_r[i] <= (row_take[K_RX_BYTES*NUM_PORTS+i] ? '0 : rx_b_r[i]) + BY_W'(len_sum(
            rx_b_inc[i]
        ));
        tx_b_r[i] <= (row_take[K_TX_BYTES*NUM_PORTS+i] ? '0 : tx_b_r[i]) + BY_W'(len_sum(
            tx_b_inc[i]
        ));
        dr_b_r[i] <= (row_take[K_DROP_BYTES*NUM_PORTS+i] ? '0 : dr_b_r[i]) + BY_W'(len_sum(
            dr_b_inc[i]
        ));
      end
      for (int c = 0; c < STAT_ERR_CTRS; c++) begin
        err_r[c] <= (row_take[ERR_BASE+c] ? '0 : err_r[c]) + ER_W'(i_err_inc[c]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_row_r <= '0;
    end else if (sweep_valid) begin
      sweep_row_r <= (int'(sweep_row_r) == ROWS - 1) ? '0 : sweep_row_r + 1'b1;
    end
  end

  stf_csr_ctr #(
      .ROWS  (ROWS),
      .FIELDS(1),
      .INC_W (ACC_W),
      .SKID  (1'b0)
  ) u_ram (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_clear_done  (sw_done),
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

  assign o_clear_done = sw_done;

  // Only the fields counted here
  logic unused_in;
  assign unused_in = ^{i_fate, i_tx, i_drain};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // No accumulator reaches its maximum before its row's slot
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_acc_check
    a_frames_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      &rx_f_r[i] == 1'b0 && &tx_f_r[i] == 1'b0 && &dr_f_r[i] == 1'b0);
    a_bytes_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      &rx_b_r[i] == 1'b0 && &tx_b_r[i] == 1'b0 && &dr_b_r[i] == 1'b0);
  end
  for (genvar c = 0; c < STAT_ERR_CTRS; c++) begin : g_err_check
    a_err_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) &err_r[c] == 1'b0);
  end
  // Operations OP_SPACING cycles apart or more: the gap the widths are sized for
  a_op_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_op_valid |=> !i_op_valid [* OP_SPACING - 1]);
  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_tx_check
    a_tx_port_of_pipe :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tx[p].valid |-> port_pipe(
        i_tx[p].port
    ) == PIPE_W'(p));
  end
`endif

endmodule
