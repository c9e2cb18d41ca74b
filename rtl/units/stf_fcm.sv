// Free-cell manager: per-bank free lists behind prefetch caches, per-pipe
// pre-allocation FIFOs with bank steering, ownership bitmap and audit.

module stf_fcm
  import stf_pkg::*;
(
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,
  input  cfg_t                                 i_cfg,
  output logic                                 o_init_done,
  // Pre-allocation FIFOs, one per ingress pipe
  output logic      [NUM_PIPES-1:0]            o_pa_head_valid,
  output cell_ptr_t [NUM_PIPES-1:0]            o_pa_head,
  output logic      [NUM_PIPES-1:0]            o_pa_next_valid,
  output cell_ptr_t [NUM_PIPES-1:0]            o_pa_next,
  input  logic      [NUM_PIPES-1:0]            i_pa_pop,
  input  logic      [NUM_PIPES-1:0]            i_pa_hold,
  // Free ports 0/1: stf_rd
  input  logic      [NUM_PIPES-1:0]            i_rd_free_valid,
  input  cell_ptr_t [NUM_PIPES-1:0]            i_rd_free,
  output logic      [NUM_PIPES-1:0]            o_rd_free_ready,
  // Free ports 2/3: stf_ing rollback, shared with the stf_mcr reclaim walker
  input  logic      [NUM_PIPES-1:0]            i_ing_free_valid,
  input  cell_ptr_t [NUM_PIPES-1:0]            i_ing_free,
  output logic      [NUM_PIPES-1:0]            o_ing_free_ready,
  input  logic      [NUM_PIPES-1:0]            i_mcr_free_valid,
  input  cell_ptr_t [NUM_PIPES-1:0]            i_mcr_free,
  output logic      [NUM_PIPES-1:0]            o_mcr_free_ready,
  // Steering: banks with queued reads (stf_buf)
  input  logic      [NUM_BANKS-1:0]            i_rq_busy,
  // Audit: cells held by each unit
  input  cnt_t      [NUM_PIPES-1:0]            i_held_ing,
  input  cnt_t                                 i_held_qm,
  input  cnt_t      [NUM_PIPES-1:0]            i_held_rd,
  input  cnt_t                                 i_held_mcr,
  output fcm_evt_t                             o_evt,
  output ecc_evt_t                             o_ecc_evt
);

endmodule
