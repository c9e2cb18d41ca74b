// Congestion verdicts on egress depth U[q]: WRED and ECN (stf_cng_wred), verdicts
// registered one cycle after the evaluation; the unit's register window.

module stf_cng
  import stf_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  cfg_t                      i_cfg,
    input  logic     [CNG_POINTS-1:0] i_valid,
    input  queue_t   [CNG_POINTS-1:0] i_queue,
    input  cnt_t     [CNG_POINTS-1:0] i_depth,
    output logic     [CNG_POINTS-1:0] o_mark,
    output logic     [CNG_POINTS-1:0] o_drop,
    // Register window (interface specification, "Register map")
    input  csr_req_t                  i_csr_req,
    output csr_rsp_t                  o_csr_rsp
);

  csr_rsp_t wred_csr_rsp;
  logic     unused_cfg;

  assign unused_cfg = ^i_cfg;

  stf_cng_wred u_wred (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_valid),
      .i_queue  (i_queue),
      .i_depth  (i_depth),
      .o_mark   (o_mark),
      .o_drop   (o_drop),
      .i_csr_req(i_csr_req),
      .o_csr_rsp(wred_csr_rsp)
  );

  // Each part answers only its own addresses
  assign o_csr_rsp.hit   = wred_csr_rsp.hit;
  assign o_csr_rsp.err   = wred_csr_rsp.err;
  assign o_csr_rsp.rdata = wred_csr_rsp.rdata;

`ifndef SYNTHESIS
  a_answer_in_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_csr_rsp.hit |-> i_csr_req.setup);
`endif

endmodule
