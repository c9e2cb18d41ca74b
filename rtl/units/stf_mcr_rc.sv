// Refcount table of stf_mcr: one counter per packet entry in flops, several signed
// updates a cycle; reports each packet whose count reaches zero once.

module stf_mcr_rc
  import stf_pkg::*;
#(
    parameter int NSRC = 3  // updaters; an earlier one reports a shared zero
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic         [NSRC-1:0]            i_valid,
    input  pkt_t         [NSRC-1:0]            i_pkt,
    input  mc_rc_delta_t [NSRC-1:0]            i_delta,
    input  logic         [NSRC-1:0]            i_cand,        // this update may end at zero
    output logic         [NSRC-1:0]            o_zero_valid,
    output logic         [NSRC-1:0][PKT_W-1:0] o_zero_pkt,
    // A walk starts only on a packet at zero
    input  logic                               i_walk_valid,
    input  pkt_t                               i_walk_pkt
);

  logic         [MC_RC_W-1:0] count     [MC_PKTS];
  mc_rc_delta_t [   NSRC-1:0] count_new;

  // New count of each updated packet, all of this cycle's updates included
  always_comb begin
    for (int s = 0; s < NSRC; s++) begin
      logic dup;
      count_new[s] = mc_rc_delta_t'(count[i_pkt[s]]);
      dup = 1'b0;
      for (int t = 0; t < NSRC; t++) begin
        if (i_valid[t] && (i_pkt[t] == i_pkt[s])) begin
          count_new[s] = count_new[s] + i_delta[t];
          if (t < s) dup = 1'b1;
        end
      end
      o_zero_valid[s] = i_valid[s] && i_cand[s] && (count_new[s] == '0) && !dup;
      o_zero_pkt[s]   = i_pkt[s];
    end
  end

  for (genvar i = 0; i < MC_PKTS; i++) begin : g_entry
    logic         [MC_RC_W-1:0] count_r;
    mc_rc_delta_t               delta;

    always_comb begin
      delta = '0;
      for (int s = 0; s < NSRC; s++) begin
        if (i_valid[s] && (i_pkt[s] == pkt_t'(i))) delta = delta + i_delta[s];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) count_r <= '0;
      else count_r <= MC_RC_W'(mc_rc_delta_t'(count_r) + delta);
    end

    assign count[i] = count_r;
  end

`ifndef SYNTHESIS
  for (genvar s = 0; s < NSRC; s++) begin : g_chk
    a_rc_not_negative :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid[s] |-> (count_new[s] >= 0));
    a_rc_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid[s] |-> (count_new[s] < mc_rc_delta_t'(1 << MC_RC_W)));
  end
  logic walk_touched;
  always_comb begin
    walk_touched = 1'b0;
    for (int s = 0; s < NSRC; s++) walk_touched |= i_valid[s] && (i_pkt[s] == i_walk_pkt);
  end
  a_walk_at_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_walk_valid |-> (count[i_walk_pkt] == '0) && !walk_touched);
`endif

endmodule
