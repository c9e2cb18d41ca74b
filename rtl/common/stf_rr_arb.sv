// Round-robin arbiter: one grant among N requests; the priority moves past the
// granted requester when i_advance is high.

module stf_rr_arb #(
    parameter int N = 4,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_req,
    input  logic             i_advance,
    output logic [    N-1:0] o_gnt,
    output logic [IDX_W-1:0] o_gnt_idx,
    output logic             o_gnt_valid
);

  localparam int PAD_N = 1 << IDX_W;  // requests padded to a power of two for the trees

  logic [IDX_W-1:0] next_r;  // highest-priority requester
  logic [N-1:0] at_or_after;  // thermometer mask from next_r
  logic [IDX_W:0] hi_pick;  // {valid, index}: first request at or after next_r
  logic [IDX_W:0] lo_pick;  // first request from 0

  // Lowest set bit by a binary tree of (valid, index) nodes: log2(N) levels of 2:1 muxes
  function automatic logic [IDX_W:0] first_one(input logic [N-1:0] bits);
    logic [PAD_N-1:0] valid;
    logic [PAD_N-1:0][IDX_W-1:0] index;
    valid = PAD_N'(bits);
    index = '0;
    for (int level = 0; level < IDX_W; level++) begin
      for (int j = 0; j < (PAD_N >> (level + 1)); j++) begin
        logic left_valid;
        left_valid = valid[2*j];
        index[j]   = left_valid ? index[2*j] : (index[2*j+1] | IDX_W'(1 << level));
        valid[j]   = left_valid || valid[2*j+1];
      end
    end
    return {valid[0], index[0]};
  endfunction

  always_comb begin
    for (int i = 0; i < N; i++) at_or_after[i] = (IDX_W'(i) >= next_r);
    hi_pick = first_one(i_req & at_or_after);
    lo_pick = first_one(i_req);
    o_gnt_valid = lo_pick[IDX_W];
    o_gnt_idx = hi_pick[IDX_W] ? hi_pick[IDX_W-1:0] : lo_pick[IDX_W-1:0];
    o_gnt = '0;
    for (int i = 0; i < N; i++) o_gnt[i] = o_gnt_valid && (o_gnt_idx == IDX_W'(i));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_r <= '0;
    end else if (i_advance && o_gnt_valid) begin
      next_r <= (int'(o_gnt_idx) == N - 1) ? '0 : o_gnt_idx + 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_gnt));
  a_subset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_gnt & ~i_req) == '0);
  a_grant_if_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_req != '0) |-> o_gnt_valid);
  a_pointer_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(next_r) < N);
`endif

endmodule
