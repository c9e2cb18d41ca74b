// Property harness of stf_mcr_rc for SymbiYosys and Verilator: a shadow count of a
// symbolic packet kept from the update ports, a caller that walks reported packets, and
// the checks.

module stf_mcr_rc_fv
  import stf_pkg::*;
#(
    parameter int NSRC = 1 + NUM_PIPES,  // as in stf_mcr: replication, two completions
    parameter int SPAN_W = PKT_W  // packets used: the first 2^SPAN_W table entries
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input pkt_t                          i_sym,         // symbolic packet, taken in reset
    input logic         [NSRC-1:0]       i_valid,
    input pkt_t         [NSRC-1:0]       i_pkt,
    input mc_rc_delta_t [NSRC-1:0]       i_delta,
    input logic         [NSRC-1:0]       i_cand,
    input logic                          i_walk_valid,
    input pkt_t                          i_walk_pkt
);

  localparam int RC_MAX = (1 << MC_RC_W) - 1;

  logic [NSRC-1:0] zero_valid;
  logic [NSRC-1:0][PKT_W-1:0] zero_pkt;
  pkt_t [NSRC-1:0] pkt;
  pkt_t walk_pkt;

  // Formal runs use a span of the table: the entries are alike, and a narrow index lets
  // the tools drop the ones no update can reach
  always_comb begin
    for (int s = 0; s < NSRC; s++) pkt[s] = pkt_t'(i_pkt[s][SPAN_W-1:0]);
    walk_pkt = pkt_t'(i_walk_pkt[SPAN_W-1:0]);
  end

  stf_mcr_rc #(
      .NSRC(NSRC)
  ) u_rc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_valid),
      .i_pkt       (pkt),
      .i_delta     (i_delta),
      .i_cand      (i_cand),
      .o_zero_valid(zero_valid),
      .o_zero_pkt  (zero_pkt),
      .i_walk_valid(i_walk_valid),
      .i_walk_pkt  (walk_pkt)
  );

  // ---------------------------------------------------------------------------
  // Shadow of the symbolic packet: the sum of the deltas applied to it, and whether it
  // was reported at zero and waits for its walk
  // ---------------------------------------------------------------------------
  pkt_t sym_r;
  int sym_cnt_r;
  logic pend_r;
  int sym_cnt_new;
  logic sym_upd;
  logic sym_upd_plain;  // updated by a lane without i_cand
  logic sym_walk;
  int sym_reports;
  logic [MC_RC_W-1:0] unit_cnt;

  always_comb begin
    sym_cnt_new = sym_cnt_r;
    sym_upd = 1'b0;
    sym_upd_plain = 1'b0;
    sym_reports = 0;
    for (int s = 0; s < NSRC; s++) begin
      if (i_valid[s] && (pkt[s] == sym_r)) begin
        sym_cnt_new = sym_cnt_new + int'(i_delta[s]);
        sym_upd = 1'b1;
        if (!i_cand[s]) sym_upd_plain = 1'b1;
      end
      if (zero_valid[s] && (zero_pkt[s] == sym_r)) sym_reports = sym_reports + 1;
    end
  end

  assign sym_walk = i_walk_valid && (walk_pkt == sym_r);
  assign unit_cnt = u_rc.count[sym_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sym_r <= pkt_t'(i_sym[SPAN_W-1:0]);
      sym_cnt_r <= 0;
      pend_r <= 1'b0;
    end else begin
      sym_cnt_r <= sym_cnt_new;
      if (sym_walk) pend_r <= 1'b0;
      else if (sym_upd && (sym_cnt_new == 0)) pend_r <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Caller contract (stf_mcr): the count stays in 0 .. 2^MC_RC_W - 1; an update that may
  // end at zero carries i_cand; a packet at zero gets no update until its walk, and the
  // walker takes only packets that were reported
  // ---------------------------------------------------------------------------
  m_rc_range :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    (sym_cnt_new >= 0) && (sym_cnt_new <= RC_MAX));
  m_rc_cand :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !sym_upd_plain || (sym_cnt_new != 0));
  m_rc_pend_quiet :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !pend_r || !sym_upd);
  m_rc_walk_reported :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !sym_walk || pend_r);

  // ---------------------------------------------------------------------------
  // Properties: one boolean each, for Yosys and Verilator alike
  // ---------------------------------------------------------------------------
  // The count is the sum of the applied deltas
  p_rc_count_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(unit_cnt) == sym_cnt_r);
  // Reaching zero is reported once, on one lane
  p_rc_zero_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(sym_upd && (sym_cnt_new == 0)) || (sym_reports == 1));
  // A report names the packet only in a cycle that brings it to zero
  p_rc_zero_only_at_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (sym_reports == 0) || (sym_upd && (sym_cnt_new == 0)));
  // A lane reports only its own update
  for (genvar s = 0; s < NSRC; s++) begin : g_lane
    p_rc_zero_own_lane :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !zero_valid[s] || (i_valid[s] && i_cand[s] && (zero_pkt[s] == pkt[s])));
  end
  // A reported packet stays at zero until its walk
  p_rc_pend_at_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !pend_r || (sym_cnt_r == 0));
  // A walk of the packet starts only at zero
  p_rc_walk_at_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !sym_walk || (unit_cnt == '0));

  // Reachability: zero from a count above zero, on two lanes at once, and a walk
  c_rc_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    sym_upd && (sym_cnt_new == 0) && (sym_cnt_r > 1));
  c_rc_zero_shared :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (sym_cnt_new == 0) && (sym_cnt_r > 1) && (i_valid[0] && (pkt[0] == sym_r)) &&
        (i_valid[NSRC-1] && (pkt[NSRC-1] == sym_r)));
  c_rc_walk :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sym_walk);

`ifdef FORMAL
  // Reset in the first cycle; free afterwards (reset under traffic)
  logic fv_first_r = 1'b1;
  always_ff @(posedge i_clk) fv_first_r <= 1'b0;
  m_reset_first :
  assume property (@(posedge i_clk) !fv_first_r || !i_rst_n);
`endif

endmodule
