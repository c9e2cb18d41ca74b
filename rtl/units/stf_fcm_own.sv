// Ownership bitmap of stf_fcm (one flop per cell), its lookups, the allocated count, and
// the background popcount sweep that checks the count against the bitmap.

module stf_fcm_own
  import stf_pkg::*;
#(
    parameter int CLR_PORTS = 4,
    parameter int SET_PORTS = 2,
    parameter int SLICE_W   = 64  // bitmap bits counted per cycle
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    // Free check: is each cell owned
    input  cell_ptr_t [CLR_PORTS-1:0]            i_chk_ptr,
    output logic      [CLR_PORTS-1:0]            o_chk_owned,
    // Candidate check: is each bank's cache head owned
    input  logic      [NUM_BANKS-1:0][ROW_W-1:0] i_head_row,
    output logic      [NUM_BANKS-1:0]            o_head_owned,
    // Updates
    input  logic      [CLR_PORTS-1:0]            i_clr_valid,
    input  cell_ptr_t [CLR_PORTS-1:0]            i_clr_ptr,
    input  logic      [SET_PORTS-1:0]            i_set_valid,
    input  cell_ptr_t [SET_PORTS-1:0]            i_set_ptr,
    // Allocated cells and the sweep result
    output cnt_t                                 o_alloc_cnt,
    output logic                                 o_audit_err,
    output logic                                 o_audit_pass   // a sweep pass compared
);

  localparam int NUM_SLICES = NUM_CELLS / SLICE_W;
  localparam int SLICE_IDX_W = $clog2(NUM_SLICES);
  localparam int POP_W = $clog2(SLICE_W + 1);
  localparam int SLICE_BIT_W = $clog2(SLICE_W);
  localparam int DELTA_W = 4;  // -CLR_PORTS .. +SET_PORTS

  // Bitmap in slices: slice = cell pointer high bits, bit = low bits
  logic [SLICE_W-1:0] bitmap_r[NUM_SLICES];
  logic [SLICE_W-1:0] bitmap_nxt[NUM_SLICES];
  cnt_t alloc_cnt_r;
  cnt_t alloc_cnt_nxt;

  // Sweep pipeline: slice sampled, slice counted, count accumulated
  logic [SLICE_IDX_W-1:0] scan_r;
  logic [SLICE_W-1:0] slice_r;
  logic slice_first_r;
  logic slice_last_r;
  logic [POP_W-1:0] pop_r;
  logic pop_first_r;
  logic pop_last_r;
  logic pop_valid_r;
  logic slice_valid_r;
  cnt_t acc_r;
  logic signed [SCNT_W-1:0] corr_r;  // updates behind the scan since the sweep began
  logic signed [SCNT_W-1:0] corr_hold_r;  // corrections of the last finished sweep
  cnt_t alloc_hold_r;  // allocated count at the end of that sweep
  logic audit_err_r;
  logic audit_pass_r;

  logic signed [DELTA_W-1:0] delta;
  logic signed [SCNT_W-1:0] corr_sum;
  logic [POP_W-1:0] slice_pop;
  cnt_t sweep_total;
  logic sweep_mismatch;

  // ---------------------------------------------------------------------------
  // Lookups
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int k = 0; k < CLR_PORTS; k++) begin
      o_chk_owned[k] = bitmap_r[i_chk_ptr[k][CELL_W-1-:SLICE_IDX_W]][i_chk_ptr[k][SLICE_BIT_W-1:0]];
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      cell_ptr_t ptr;
      ptr = '{row: i_head_row[b], bank: BANK_W'(b)};
      o_head_owned[b] = bitmap_r[ptr[CELL_W-1-:SLICE_IDX_W]][ptr[SLICE_BIT_W-1:0]];
    end
  end

  // ---------------------------------------------------------------------------
  // Updates: a cleared and a set cell are never the same (a set cell is a checked
  // candidate, whose bit is clear)
  // ---------------------------------------------------------------------------
  always_comb begin
    bitmap_nxt = bitmap_r;
    alloc_cnt_nxt = alloc_cnt_r;
    for (int k = 0; k < CLR_PORTS; k++) begin
      if (i_clr_valid[k]) begin
        bitmap_nxt[i_clr_ptr[k][CELL_W-1-:SLICE_IDX_W]][i_clr_ptr[k][SLICE_BIT_W-1:0]] = 1'b0;
        alloc_cnt_nxt = alloc_cnt_nxt - cnt_t'(1);
      end
    end
    for (int p = 0; p < SET_PORTS; p++) begin
      if (i_set_valid[p]) begin
        bitmap_nxt[i_set_ptr[p][CELL_W-1-:SLICE_IDX_W]][i_set_ptr[p][SLICE_BIT_W-1:0]] = 1'b1;
        alloc_cnt_nxt = alloc_cnt_nxt + cnt_t'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_SLICES; s++) bitmap_r[s] <= '0;
      alloc_cnt_r <= '0;
    end else begin
      bitmap_r <= bitmap_nxt;
      alloc_cnt_r <= alloc_cnt_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Sweep. The slice of scan_r is sampled before this cycle's updates, so updates at or
  // behind the scan are added as corrections.
  // ---------------------------------------------------------------------------
  always_comb begin
    delta = '0;
    for (int k = 0; k < CLR_PORTS; k++) begin
      if (i_clr_valid[k] && (i_clr_ptr[k][CELL_W-1-:SLICE_IDX_W] <= scan_r)) begin
        delta = delta - DELTA_W'(1);
      end
    end
    for (int p = 0; p < SET_PORTS; p++) begin
      if (i_set_valid[p] && (i_set_ptr[p][CELL_W-1-:SLICE_IDX_W] <= scan_r)) begin
        delta = delta + DELTA_W'(1);
      end
    end
  end

  assign corr_sum = ((scan_r == '0) ? '0 : corr_r) + SCNT_W'(delta);

  always_comb begin
    slice_pop = '0;
    for (int i = 0; i < SLICE_W; i++) slice_pop = slice_pop + POP_W'(slice_r[i]);
  end

  assign sweep_total = acc_r + cnt_t'(pop_r);
  assign sweep_mismatch = pop_valid_r && pop_last_r && ($signed(
      {1'b0, sweep_total}
  ) + corr_hold_r != $signed(
      {1'b0, alloc_hold_r}
  ));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_r <= '0;
      slice_r <= '0;
      slice_valid_r <= 1'b0;
      slice_first_r <= 1'b0;
      slice_last_r <= 1'b0;
      pop_r <= '0;
      pop_valid_r <= 1'b0;
      pop_first_r <= 1'b0;
      pop_last_r <= 1'b0;
      acc_r <= '0;
      corr_r <= '0;
      corr_hold_r <= '0;
      alloc_hold_r <= '0;
      audit_err_r <= 1'b0;
      audit_pass_r <= 1'b0;
    end else begin
      scan_r <= scan_r + SLICE_IDX_W'(1);
      slice_r <= bitmap_r[scan_r];
      slice_valid_r <= 1'b1;
      slice_first_r <= (scan_r == '0);
      slice_last_r <= (scan_r == '1);
      pop_r <= slice_pop;
      pop_valid_r <= slice_valid_r;
      pop_first_r <= slice_first_r;
      pop_last_r <= slice_last_r;
      if (pop_valid_r) acc_r <= (pop_first_r ? '0 : acc_r) + cnt_t'(pop_r);
      corr_r <= corr_sum;
      if (scan_r == '1) begin
        corr_hold_r  <= corr_sum;
        alloc_hold_r <= alloc_cnt_nxt;
      end
      audit_err_r  <= sweep_mismatch;
      audit_pass_r <= pop_valid_r && pop_last_r;
    end
  end

  assign o_alloc_cnt  = alloc_cnt_r;
  assign o_audit_err  = audit_err_r;
  assign o_audit_pass = audit_pass_r;

`ifndef SYNTHESIS
  for (genvar p = 0; p < SET_PORTS; p++) begin : g_set_chk
    a_no_alloc_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_set_valid[p] |-> !bitmap_r[i_set_ptr[p][CELL_W-1-:SLICE_IDX_W]][i_set_ptr[p][SLICE_BIT_W-1:0]]);
  end
  for (genvar k = 0; k < CLR_PORTS; k++) begin : g_clr_chk
    a_no_free_unowned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clr_valid[k] |-> bitmap_r[i_clr_ptr[k][CELL_W-1-:SLICE_IDX_W]][i_clr_ptr[k][SLICE_BIT_W-1:0]]);
  end
  a_sweep_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slice_first_r |-> !slice_last_r);
`endif

endmodule
