// Ingress cell writer, one per pipe: skid FIFO, SOP admission, cell writes with
// link words, per-frame tallies, EOP checks, enqueue or multicast job, rollback.
// Timing contract: doc/microarchitecture.rst, "stf_ing".

module stf_ing
  import stf_pkg::*;
#(
  parameter int PIPE = 0
) (
  input  logic              i_clk,
  input  logic              i_rst_n,
  input  cfg_t              i_cfg,
  input  logic              i_init_done,
  // Ingress AXI4-Stream
  input  logic              i_tvalid,
  output logic              o_tready,
  input  logic [DATA_W-1:0] i_tdata,
  input  logic [KEEP_W-1:0] i_tkeep,
  input  logic              i_tlast,
  input  ig_tuser_t         i_tuser,
  // SOP admission (stf_adm answers ADM_WAIT cycles after the request)
  output logic              o_adm_req_valid,
  output adm_req_t          o_adm_req,
  input  logic              i_adm_rsp_valid,
  input  adm_rsp_t          i_adm_rsp,
  // Per-cell charge (bucket answered one cycle later)
  output logic              o_chg_valid,
  output charge_t           o_chg,
  input  bucket_e           i_chg_bucket,
  // Rollback release of an admitted frame's tallies
  output logic              o_rel_valid,
  output release_t          o_rel,
  // Pre-allocation FIFO in stf_fcm
  input  logic              i_pa_head_valid,
  input  cell_ptr_t         i_pa_head,
  input  logic              i_pa_next_valid,
  input  cell_ptr_t         i_pa_next,
  output logic              o_pa_pop,
  output logic              o_pa_hold,
  // Cell write to stf_buf
  output logic              o_wr_valid,
  output cell_wr_t          o_wr,
  // Rollback frees to stf_fcm
  output logic              o_free_valid,
  output cell_ptr_t         o_free_cell,
  input  logic              i_free_ready,
  // Unicast enqueue to stf_qm (never refused)
  output logic              o_enq_valid,
  output qentry_t           o_enq,
  input  logic              i_qm_near_full,
  // Multicast job to stf_mcr
  output logic              o_mc_job_valid,
  output mc_job_t           o_mc_job,
  input  logic              i_mc_job_room,
  // Audit and statistics
  output cnt_t              o_held_cells,
  output ing_evt_t          o_evt
);

endmodule
