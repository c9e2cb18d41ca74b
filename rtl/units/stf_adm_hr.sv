// HR table of stf_adm in flops: HEADROOM cells per lossless slot. Lossless releases take
// HEADROOM first, as it stood at the start of the cycle; a HEADROOM charge adds after it.

module stf_adm_hr
  import stf_pkg::*;
#(
    parameter int ENTRIES = 2,
    parameter int IDX_W = 1,
    parameter int W = CNT_W,  // HR width: HR never reaches 2^W (asserted by the enclosing block)
    parameter int LANES = 1,
    // lanes whose cells fit CCNT_W bits (one frame; not a queue cut)
    parameter logic [LANES-1:0] NARROW_LANES = '0
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic [ENTRIES-1:0]            i_inc,         // HEADROOM charge to the PG
    input  logic [  LANES-1:0]            i_lane_valid,  // lossless release
    input  logic [  LANES-1:0][IDX_W-1:0] i_lane_idx,
    input  cnt_t [  LANES-1:0]            i_lane_n,
    output logic [ENTRIES-1:0][    W-1:0] o_hr,
    // Cells each group leader takes from HEADROOM, min(HR, the group's cells); 0 elsewhere
    output logic [  LANES-1:0][    W-1:0] o_take,
    output logic [ENTRIES-1:0][    W-1:0] o_hr_nxt
);

  // HR - released, signed at CNT_W + 1 bits: a cycle's lossless releases of one PG never
  // pass its P (asserted in stf_adm_pg)
  typedef logic signed [CNT_W:0] sum_t;
  typedef logic [W-1:0] hr_t;

  hr_t [ENTRIES-1:0] hr_r;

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

  // max(0, HR - released) per lane; the entry's HEADROOM charge is added after the
  // write-back select, as it comes late
  hr_t  [LANES-1:0] lane_hr;
  sum_t [LANES-1:0] lane_rel;
  sum_t [LANES-1:0] lane_keep;
  hr_t  [LANES-1:0] lane_new;

  cnt_t [LANES-1:0] lane_n;

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      lane_n[j] = NARROW_LANES[j] ? cnt_t'(i_lane_n[j][CCNT_W-1:0]) : i_lane_n[j];
    end
    for (int l = 0; l < LANES; l++) begin
      lane_hr[l]  = hr_r[i_lane_idx[l]];
      lane_rel[l] = '0;
      for (int j = l; j < LANES; j++) begin
        lane_rel[l] = lane_rel[l] + sum_t'({1'b0, lane_n[j] & {CNT_W{member[l][j]}}});
      end
      lane_keep[l] = sum_t'({1'b0, CNT_W'(lane_hr[l])}) - lane_rel[l];
      lane_new[l] = (lane_keep[l] < 0) ? '0 : hr_t'(lane_keep[l]);
      o_take[l] = '0;  // min(HR, released) <= HR fits W bits
      if (leader[l]) o_take[l] = (lane_keep[l] < 0) ? lane_hr[l] : hr_t'(lane_rel[l]);
    end
  end

  // Write-back: the leader of an entry's index, else the entry itself, plus its HEADROOM
  // charge
  logic [ENTRIES-1:0][LANES-1:0] sel;
  logic [ENTRIES-1:0] lane_we;
  hr_t [ENTRIES-1:0] lane_wdata;
  hr_t [ENTRIES-1:0] base;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      lane_wdata[e] = '0;
      for (int l = 0; l < LANES; l++) begin
        sel[e][l] = leader[l] && (i_lane_idx[l] == IDX_W'(e));
        lane_wdata[e] = lane_wdata[e] | (lane_new[l] & {W{sel[e][l]}});
      end
      lane_we[e]  = sel[e] != '0;
      base[e]     = lane_we[e] ? lane_wdata[e] : hr_r[e];
      o_hr_nxt[e] = base[e] + hr_t'(i_inc[e]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hr_r <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (lane_we[e] || i_inc[e]) hr_r[e] <= o_hr_nxt[e];
      end
    end
  end

  assign o_hr = hr_r;

`ifndef SYNTHESIS
  for (genvar j = 0; j < LANES; j++) begin : g_assert_lane
    if (NARROW_LANES[j]) begin : g_narrow
      a_narrow :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_lane_valid[j] |-> i_lane_n[j] <= cnt_t'(MAX_FRAME_CELLS));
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
