// Registers: APB4 slave, configuration to every unit, status, counters, error
// logs and interrupts. Register map: doc/interface.rst, "Register map".

module stf_csr
  import stf_pkg::*;
(
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,
  // APB4
  input  logic                                   i_psel,
  input  logic                                   i_penable,
  input  logic                                   i_pwrite,
  input  logic      [15:0]                       i_paddr,
  input  logic      [31:0]                       i_pwdata,
  input  logic      [3:0]                        i_pstrb,
  input  logic      [2:0]                        i_pprot,
  output logic      [31:0]                       o_prdata,
  output logic                                   o_pready,
  output logic                                   o_pslverr,
  // Configuration and status
  output cfg_t                                   o_cfg,
  input  logic                                   i_fcm_init_done,
  output logic                                   o_init_done,
  output logic                                   o_irq,
  // Events and status from the units
  input  ing_evt_t  [NUM_PIPES-1:0]              i_ing_evt,
  input  rd_evt_t   [NUM_PIPES-1:0]              i_rd_evt,
  input  mcr_evt_t                               i_mcr_evt,
  input  sch_evt_t  [NUM_PIPES-1:0]              i_sch_evt,
  input  fcm_evt_t                               i_fcm_evt,
  input  ecc_evt_t  [NUM_ECC_MEMS-1:0]           i_ecc_evt,
  input  logic                                   i_inj_done,
  input  adm_status_t                            i_adm_status,
  input  cnt_t      [NUM_QUEUES-1:0]             i_qdepth,
  input  logic      [NUM_QUEUES-1:0]             i_q_cut
);

endmodule
