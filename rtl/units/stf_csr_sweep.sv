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
  // Operations come at least OP_SPACING cycles apart (one access in flight), so a row waits
  // at most GAP cycles between slots; accumulators hold what can come in that time
  localparam int OP_SPACING = 5;
  localparam int GAP = ROWS + ROWS / (OP_SPACING - 1) + 2;
  localparam int FR_W = $clog2(NUM_PIPES * GAP + 1);  // two lanes a kind of accumulator
  localparam int BY_W = $clog2(NUM_PIPES * ((1 << LEN_W) - 1) * GAP + 1);
  localparam int ER_W = ERR_INC_W + $clog2(GAP);
  localparam int ACC_W = (BY_W + 1 > ER_W) ? BY_W + 1 : ER_W;  // drops: fates + drains

  typedef logic [ACC_W-1:0] acc_t;

  // Per port: received and dropped by the fate lanes, drained by the drain lanes, sent by
  // the transmit lane of the port's pipe; DROP_* = fate drops + drains, added at the slot
  typedef struct packed {
    logic [FR_W-1:0] rx_f;
    logic [BY_W-1:0] rx_b;
    logic [FR_W-1:0] fd_f;
    logic [BY_W-1:0] fd_b;
  } fate_acc_t;

  typedef struct packed {
    logic [FR_W-1:0] f;
    logic [BY_W-1:0] b;
  } pair_acc_t;

  logic                                           sw_done;
  // The events, registered on arrival: the operation's slot is the only late input of
  // the accumulators, and it only selects
  stat_fate_t  [    NUM_PIPES-1:0]                fate_evt_r;
  stat_tx_t    [    NUM_PIPES-1:0]                tx_evt_r;
  stat_drain_t [    NUM_PIPES-1:0]                drain_evt_r;
  logic        [STAT_ERR_CTRS-1:0][ERR_INC_W-1:0] err_inc_r;
  fate_acc_t   [    NUM_PORTS-1:0]                fate_r;
  pair_acc_t   [    NUM_PORTS-1:0]                dd_r;
  pair_acc_t   [    NUM_PORTS-1:0]                tx_r;
  fate_acc_t   [    NUM_PORTS-1:0]                fate_kept;  // less the fields the slot takes
  pair_acc_t   [    NUM_PORTS-1:0]                dd_kept;
  pair_acc_t   [    NUM_PORTS-1:0]                tx_kept;
  fate_acc_t   [    NUM_PIPES-1:0]                fate_new;  // a lane's port, its events added
  pair_acc_t   [    NUM_PIPES-1:0]                dd_new;
  pair_acc_t   [    NUM_PIPES-1:0]                tx_new;
  fate_acc_t   [    NUM_PIPES-1:0]                fate_inc;  // a lane's events
  pair_acc_t   [    NUM_PIPES-1:0]                dd_inc;
  pair_acc_t   [    NUM_PIPES-1:0]                tx_inc;
  logic        [    NUM_PORTS-1:0][    ACC_W-1:0] drop_f_sum;  // DROP_* of each port
  logic        [    NUM_PORTS-1:0][    ACC_W-1:0] drop_b_sum;
  logic        [    NUM_PIPES-1:0]                fate_wr;
  logic        [    NUM_PIPES-1:0]                dd_wr;
  logic        [    NUM_PIPES-1:0]                dd_valid;
  logic                                           fate_same;
  logic                                           dd_same;
  logic        [STAT_ERR_CTRS-1:0][     ER_W-1:0] err_r;
  logic        [      P_KINDS-1:0][NUM_PORTS-1:0] take;
  logic        [STAT_ERR_CTRS-1:0]                err_take;
  logic        [     SW_ROW_W-1:0]                sweep_row_r;
  logic        [     SW_ROW_W-1:0]                slot_row;
  port_t                                          slot_port;
  logic        [     SW_ROW_W-1:0]                slot_k;
  acc_t                                           slot_inc;
  logic                                           sweep_valid;

  function automatic logic [SW_ROW_W-1:0] port_row(input int kind, input port_t port);
    return SW_ROW_W'(kind * NUM_PORTS) + SW_ROW_W'(port);
  endfunction

  // The slot: an operation's row, else the sweep's; its accumulator goes to the RAM
  assign sweep_valid = sw_done && !i_op_valid;
  assign slot_row = i_op_valid ? i_op_row : sweep_row_r;
  assign slot_port = port_t'(slot_row);  // NUM_PORTS is a power of two
  assign slot_k = slot_row >> PORT_W;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fate_evt_r  <= '0;
      tx_evt_r    <= '0;
      drain_evt_r <= '0;
      err_inc_r   <= '0;
    end else begin
      fate_evt_r  <= i_fate;
      tx_evt_r    <= i_tx;
      drain_evt_r <= i_drain;
      err_inc_r   <= i_err_inc;
    end
  end

  // The slot's increment: every row's value formed from registers, one mux on the slot
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      drop_f_sum[i] = ACC_W'(fate_r[i].fd_f) + ACC_W'(dd_r[i].f);
      drop_b_sum[i] = ACC_W'(fate_r[i].fd_b) + ACC_W'(dd_r[i].b);
    end
  end

  // Whether the slot takes a row: the row compared to both candidates, the operation's
  // valid the last select
  function automatic logic slot_takes(input logic [SW_ROW_W-1:0] row);
    return sw_done && (i_op_valid ? (i_op_row == row) : (sweep_row_r == row));
  endfunction

  always_comb begin
    for (int k = 0; k < P_KINDS; k++) begin
      for (int i = 0; i < NUM_PORTS; i++) take[k][i] = slot_takes(SW_ROW_W'(k * NUM_PORTS + i));
    end
    for (int c = 0; c < STAT_ERR_CTRS; c++) err_take[c] = slot_takes(SW_ROW_W'(ERR_BASE + c));
    if (int'(slot_row) >= ERR_BASE) slot_inc = ACC_W'(err_r[5'(slot_row-SW_ROW_W'(ERR_BASE))]);
    else begin
      unique case (int'(slot_k))
        K_RX_FRAMES: slot_inc = ACC_W'(fate_r[slot_port].rx_f);
        K_RX_BYTES: slot_inc = ACC_W'(fate_r[slot_port].rx_b);
        K_TX_FRAMES: slot_inc = ACC_W'(tx_r[slot_port].f);
        K_TX_BYTES: slot_inc = ACC_W'(tx_r[slot_port].b);
        K_DROP_FRAMES: slot_inc = drop_f_sum[slot_port];
        default: slot_inc = drop_b_sum[slot_port];
      endcase
    end
  end

  // Each lane adds into its port's accumulators (one read-modify-write a lane); events of
  // both fate lanes, or both drain lanes, for one port in a cycle go through lane 1. A
  // field the slot takes restarts at this cycle's events.
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      fate_kept[i] = fate_r[i];
      if (take[K_RX_FRAMES][i]) fate_kept[i].rx_f = '0;
      if (take[K_RX_BYTES][i]) fate_kept[i].rx_b = '0;
      if (take[K_DROP_FRAMES][i]) fate_kept[i].fd_f = '0;
      if (take[K_DROP_BYTES][i]) fate_kept[i].fd_b = '0;
      dd_kept[i] = dd_r[i];
      if (take[K_DROP_FRAMES][i]) dd_kept[i].f = '0;
      if (take[K_DROP_BYTES][i]) dd_kept[i].b = '0;
      tx_kept[i] = tx_r[i];
      if (take[K_TX_FRAMES][i]) tx_kept[i].f = '0;
      if (take[K_TX_BYTES][i]) tx_kept[i].b = '0;
    end
    for (int p = 0; p < NUM_PIPES; p++) dd_valid[p] = drain_evt_r[p].valid && !drain_evt_r[p].mc;
    fate_same = fate_evt_r[0].valid && fate_evt_r[1].valid &&
        fate_evt_r[0].src == fate_evt_r[1].src;
    dd_same = dd_valid[0] && dd_valid[1] && drain_evt_r[0].src == drain_evt_r[1].src;
    fate_wr[0] = fate_evt_r[0].valid && !fate_same;
    fate_wr[1] = fate_evt_r[1].valid;
    dd_wr[0] = dd_valid[0] && !dd_same;
    dd_wr[1] = dd_valid[1];
    for (int l = 0; l < NUM_PIPES; l++) begin
      fate_inc[l] = '0;
      dd_inc[l]   = '0;
      for (int m = 0; m < NUM_PIPES; m++) begin
        if (m == l || (l == 1 && m == 0 && fate_same)) begin
          fate_inc[l].rx_f = fate_inc[l].rx_f + 1'b1;
          fate_inc[l].rx_b = fate_inc[l].rx_b + BY_W'(fate_evt_r[m].len);
          if (fate_evt_r[m].drop) begin
            fate_inc[l].fd_f = fate_inc[l].fd_f + 1'b1;
            fate_inc[l].fd_b = fate_inc[l].fd_b + BY_W'(fate_evt_r[m].len);
          end
        end
        if (m == l || (l == 1 && m == 0 && dd_same)) begin
          dd_inc[l].f = dd_inc[l].f + 1'b1;
          dd_inc[l].b = dd_inc[l].b + BY_W'(drain_evt_r[m].len);
        end
      end
      tx_inc[l].f = FR_W'(1);
      tx_inc[l].b = BY_W'(tx_evt_r[l].len);
      // Sums on the accumulators as registered; the slot's take selects the events alone
      fate_new[l].rx_f = fate_r[fate_evt_r[l].src].rx_f + fate_inc[l].rx_f;
      fate_new[l].rx_b = fate_r[fate_evt_r[l].src].rx_b + fate_inc[l].rx_b;
      fate_new[l].fd_f = fate_r[fate_evt_r[l].src].fd_f + fate_inc[l].fd_f;
      fate_new[l].fd_b = fate_r[fate_evt_r[l].src].fd_b + fate_inc[l].fd_b;
      dd_new[l].f = dd_r[drain_evt_r[l].src].f + dd_inc[l].f;
      dd_new[l].b = dd_r[drain_evt_r[l].src].b + dd_inc[l].b;
      tx_new[l].f = tx_r[tx_evt_r[l].port].f + tx_inc[l].f;
      tx_new[l].b = tx_r[tx_evt_r[l].port].b + tx_inc[l].b;
      if (slot_takes(port_row(K_RX_FRAMES, fate_evt_r[l].src))) fate_new[l].rx_f = fate_inc[l].rx_f;
      if (slot_takes(port_row(K_RX_BYTES, fate_evt_r[l].src))) fate_new[l].rx_b = fate_inc[l].rx_b;
      if (slot_takes(port_row(K_DROP_FRAMES, fate_evt_r[l].src)))
        fate_new[l].fd_f = fate_inc[l].fd_f;
      if (slot_takes(port_row(K_DROP_BYTES, fate_evt_r[l].src)))
        fate_new[l].fd_b = fate_inc[l].fd_b;
      if (slot_takes(port_row(K_DROP_FRAMES, drain_evt_r[l].src))) dd_new[l].f = dd_inc[l].f;
      if (slot_takes(port_row(K_DROP_BYTES, drain_evt_r[l].src))) dd_new[l].b = dd_inc[l].b;
      if (slot_takes(port_row(K_TX_FRAMES, tx_evt_r[l].port))) tx_new[l].f = tx_inc[l].f;
      if (slot_takes(port_row(K_TX_BYTES, tx_evt_r[l].port))) tx_new[l].b = tx_inc[l].b;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fate_r <= '0;
      dd_r   <= '0;
      tx_r   <= '0;
      err_r  <= '0;
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (fate_wr[1] && fate_evt_r[1].src == port_t'(i)) fate_r[i] <= fate_new[1];
        else if (fate_wr[0] && fate_evt_r[0].src == port_t'(i)) fate_r[i] <= fate_new[0];
        else fate_r[i] <= fate_kept[i];
        if (dd_wr[1] && drain_evt_r[1].src == port_t'(i)) dd_r[i] <= dd_new[1];
        else if (dd_wr[0] && drain_evt_r[0].src == port_t'(i)) dd_r[i] <= dd_new[0];
        else dd_r[i] <= dd_kept[i];
        // A transmit is counted by the pipe of its egress port
        if (tx_evt_r[port_pipe(
                port_t'(i)
            )].valid && tx_evt_r[port_pipe(
                port_t'(i)
            )].port == port_t'(i))
          tx_r[i] <= tx_new[port_pipe(port_t'(i))];
        else tx_r[i] <= tx_kept[i];
      end
      for (int c = 0; c < STAT_ERR_CTRS; c++) begin
        err_r[c] <= err_take[c] ? ER_W'(err_inc_r[c]) : err_r[c] + ER_W'(err_inc_r[c]);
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
  assign unused_in = ^{fate_evt_r, tx_evt_r, drain_evt_r};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // No accumulator reaches its maximum before its row's slot
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_acc_check
    a_frames_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      &fate_r[i].rx_f == 1'b0 && &fate_r[i].fd_f == 1'b0 && &dd_r[i].f == 1'b0 &&
      &tx_r[i].f == 1'b0);
    a_bytes_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      &fate_r[i].rx_b == 1'b0 && &fate_r[i].fd_b == 1'b0 && &dd_r[i].b == 1'b0 &&
      &tx_r[i].b == 1'b0);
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
