// Round-robin arbiter: one grant among N requests; the priority moves past the
// granted requester when i_advance is high.

module stf_rr_arb #(
  parameter int N = 4,
  localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic [N-1:0]     i_req,
  input  logic             i_advance,
  output logic [N-1:0]     o_gnt,
  output logic [IDX_W-1:0] o_gnt_idx,
  output logic             o_gnt_valid
);

  logic [IDX_W-1:0] next_r;  // highest-priority requester

  always_comb begin
    int idx;
    o_gnt = '0;
    o_gnt_idx = '0;
    o_gnt_valid = 1'b0;
    for (int k = 0; k < N; k++) begin
      idx = int'(next_r) + k;
      if (idx >= N) idx -= N;
      if (!o_gnt_valid && i_req[idx]) begin
        o_gnt_valid = 1'b1;
        o_gnt_idx = IDX_W'(idx);
        o_gnt[idx] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_r <= '0;
    end else if (i_advance && o_gnt_valid) begin
      next_r <= (int'(o_gnt_idx) == N - 1) ? '0 : o_gnt_idx + 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_onehot : assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_gnt));
  a_subset : assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_gnt & ~i_req) == '0);
  a_grant_if_req : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_req != '0) |-> o_gnt_valid);
`endif

endmodule
