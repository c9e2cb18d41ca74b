// Multicast replication: job FIFO in EOP order, packet table with refcounts, two
// copies a cycle into multicast queues, suppression, reclaim walker.

module stf_mcr
  import stf_pkg::*;
(
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,
  input  cfg_t                                   i_cfg,
  // Jobs from stf_ing at EOP
  input  logic      [NUM_PIPES-1:0]              i_job_valid,
  input  mc_job_t   [NUM_PIPES-1:0]              i_job,
  output logic                                   o_job_room,
  // Copy enqueues to stf_qm
  output logic      [1:0]                        o_cpy_valid,
  output qentry_t   [1:0]                        o_cpy,
  input  logic      [1:0]                        i_cpy_ready,
  // Per-copy checks in stf_adm, answered one cycle later
  output logic      [1:0]                        o_chk_valid,
  output copy_req_t [1:0]                        o_chk,
  input  copy_rsp_t [1:0]                        i_chk,
  // Copy completions from stf_rd
  input  logic      [NUM_PIPES-1:0]              i_done_valid,
  input  cpy_done_t [NUM_PIPES-1:0]              i_done,
  // Reclaim walker: link-only reads (stf_buf), frees (stf_fcm), releases (stf_adm)
  output logic      [1:0]                        o_lr_valid,
  output link_rd_t  [1:0]                        o_lr,
  input  logic      [1:0]                        i_lr_ready,
  input  logic      [1:0]                        i_lr_rsp_valid,
  input  link_rsp_t [1:0]                        i_lr_rsp,
  output logic      [1:0]                        o_free_valid,
  output cell_ptr_t [1:0]                        o_free_cell,
  input  logic      [1:0]                        i_free_ready,
  output logic      [1:0]                        o_rel_valid,
  output release_t  [1:0]                        o_rel,
  output cnt_t                                   o_held_cells,
  output mcr_evt_t                               o_evt
);

endmodule
