// PFC transition counters of the statistics: rises of XOFF and of the received pause
// state per port and TC pend in small counts, swept one port a cycle into a counter RAM.

module stf_csr_pfc
  import stf_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    output logic                               o_clear_done,
    input  logic  [ NUM_PORTS-1:0][NUM_TC-1:0] i_pfc_xoff,
    input  logic  [ NUM_PORTS-1:0][NUM_TC-1:0] i_pfc_pause,
    // Register read: the port's row the next cycle
    input  logic                               i_rd_valid,
    input  port_t                              i_rd_port,
    output logic  [PFC_FIELDS-1:0][STAT_W-1:0] o_rd_data
);

  localparam int PEND_W = $clog2(NUM_PORTS + 1);  // rises between two sweeps of a port

  logic                                               pfc_done;

  logic  [ NUM_PORTS-1:0][    NUM_TC-1:0]             xoff_prev_r;
  logic  [ NUM_PORTS-1:0][    NUM_TC-1:0]             pause_in_r;
  logic  [ NUM_PORTS-1:0][    NUM_TC-1:0]             pause_prev_r;
  logic  [ NUM_PORTS-1:0][PFC_FIELDS-1:0][PEND_W-1:0] pend_r;
  logic  [ NUM_PORTS-1:0][PFC_FIELDS-1:0]             rise;
  port_t                                              sweep_port_r;
  logic  [PFC_FIELDS-1:0][    PEND_W-1:0]             sweep_inc;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int g = 0; g < NUM_TC; g++) begin
        rise[i][g] = i_pfc_xoff[i][g] && !xoff_prev_r[i][g];
        rise[i][NUM_TC+g] = pause_in_r[i][g] && !pause_prev_r[i][g];
      end
    end
    sweep_inc = pend_r[sweep_port_r];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xoff_prev_r <= '0;
      pause_in_r <= '0;
      pause_prev_r <= '0;
      pend_r <= '0;
      sweep_port_r <= '0;
    end else begin
      xoff_prev_r  <= i_pfc_xoff;
      pause_in_r   <= i_pfc_pause;
      pause_prev_r <= pause_in_r;
      if (pfc_done)
        sweep_port_r <= (int'(sweep_port_r) == NUM_PORTS - 1) ? '0 : sweep_port_r + 1'b1;
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int f = 0; f < PFC_FIELDS; f++) begin
          pend_r[i][f] <= ((pfc_done && sweep_port_r == port_t'(i)) ? '0 : pend_r[i][f]) +
              PEND_W'(rise[i][f]);
        end
      end
    end
  end

  stf_csr_ctr #(
      .ROWS  (NUM_PORTS),
      .FIELDS(PFC_FIELDS),
      .INC_W (PEND_W)
  ) u_ram (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_clear_done(pfc_done),
      .i_evt_valid (pfc_done),
      .i_evt_row   (sweep_port_r),
      .i_evt_inc   (sweep_inc),
      .i_rd_valid  (i_rd_valid),
      .i_rd_row    (i_rd_port),
      .o_rd_data   (o_rd_data)
  );

  assign o_clear_done = pfc_done;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Pending rises never wrap before their sweep
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_pend_check
    for (genvar f = 0; f < PFC_FIELDS; f++) begin : g_field
      a_pend_bound :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        int'(pend_r[i][f]) < (1 << PEND_W) - 1);
    end
  end
  a_sweep_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(sweep_port_r) < NUM_PORTS);
`endif

endmodule
