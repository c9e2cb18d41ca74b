// PFC transition counters of the statistics: rises of XOFF and of the received pause
// state per port and TC pend in small counts, swept one port and TC a cycle into a
// counter RAM. A register access takes the sweep's slot and adds its row's pending count.

module stf_csr_pfc
  import stf_pkg::*;
#(
    localparam int ROWS      = NUM_PORTS * NUM_TC,  // row {port, tc}
    localparam int PFC_ROW_W = PORT_W + TC_W,
    localparam int PFC_KINDS = 2                    // fields: XOFF rises, pause rises
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    output logic                             o_clear_done,
    input  logic [NUM_PORTS-1:0][NUM_TC-1:0] i_pfc_xoff,
    input  logic [NUM_PORTS-1:0][NUM_TC-1:0] i_pfc_pause,
    // Register access: a read (i_op_force 0) or a write of one field; the row three
    // cycles after the slot
    output logic                             o_op_ready,
    input  logic                             i_op_valid,
    input  logic [PFC_ROW_W-1:0]             i_op_row,
    input  logic [PFC_KINDS-1:0]             i_op_force,
    input  logic [   STAT_W-1:0]             i_op_force_val,
    output logic [PFC_KINDS-1:0][STAT_W-1:0] o_op_word
);

  localparam int K_XOFF = 0;
  localparam int K_PAUSE = 1;
  // Operations come at least OP_SPACING cycles apart (one access in flight), so a row waits
  // at most GAP cycles between slots; a signal rises at most once in two cycles
  localparam int OP_SPACING = 5;
  localparam int GAP = ROWS + ROWS / (OP_SPACING - 1) + 2;
  localparam int PEND_W = $clog2(GAP / 2 + 3);

  typedef logic [PFC_KINDS-1:0][PEND_W-1:0] pend_row_t;

  logic                                     pfc_done;
  logic      [NUM_PORTS-1:0][   NUM_TC-1:0] xoff_prev_r;
  logic      [NUM_PORTS-1:0][   NUM_TC-1:0] pause_in_r;
  logic      [NUM_PORTS-1:0][   NUM_TC-1:0] pause_prev_r;
  pend_row_t [     ROWS-1:0]                pend_r;
  logic      [     ROWS-1:0][PFC_KINDS-1:0] rise;
  logic      [PFC_ROW_W-1:0]                sweep_row_r;
  logic      [PFC_ROW_W-1:0]                slot_row;
  pend_row_t                                slot_inc;
  logic                                     sweep_valid;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int g = 0; g < NUM_TC; g++) begin
        rise[i*NUM_TC+g][K_XOFF]  = i_pfc_xoff[i][g] && !xoff_prev_r[i][g];
        rise[i*NUM_TC+g][K_PAUSE] = pause_in_r[i][g] && !pause_prev_r[i][g];
      end
    end
  end

  // The slot: an operation's row, else the sweep's; its pending count goes to the RAM
  assign sweep_valid = pfc_done && !i_op_valid;
  assign slot_row = i_op_valid ? i_op_row : sweep_row_r;
  assign slot_inc = pend_r[slot_row];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xoff_prev_r <= '0;
      pause_in_r <= '0;
      pause_prev_r <= '0;
      pend_r <= '0;
      sweep_row_r <= '0;
    end else begin
      xoff_prev_r  <= i_pfc_xoff;
      pause_in_r   <= i_pfc_pause;
      pause_prev_r <= pause_in_r;
      if (sweep_valid) sweep_row_r <= sweep_row_r + 1'b1;  // ROWS is a power of two
      for (int r = 0; r < ROWS; r++) begin
        for (int f = 0; f < PFC_KINDS; f++) begin
          pend_r[r][f] <= ((pfc_done && slot_row == PFC_ROW_W'(r)) ? '0 : pend_r[r][f]) +
              PEND_W'(rise[r][f]);
        end
      end
    end
  end

  stf_csr_ctr #(
      .ROWS  (ROWS),
      .FIELDS(PFC_KINDS),
      .INC_W (PEND_W),
      .SKID  (1'b0)
  ) u_ram (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_clear_done  (pfc_done),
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

  assign o_clear_done = pfc_done;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if ((1 << PFC_ROW_W) != ROWS) begin : g_rows_check
    $error("stf_csr_pfc: the sweep wraps at a power of two");
  end

`ifndef SYNTHESIS
  // Pending rises never wrap before their row's slot
  for (genvar r = 0; r < ROWS; r++) begin : g_pend_check
    for (genvar f = 0; f < PFC_KINDS; f++) begin : g_field
      a_pend_bound :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        int'(pend_r[r][f]) < (1 << PEND_W) - 1);
    end
  end
  a_op_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_op_valid |=> !i_op_valid [* OP_SPACING - 1]);
`endif

endmodule
