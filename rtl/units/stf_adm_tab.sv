// Counter table of stf_adm in flops: per-entry increments (the +1 cell charges) and
// update lanes that each read one entry, apply their same-index group's cells, write it.
// The lanes come from flops; the increment is added last, per entry, as it comes late.

module stf_adm_tab
  import stf_pkg::*;
#(
    parameter int               ENTRIES      = 2,
    parameter int               IDX_W        = 1,
    parameter int               W            = 8,    // counter width
    parameter int               LANES        = 1,
    parameter int               INC_W        = 1,    // per-entry increment of the cycle
    parameter logic [LANES-1:0] ADD_LANES    = '0,   // lanes that add their cells, else subtract
    // lanes whose cells fit CCNT_W bits (one frame or packet; not a queue cut)
    parameter logic [LANES-1:0] NARROW_LANES = '0,
    // the increment comes late: each entry precomputes every sum and the increment selects
    parameter bit               LATE_INC     = 1'b0
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic [ENTRIES-1:0][INC_W-1:0] i_inc,
    input  logic [  LANES-1:0]            i_lane_valid,
    input  logic [  LANES-1:0][IDX_W-1:0] i_lane_idx,
    input  logic [  LANES-1:0][    W-1:0] i_lane_n,
    output logic [ENTRIES-1:0][    W-1:0] o_cnt,
    // The values the cycle writes, for the checks of the enclosing block
    output logic [ENTRIES-1:0][    W-1:0] o_cnt_nxt
);

  typedef logic [W:0] sum_t;  // counter plus the group's deltas, modulo 2^(W+1)

  logic [ENTRIES-1:0][W-1:0] cnt_r;

  logic [LANES-1:0] leader;
  logic [LANES-1:0][LANES-1:0] member;

  stf_adm_grp #(
      .LANES(LANES),
      .IDX_W(IDX_W)
  ) u_grp (
      .i_active(i_lane_valid),
      .i_idx   (i_lane_idx),
      .o_leader(leader),
      .o_member(member)
  );

  // Lane l: entry + the cells of the lanes of its index. Added and subtracted cells are
  // summed apart, unsigned and as narrow as the lanes allow.
  logic [LANES-1:0][W-1:0] lane_n;
  sum_t [LANES-1:0] lane_add;
  sum_t [LANES-1:0] lane_sub;
  sum_t [LANES-1:0] lane_sum;

  always_comb begin
    logic [W-1:0] cells;
    for (int j = 0; j < LANES; j++) begin
      lane_n[j] = NARROW_LANES[j] ? W'(i_lane_n[j][CCNT_W-1:0]) : i_lane_n[j];
    end
    for (int l = 0; l < LANES; l++) begin
      lane_add[l] = '0;
      lane_sub[l] = '0;
      for (int j = l; j < LANES; j++) begin
        cells = lane_n[j] & {W{member[l][j]}};
        if (ADD_LANES[j]) lane_add[l] = lane_add[l] + sum_t'(cells);
        else lane_sub[l] = lane_sub[l] + sum_t'(cells);
      end
      lane_sum[l] = sum_t'(cnt_r[i_lane_idx[l]]) + lane_add[l] - lane_sub[l];
    end
  end

  // Write-back: the leader of an entry's index, else the entry itself, plus its increment
  logic [ENTRIES-1:0][LANES-1:0] sel;
  logic [ENTRIES-1:0] lane_we;
  logic [ENTRIES-1:0][W-1:0] lane_wdata;
  logic [ENTRIES-1:0][W-1:0] base;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      lane_wdata[e] = '0;
      for (int l = 0; l < LANES; l++) begin
        sel[e][l] = leader[l] && (i_lane_idx[l] == IDX_W'(e));
        lane_wdata[e] = lane_wdata[e] | (W'(lane_sum[l]) & {W{sel[e][l]}});
      end
      lane_we[e] = sel[e] != '0;
      base[e] = lane_we[e] ? lane_wdata[e] : cnt_r[e];
      if (LATE_INC) begin
        o_cnt_nxt[e] = base[e];
        for (int k = 1; k < (1 << INC_W); k++) begin
          if (i_inc[e] == INC_W'(k)) o_cnt_nxt[e] = base[e] + W'(k);
        end
      end else begin
        o_cnt_nxt[e] = base[e] + W'(i_inc[e]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_r <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (lane_we[e] || i_inc[e] != '0) cnt_r[e] <= o_cnt_nxt[e];
      end
    end
  end

  assign o_cnt = cnt_r;

`ifndef SYNTHESIS
  for (genvar j = 0; j < LANES; j++) begin : g_assert_lane
    if (NARROW_LANES[j]) begin : g_narrow
      a_narrow :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_lane_valid[j] |-> i_lane_n[j] <= W'(MAX_FRAME_CELLS));
    end
  end

  logic [ENTRIES-1:0] writers_bad;
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) writers_bad[e] = !$onehot0(sel[e]);
  end

  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) writers_bad == '0);
`endif

endmodule
