// Link and node memories: cell link RAM banks (driven by the stf_buf schedule),
// node NEXT and INFO banks (driven by stf_qm), SECDED on every word, error counts
// and the error injector. Read data is corrected and valid LINK_RD_LAT /
// NODE_RD_LAT cycles after the read.

module stf_lnk
  import stf_pkg::*;
(
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,
  input  cfg_t                                   i_cfg,
  // Cell link banks
  input  logic      [NUM_BANKS-1:0]              i_lk_en,
  input  logic      [NUM_BANKS-1:0]              i_lk_we,
  input  logic      [NUM_BANKS-1:0][ROW_W-1:0]   i_lk_row,
  input  cell_ptr_t [NUM_BANKS-1:0]              i_lk_wdata,
  output cell_ptr_t [NUM_BANKS-1:0]              o_lk_rdata,
  output logic      [NUM_BANKS-1:0]              o_lk_uncorr,
  // Node NEXT banks
  input  logic      [NODE_BANKS-1:0]             i_nx_en,
  input  logic      [NODE_BANKS-1:0]             i_nx_we,
  input  logic      [NODE_BANKS-1:0][NODE_ROW_W-1:0] i_nx_addr,
  input  node_t     [NODE_BANKS-1:0]             i_nx_wdata,
  output node_t     [NODE_BANKS-1:0]             o_nx_rdata,
  output logic      [NODE_BANKS-1:0]             o_nx_uncorr,
  // Node INFO banks
  input  logic      [NODE_BANKS-1:0]             i_nf_en,
  input  logic      [NODE_BANKS-1:0]             i_nf_we,
  input  logic      [NODE_BANKS-1:0][NODE_ROW_W-1:0] i_nf_addr,
  input  info_t     [NODE_BANKS-1:0]             i_nf_wdata,
  output info_t     [NODE_BANKS-1:0]             o_nf_rdata,
  output logic      [NODE_BANKS-1:0]             o_nf_uncorr,
  // Error events: MEM_LINK, MEM_NEXT, MEM_INFO
  output ecc_evt_t  [2:0]                        o_ecc_evt,
  output logic                                   o_inj_done
);

endmodule
