// Congestion verdicts: ECN marking (and later WRED) on egress depth U[q], one
// LFSR per evaluation point; verdicts one cycle after the evaluation.

module stf_cng
  import stf_pkg::*;
(
  input  logic                 i_clk,
  input  logic                 i_rst_n,
  input  cfg_t                 i_cfg,
  input  logic      [3:0]      i_valid,
  input  queue_t    [3:0]      i_queue,
  input  cnt_t      [3:0]      i_depth,
  output logic      [3:0]      o_mark,
  output logic      [3:0]      o_drop
);

endmodule
