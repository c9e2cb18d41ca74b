// Cell reader, one per egress pipe: per-port frame jobs, chain walk by returned
// link words, ROB released in issue order, egress stream, frees and releases.

module stf_rd
  import stf_pkg::*;
#(
  parameter int PIPE = 0
) (
  input  logic                                        i_clk,
  input  logic                                        i_rst_n,
  input  cfg_t                                        i_cfg,
  // Frame jobs from stf_qm
  input  logic                                        i_job_valid,
  input  qentry_t                                     i_job,
  // Port state to stf_sch, grants from it
  output logic      [PORTS_PER_PIPE-1:0]              o_need_job,
  output logic      [PORTS_PER_PIPE-1:0]              o_can_issue,
  output logic      [PORTS_PER_PIPE-1:0][BANK_W-1:0]  o_bank,
  output logic      [PORTS_PER_PIPE-1:0]              o_drain,
  output logic      [ROB_W:0]                         o_rob_free,
  input  logic                                        i_grant_valid,
  input  pport_t                                      i_grant_port,
  // Cell reads to stf_buf and their returns
  output logic                                        o_rd_valid,
  output cell_rd_t                                    o_rd,
  input  logic                                        i_rsp_valid,
  input  cell_rsp_t                                   i_rsp,
  // Egress AXI4-Stream
  output logic                                        o_tvalid,
  input  logic                                        i_tready,
  output logic      [DATA_W-1:0]                      o_tdata,
  output logic      [KEEP_W-1:0]                      o_tkeep,
  output logic                                        o_tlast,
  output pport_t                                      o_tdest,
  output eg_tuser_t                                   o_tuser,
  // Frees to stf_fcm, releases to stf_adm, copy completions to stf_mcr
  output logic                                        o_free_valid,
  output cell_ptr_t                                   o_free_cell,
  input  logic                                        i_free_ready,
  output logic                                        o_rel_valid,
  output release_t                                    o_rel,
  output logic                                        o_cpy_done_valid,
  output cpy_done_t                                   o_cpy_done,
  output cnt_t                                        o_held_cells,
  output rd_evt_t                                     o_evt
);

endmodule
