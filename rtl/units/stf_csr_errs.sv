// Error and drop counters of the statistics: their increments a cycle (counted in the
// swept lane, stf_csr_sweep), and the first-error logs. Inputs are the registered events
// of stf_csr_stats.

module stf_csr_errs
  import stf_pkg::*;
#(
    localparam int FC_INC_W = $clog2(NUM_QUEUES + 1)  // queue cuts: any number a cycle
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  stat_fate_t  [    NUM_PIPES-1:0]                i_fate,
    input  stat_drain_t [    NUM_PIPES-1:0]                i_drain,
    input  logic        [              1:0]                i_sup_src,
    input  logic        [              1:0]                i_sup_dis,
    input  logic        [              1:0]                i_cpy_drop,
    input  logic        [              1:0]                i_cpy_wred,
    input  logic        [    NUM_PIPES-1:0][NUM_PORTS-1:0] i_credit_ovf,
    input  fcm_evt_t                                       i_fcm_evt,
    input  ecc_evt_t    [ NUM_ECC_MEMS-1:0]                i_ecc_evt,
    input  logic        [   NUM_QUEUES-1:0]                i_q_cut,
    output logic        [STAT_ERR_CTRS-1:0][ FC_INC_W-1:0] o_inc,
    output logic        [ NUM_ECC_MEMS-1:0]                o_ecc_addr_valid,
    output logic        [ NUM_ECC_MEMS-1:0][   NODE_W-1:0] o_ecc_addr,
    output logic                                           o_err_cell_valid,
    output cell_ptr_t                                      o_err_cell
);

  localparam int CUT_GROUP = 16;  // q_cut popcount: groups, then their sum
  localparam int CUT_GROUPS = (NUM_QUEUES + CUT_GROUP - 1) / CUT_GROUP;
  localparam int CUT_GRP_W = $clog2(CUT_GROUP + 1);

  logic      [STAT_ERR_CTRS-1:0][ FC_INC_W-1:0] fc_inc_r;
  logic      [   CUT_GROUPS-1:0][CUT_GRP_W-1:0] cut_grp_r;
  logic      [ NUM_ECC_MEMS-1:0]                ecc_addr_valid_r;
  logic      [ NUM_ECC_MEMS-1:0][   NODE_W-1:0] ecc_addr_r;
  logic                                         err_cell_valid_r;
  cell_ptr_t                                    err_cell_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fc_inc_r  <= '0;
      cut_grp_r <= '0;
    end else begin
      for (int r = 0; r < NUM_DROP_REASONS; r++) begin
        logic [FC_INC_W-1:0] n;
        n = '0;
        for (int p = 0; p < NUM_PIPES; p++) begin
          n = n + FC_INC_W'(i_fate[p].valid && i_fate[p].drop && int'(i_fate[p].reason) == r);
          n = n + FC_INC_W'(i_drain[p].valid && !i_drain[p].mc && int'(i_drain[p].reason) == r);
        end
        fc_inc_r[r] <= n;
      end
      for (int r = NUM_DROP_REASONS; r < STAT_C_ECC_CORR; r++) begin
        if (r != STAT_C_CPY_WRED) fc_inc_r[r] <= '0;
      end
      fc_inc_r[STAT_C_CPY_WRED] <= FC_INC_W'(i_cpy_wred[0]) + FC_INC_W'(i_cpy_wred[1]);
      for (int m = 0; m < NUM_ECC_MEMS; m++) begin
        fc_inc_r[STAT_C_ECC_CORR+m]   <= FC_INC_W'(i_ecc_evt[m].corr);
        fc_inc_r[STAT_C_ECC_UNCORR+m] <= FC_INC_W'(i_ecc_evt[m].uncorr);
      end
      fc_inc_r[STAT_C_DBL_FREE] <= FC_INC_W'(i_fcm_evt.dbl_free);
      fc_inc_r[STAT_C_DBL_ALLOC] <= FC_INC_W'(i_fcm_evt.dbl_alloc);
      fc_inc_r[STAT_C_AUDIT] <= FC_INC_W'(i_fcm_evt.audit_err);
      fc_inc_r[STAT_C_SUP_SRC] <= FC_INC_W'(i_sup_src[0]) + FC_INC_W'(i_sup_src[1]);
      fc_inc_r[STAT_C_SUP_DIS] <= FC_INC_W'(i_sup_dis[0]) + FC_INC_W'(i_sup_dis[1]);
      fc_inc_r[STAT_C_CPY_DROP] <= FC_INC_W'(i_cpy_drop[0]) + FC_INC_W'(i_cpy_drop[1]);
      begin
        logic [FC_INC_W-1:0] n;
        n = '0;
        for (int p = 0; p < NUM_PIPES; p++) begin
          for (int i = 0; i < NUM_PORTS; i++) n = n + FC_INC_W'(i_credit_ovf[p][i]);
        end
        fc_inc_r[STAT_C_CREDIT_OVF] <= n;
      end
      for (int g = 0; g < CUT_GROUPS; g++) begin
        logic [CUT_GRP_W-1:0] n;
        n = '0;
        for (int k = 0; k < CUT_GROUP; k++) begin
          if (g * CUT_GROUP + k < NUM_QUEUES) n = n + CUT_GRP_W'(i_q_cut[g*CUT_GROUP+k]);
        end
        cut_grp_r[g] <= n;
      end
      begin
        logic [FC_INC_W-1:0] n;
        n = '0;
        for (int g = 0; g < CUT_GROUPS; g++) n = n + FC_INC_W'(cut_grp_r[g]);
        fc_inc_r[STAT_C_Q_CUT] <= n;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_addr_valid_r <= '0;
      ecc_addr_r <= '0;
      err_cell_valid_r <= 1'b0;
      err_cell_r <= '0;
    end else begin
      for (int m = 0; m < NUM_ECC_MEMS; m++) begin
        if (!ecc_addr_valid_r[m] && (i_ecc_evt[m].corr != '0 || i_ecc_evt[m].uncorr != '0)) begin
          ecc_addr_valid_r[m] <= 1'b1;
          ecc_addr_r[m] <= i_ecc_evt[m].addr;
        end
      end
      if (!err_cell_valid_r && (i_fcm_evt.dbl_free != '0 || i_fcm_evt.dbl_alloc != '0)) begin
        err_cell_valid_r <= 1'b1;
        err_cell_r <= i_fcm_evt.ptr;
      end
    end
  end

  assign o_inc = fc_inc_r;
  assign o_ecc_addr_valid = ecc_addr_valid_r;
  assign o_ecc_addr = ecc_addr_r;
  assign o_err_cell_valid = err_cell_valid_r;
  assign o_err_cell = err_cell_r;

  // Only the fields counted here
  logic unused_in;
  assign unused_in = ^{i_fate, i_drain, i_fcm_evt.free_cells, i_fcm_evt.inj_done};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Every drop reason has a counter; an unused index never counts
  a_reserved_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fc_inc_r[STAT_C_ECC_CORR-1] == '0);
  // A WRED copy refusal is also a copy drop
  a_cpy_wred_is_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_cpy_wred & ~i_cpy_drop) == '0);
`endif

endmodule
