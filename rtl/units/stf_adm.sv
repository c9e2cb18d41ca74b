// Buffer accounting and admission: per-cell bucket charging, running counters,
// SHFREE, dynamic thresholds, drop reasons, releases, XOFF/XON per lossless PG.

module stf_adm
  import stf_pkg::*;
(
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,
  input  cfg_t                                   i_cfg,
  // SOP requests, answered ADM_WAIT cycles later
  input  logic      [NUM_PIPES-1:0]              i_req_valid,
  input  adm_req_t  [NUM_PIPES-1:0]              i_req,
  output logic      [NUM_PIPES-1:0]              o_rsp_valid,
  output adm_rsp_t  [NUM_PIPES-1:0]              o_rsp,
  // Per-cell charges, bucket answered one cycle later
  input  logic      [NUM_PIPES-1:0]              i_chg_valid,
  input  charge_t   [NUM_PIPES-1:0]              i_chg,
  output bucket_e   [NUM_PIPES-1:0]              o_chg_bucket,
  // Releases: stf_ing rollbacks, stf_rd last egress beats, stf_mcr reclaimed
  // cells, stf_qm queue cuts
  input  logic      [NUM_PIPES-1:0]              i_rel_ing_valid,
  input  release_t  [NUM_PIPES-1:0]              i_rel_ing,
  input  logic      [NUM_PIPES-1:0]              i_rel_rd_valid,
  input  release_t  [NUM_PIPES-1:0]              i_rel_rd,
  input  logic      [1:0]                        i_rel_mcr_valid,
  input  release_t  [1:0]                        i_rel_mcr,
  input  logic                                   i_rel_qm_valid,
  input  release_t                               i_rel_qm,
  // Per-copy checks of stf_mcr, answered one cycle later
  input  logic      [1:0]                        i_cpy_valid,
  input  copy_req_t [1:0]                        i_cpy,
  output copy_rsp_t [1:0]                        o_cpy,
  // Verdicts of stf_cng: points 0/1 SOP of each pipe, 2/3 copies
  output logic      [3:0]                        o_cng_valid,
  output queue_t    [3:0]                        o_cng_queue,
  output cnt_t      [3:0]                        o_cng_depth,
  input  logic      [3:0]                        i_cng_mark,
  input  logic      [3:0]                        i_cng_drop,
  // PFC and status
  output logic      [NUM_PORTS-1:0][NUM_TC-1:0]  o_pfc_xoff,
  output cnt_t      [NUM_QUEUES-1:0]             o_qdepth,
  output adm_status_t                            o_status
);

endmodule
