// Congestion verdicts on egress depth U[q]. First form: ECN marking at a per-queue
// threshold, verdict registered one cycle after the evaluation; WRED drop is 0.

module stf_cng
  import stf_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  cfg_t         i_cfg,
    input  logic   [3:0] i_valid,
    input  queue_t [3:0] i_queue,
    input  cnt_t   [3:0] i_depth,
    output logic   [3:0] o_mark,
    output logic   [3:0] o_drop,
    // PFC watchdog: pause state and queue heads in, storm state and events out
    input  logic     [NUM_PORTS-1:0][NUM_TC-1:0] i_pause,
    input  logic     [NUM_QUEUES-1:0] i_q_ready,
    input  info_t    [NUM_QUEUES-1:0] i_q_head,
    output ucq_map_t                  o_storm,
    output wd_evt_t                   o_wd_evt,
    // Register window (interface specification, "Register map")
    input  csr_req_t     i_csr_req,
    output csr_rsp_t     o_csr_rsp
);

  localparam int NUM_POINTS = 4;  // 0/1: SOP of each pipe, 2/3: multicast copies

  logic [NUM_POINTS-1:0] mark;
  logic [NUM_POINTS-1:0] mark_r;
  logic unused_cfg;  // ECN fields only

  csr_rsp_t ecn_csr_rsp;
  csr_rsp_t wd_csr_rsp;

  assign unused_cfg  = ^i_cfg ^ ^i_csr_req;
  assign ecn_csr_rsp = '0;  // no ECN registers of its own yet
  // The window answers are disjoint: at most one hits
  assign o_csr_rsp   = ecn_csr_rsp | wd_csr_rsp;

  stf_cng_wd u_wd (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_cfg    (i_cfg),
      .i_pause  (i_pause),
      .i_q_ready(i_q_ready),
      .i_q_head (i_q_head),
      .o_storm  (o_storm),
      .o_evt    (o_wd_evt),
      .i_csr_req(i_csr_req),
      .o_csr_rsp(wd_csr_rsp)
  );

  always_comb begin
    for (int k = 0; k < NUM_POINTS; k++) begin
      mark[k] = i_valid[k] && i_cfg.ecn_en[i_queue[k]] && (i_depth[k] >= i_cfg.ecn_th[i_queue[k]]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_r <= '0;
    end else begin
      mark_r <= mark;
    end
  end

  assign o_mark = mark_r;
  assign o_drop = '0;  // WRED not built yet

`ifndef SYNTHESIS
  for (genvar k = 0; k < NUM_POINTS; k++) begin : g_assert
    a_mark_after_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mark[k] |-> $past(i_valid[k]));
    a_queue_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid[k] |-> int'(i_queue[k]) < NUM_QUEUES);
  end
  a_no_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_drop == '0);
`endif

endmodule
