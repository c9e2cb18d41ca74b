// Queue manager: unicast and multicast queues as linked lists of nodes, NEXT and
// INFO in stf_lnk behind posted per-bank write queues with forwarding; head INFO
// cached per queue; 2 unicast + 2 copy enqueues and 2 dequeues a cycle.

module stf_qm
  import stf_pkg::*;
(
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,
  input  cfg_t                                   i_cfg,
  // Unicast enqueues from stf_ing, never refused
  input  logic      [NUM_PIPES-1:0]              i_enq_valid,
  input  qentry_t   [NUM_PIPES-1:0]              i_enq,
  output logic                                   o_near_full,
  // Copy enqueues from stf_mcr
  input  logic      [1:0]                        i_cpy_valid,
  input  qentry_t   [1:0]                        i_cpy,
  output logic      [1:0]                        o_cpy_ready,
  // Dequeues, one per egress pipe, only of a queue with o_q_ready set
  input  logic      [NUM_PIPES-1:0]              i_deq_valid,
  input  queue_t    [NUM_PIPES-1:0]              i_deq_queue,
  output logic      [NUM_PIPES-1:0]              o_job_valid,
  output qentry_t   [NUM_PIPES-1:0]              o_job,
  // Cached queue heads
  output logic      [NUM_QUEUES-1:0]             o_q_ready,
  output info_t     [NUM_QUEUES-1:0]             o_q_head,
  // NEXT and INFO banks in stf_lnk
  output logic      [NODE_BANKS-1:0]             o_nx_en,
  output logic      [NODE_BANKS-1:0]             o_nx_we,
  output logic      [NODE_BANKS-1:0][NODE_ROW_W-1:0] o_nx_addr,
  output node_t     [NODE_BANKS-1:0]             o_nx_wdata,
  input  node_t     [NODE_BANKS-1:0]             i_nx_rdata,
  input  logic      [NODE_BANKS-1:0]             i_nx_uncorr,
  output logic      [NODE_BANKS-1:0]             o_nf_en,
  output logic      [NODE_BANKS-1:0]             o_nf_we,
  output logic      [NODE_BANKS-1:0][NODE_ROW_W-1:0] o_nf_addr,
  output info_t     [NODE_BANKS-1:0]             o_nf_wdata,
  input  info_t     [NODE_BANKS-1:0]             i_nf_rdata,
  input  logic      [NODE_BANKS-1:0]             i_nf_uncorr,
  // Queue cut release to stf_adm, audit and status
  output logic                                   o_rel_valid,
  output release_t                               o_rel,
  output cnt_t                                   o_held_cells,
  output logic      [NUM_QUEUES-1:0]             o_q_cut
);

endmodule
