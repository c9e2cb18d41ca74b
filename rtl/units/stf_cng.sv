// Congestion: WRED and ECN verdicts on egress depth U[q] (stf_cng_wred) and the PFC
// watchdog per unicast queue (stf_cng_wd), with their register windows.

module stf_cng
  import stf_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  port_map_t                            i_port_en,  // PORT_EN
    input  tc_map_t                              i_lossless_tc,  // LOSSLESS_TC
    input  logic     [    NUM_TC-1:0][QPP_W-1:0] i_tc_qmap,  // TC_QMAP
    input  logic     [CNG_POINTS-1:0]            i_valid,
    input  queue_t   [CNG_POINTS-1:0]            i_queue,
    input  cnt_t     [CNG_POINTS-1:0]            i_depth,
    output logic     [CNG_POINTS-1:0]            o_mark,
    output logic     [CNG_POINTS-1:0]            o_drop,
    // PFC watchdog: pause state and the unicast queues' heads (ready, lossless, TC) in,
    // storm state and events out
    input  logic     [ NUM_PORTS-1:0][NUM_TC-1:0] i_pause,
    input  logic     [NUM_UC_QUEUES-1:0]         i_q_ready,
    input  logic     [NUM_UC_QUEUES-1:0]         i_q_lossless,
    input  tc_t      [NUM_UC_QUEUES-1:0]         i_q_tc,
    output ucq_map_t                             o_storm,
    output wd_evt_t                              o_wd_evt,
    // Register window (interface specification, "Register map")
    input  csr_req_t                             i_csr_req,
    output csr_rsp_t                             o_csr_rsp
);

  csr_req_t csr_req_r;  // the parts decode a registered request
  csr_rsp_t wred_csr_rsp;
  csr_rsp_t wd_csr_rsp;
  csr_rsp_t csr_rsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      csr_req_r <= '0;
      csr_rsp_r <= '0;
    end else begin
      csr_req_r <= i_csr_req;
      // The two windows are disjoint: at most one part hits
      csr_rsp_r <= wred_csr_rsp | wd_csr_rsp;
    end
  end

  stf_cng_wred u_wred (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_valid),
      .i_queue  (i_queue),
      .i_depth  (i_depth),
      .o_mark   (o_mark),
      .o_drop   (o_drop),
      .i_csr_req(csr_req_r),
      .o_csr_rsp(wred_csr_rsp)
  );

  stf_cng_wd u_wd (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_port_en(i_port_en),
      .i_lossless_tc(i_lossless_tc),
      .i_tc_qmap(i_tc_qmap),
      .i_pause  (i_pause),
      .i_q_ready   (i_q_ready),
      .i_q_lossless(i_q_lossless),
      .i_q_tc      (i_q_tc),
      .o_storm  (o_storm),
      .o_evt    (o_wd_evt),
      .i_csr_req(csr_req_r),
      .o_csr_rsp(wd_csr_rsp)
  );

  assign o_csr_rsp = csr_rsp_r;

`ifndef SYNTHESIS
  a_answer_lat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_csr_rsp.hit |-> $past(i_csr_req.setup, CSR_RSP_LAT));
  a_one_part_hits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(wred_csr_rsp.hit && wd_csr_rsp.hit));
`endif

endmodule
