// Egress scheduler, one per pipe: per port strict priority over DWRR with byte
// deficits, pause mask by the head's TC, port calendar with credit checks.

module stf_sch
  import stf_pkg::*;
#(
  parameter int PIPE = 0
) (
  input  logic                                        i_clk,
  input  logic                                        i_rst_n,
  input  cfg_t                                        i_cfg,
  // Cached queue heads (stf_qm); this pipe uses its ports' queues
  input  logic      [NUM_QUEUES-1:0]                  i_q_ready,
  input  info_t     [NUM_QUEUES-1:0]                  i_q_head,
  output logic                                        o_deq_valid,
  output queue_t                                      o_deq_queue,
  // Received pause state and credit returns of this pipe's ports
  input  logic      [PORTS_PER_PIPE-1:0][NUM_TC-1:0]  i_pause,
  input  logic      [PORTS_PER_PIPE-1:0]              i_credit,
  // stf_rd: port state and grants
  input  logic      [PORTS_PER_PIPE-1:0]              i_rd_need_job,
  input  logic      [PORTS_PER_PIPE-1:0]              i_rd_can_issue,
  input  logic      [PORTS_PER_PIPE-1:0][BANK_W-1:0]  i_rd_bank,
  input  logic      [PORTS_PER_PIPE-1:0]              i_rd_drain,
  input  logic      [ROB_W:0]                         i_rob_free,
  input  logic      [NUM_BANKS-1:0][RQC_W-1:0]        i_rq_used,
  output logic                                        o_grant_valid,
  output pport_t                                      o_grant_port,
  output sch_evt_t                                    o_evt
);

endmodule
