// Registers: APB4 slave, configuration to every unit, status, counters, error
// logs and interrupts. Register map: interface specification, "Register map".
// Address decode and read data are registered in the setup phase; no wait states.

module stf_csr
  import stf_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // APB4
    input  logic                           i_psel,
    input  logic                           i_penable,
    input  logic                           i_pwrite,
    input  logic        [            15:0] i_paddr,
    input  logic        [            31:0] i_pwdata,
    input  logic        [             3:0] i_pstrb,
    input  logic        [             2:0] i_pprot,
    output logic        [            31:0] o_prdata,
    output logic                           o_pready,
    output logic                           o_pslverr,
    // Configuration and status
    output cfg_t                           o_cfg,
    input  logic                           i_fcm_init_done,
    output logic                           o_init_done,
    output logic                           o_irq,
    // Events and status from the units
    input  ing_evt_t    [   NUM_PIPES-1:0] i_ing_evt,
    input  rd_evt_t     [   NUM_PIPES-1:0] i_rd_evt,
    input  mcr_evt_t                       i_mcr_evt,
    input  sch_evt_t    [   NUM_PIPES-1:0] i_sch_evt,
    input  fcm_evt_t                       i_fcm_evt,
    input  ecc_evt_t    [NUM_ECC_MEMS-1:0] i_ecc_evt,
    input  logic                           i_inj_done,
    input  adm_status_t                    i_adm_status,
    input  cnt_t        [  NUM_QUEUES-1:0] i_qdepth,
    input  logic        [  NUM_QUEUES-1:0] i_q_cut,
    input  wd_evt_t                        i_wd_evt,
    // Register windows kept by units (stf_cng, stf_sch per pipe)
    output csr_req_t                       o_ureq,
    input  csr_rsp_t    [   CSR_UNITS-1:0] i_ursp
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam logic [31:0] ID_VALUE = 32'h5354_4D01;
  localparam logic [31:0] BUILD_VALUE = {
    12'd0,
    3'(NUM_PIPES),
    5'($clog2(NUM_CELLS)),
    4'(NUM_BANKS),
    4'(QUEUES_PER_PORT),
    4'($clog2(PORTS_PER_PIPE))
  };

  localparam logic [7:0] A_ID = 8'h00;  // system page 0x00xx, byte offsets
  localparam logic [7:0] A_BUILD = 8'h04;
  localparam logic [7:0] A_CTRL = 8'h08;
  localparam logic [7:0] A_STATUS = 8'h0C;
  localparam logic [7:0] A_IRQ_STATUS = 8'h10;
  localparam logic [7:0] A_IRQ_ENABLE = 8'h14;
  localparam logic [7:0] A_PORT_EN = 8'h18;
  localparam logic [7:0] A_LOSSLESS_TC = 8'h1C;
  localparam logic [7:0] A_TC_QMAP = 8'h20;
  localparam logic [7:0] A_TC_MCQMAP = 8'h24;
  localparam logic [7:0] A_ALPHA_MC = 8'h28;
  localparam logic [7:0] A_HR_LIMIT = 8'h2C;
  localparam logic [7:0] A_LL_POOL = 8'h30;
  localparam logic [7:0] A_HR_POOL = 8'h34;
  localparam logic [7:0] A_LL_FLOOR = 8'h38;
  localparam logic [7:0] A_SHFREE = 8'h80;
  localparam logic [7:0] A_SHARED_USED = 8'h84;
  localparam logic [7:0] A_LL_USED = 8'h88;
  localparam logic [7:0] A_HR_USED = 8'h8C;
  localparam logic [7:0] A_MC_USED = 8'h90;
  localparam logic [7:0] A_FREE_CELLS = 8'h94;
  localparam logic [7:0] A_LEAKED = 8'h98;
  localparam logic [7:0] A_RECLAIM = 8'h9C;
  localparam logic [7:0] A_INJ_CTRL = 8'hA0;
  localparam logic [7:0] A_DBL_FREE = 8'h40;  // error page 0x33xx
  localparam logic [7:0] A_DBL_ALLOC = 8'h44;
  localparam logic [7:0] A_ERR_CELL = 8'h48;
  localparam logic [7:0] A_AUDIT_ERR = 8'h4C;
  localparam logic [7:0] A_SUP_SRC = 8'h50;
  localparam logic [7:0] A_SUP_DIS = 8'h54;
  localparam logic [7:0] A_CPY_DROP = 8'h58;
  localparam logic [7:0] A_CREDIT_OVF = 8'h5C;
  localparam logic [7:0] A_Q_CUT = 8'h60;
  localparam logic [7:0] A_CPY_WRED = 8'h64;


  // Write target, decoded in the setup phase
  localparam int WSEL_W = 5;
  localparam logic [WSEL_W-1:0] W_NONE = 5'd0;
  localparam logic [WSEL_W-1:0] W_CTRL = 5'd1;
  localparam logic [WSEL_W-1:0] W_IRQ_STATUS = 5'd2;
  localparam logic [WSEL_W-1:0] W_IRQ_ENABLE = 5'd3;
  localparam logic [WSEL_W-1:0] W_PORT_EN = 5'd4;
  localparam logic [WSEL_W-1:0] W_LOSSLESS_TC = 5'd5;
  localparam logic [WSEL_W-1:0] W_TC_QMAP = 5'd6;
  localparam logic [WSEL_W-1:0] W_TC_MCQMAP = 5'd7;
  localparam logic [WSEL_W-1:0] W_ALPHA_MC = 5'd8;
  localparam logic [WSEL_W-1:0] W_HR_LIMIT = 5'd9;
  localparam logic [WSEL_W-1:0] W_LL_POOL = 5'd10;
  localparam logic [WSEL_W-1:0] W_HR_POOL = 5'd11;
  localparam logic [WSEL_W-1:0] W_LL_FLOOR = 5'd12;
  localparam logic [WSEL_W-1:0] W_XOFF_TH = 5'd13;
  localparam logic [WSEL_W-1:0] W_XON_TH = 5'd14;
  localparam logic [WSEL_W-1:0] W_INJ_CTRL = 5'd15;
  localparam logic [WSEL_W-1:0] W_CAL = 5'd16;
  localparam logic [WSEL_W-1:0] W_CREDIT = 5'd17;
  localparam logic [WSEL_W-1:0] W_QCFG = 5'd18;
  localparam logic [WSEL_W-1:0] W_QMIN = 5'd19;
  localparam logic [WSEL_W-1:0] W_QUANTUM = 5'd20;

  localparam int IRQ_W = 10;
  localparam int IRQ_ECC_CORR = 0;
  localparam int IRQ_ECC_UNCORR = 1;
  localparam int IRQ_DBL_FREE = 2;
  localparam int IRQ_DBL_ALLOC = 3;
  localparam int IRQ_AUDIT = 4;
  localparam int IRQ_CREDIT_OVF = 5;
  localparam int IRQ_Q_CUT = 6;
  localparam int IRQ_INJ_DONE = 7;
  localparam int IRQ_WD_ENTRY = 8;
  localparam int IRQ_WD_EXIT = 9;

  localparam int REG_W = 16;  // width of threshold, pool and quantum fields
  localparam int HR_LIMIT_W = CCNT_W + 2;
  localparam int INJ_MEM_W = 3;
  localparam int CAL_W = $clog2(CAL_SLOTS);
  localparam int DROP_W = $clog2(NUM_DROP_REASONS);
  localparam int ECC_ADDR_W = 31;
  localparam int ERR_CELL_W = 16;
  localparam int CTR_W = 32;
  localparam int PORT_INC_W = 2;  // events of both pipes in one cycle
  localparam int DROP_INC_W = $clog2(2 * NUM_PIPES + 1);  // ingress drops and drains of both pipes
  localparam int COV_INC_W = $clog2(NUM_PIPES * NUM_PORTS + 1);
  localparam int CUT_GROUP = 16;  // q_cut popcount: groups, then their sum
  localparam int CUT_GROUPS = (NUM_QUEUES + CUT_GROUP - 1) / CUT_GROUP;
  localparam int CUT_GRP_W = $clog2(CUT_GROUP + 1);
  localparam int CUT_INC_W = $clog2(NUM_QUEUES + 1);

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  // APB
  logic                                                          setup;
  logic                                                          wr_en;
  logic      [                15:0]                              addr;
  logic      [                15:0]                              addr_r;
  logic      [          WSEL_W-1:0]                              dec_wsel;
  logic      [          WSEL_W-1:0]                              wsel_r;
  logic                                                          dec_hit;
  logic                                                          dec_rsv;
  logic                                                          unit_hit;
  logic      [           CSR_UNITS-1:0]                          unit_hits;
  logic                                                          unit_err;
  logic      [                31:0]                              unit_rdata;
  logic      [                31:0]                              dec_rdata;
  logic      [                31:0]                              prdata_r;
  logic                                                          pready_r;
  logic                                                          pslverr_r;

  // Configuration
  logic      [       NUM_PIPES-1:0]                              ig_en_r;
  logic      [           IRQ_W-1:0]                              irq_status_r;
  logic      [           IRQ_W-1:0]                              irq_enable_r;
  port_map_t                                                     port_en_r;
  tc_map_t                                                       lossless_tc_r;
  logic      [          NUM_TC-1:0][     QPP_W-1:0]              tc_qmap_r;
  logic      [          NUM_TC-1:0]                              tc_mcqmap_r;
  logic      [         ALPHA_W-1:0]                              alpha_mc_r;
  logic      [      HR_LIMIT_W-1:0]                              hr_limit_r;
  logic      [           REG_W-1:0]                              ll_pool_r;
  logic      [           REG_W-1:0]                              hr_pool_r;
  logic      [           REG_W-1:0]                              ll_floor_r;
  logic      [          NUM_TC-1:0][     REG_W-1:0]              xoff_th_r;
  logic      [          NUM_TC-1:0][     REG_W-1:0]              xon_th_r;
  logic      [       INJ_MEM_W-1:0]                              inj_mem_r;
  logic      [      SECDED_MAX-1:0]                              inj_mask_r;
  logic                                                          inj_arm_r;
  logic      [       NUM_PIPES-1:0][ CAL_SLOTS-1:0][PPORT_W-1:0] cal_r;
  logic      [       NUM_PORTS-1:0][  CREDIT_W-1:0]              credit_init_r;
  logic      [      NUM_QUEUES-1:0][   ALPHA_W-1:0]              q_alpha_r;
  logic      [      NUM_QUEUES-1:0]                              q_sp_r;
  logic      [   NUM_UC_QUEUES-1:0][     REG_W-1:0]              qmin_r;
  logic      [      NUM_QUEUES-1:0][     REG_W-1:0]              quantum_r;
  logic                                                          init_done_r;
  logic                                                          irq_r;

  // Events, registered on arrival
  ing_evt_t  [       NUM_PIPES-1:0]                              ing_evt_r;
  rd_evt_t   [       NUM_PIPES-1:0]                              rd_evt_r;
  mcr_evt_t                                                      mcr_evt_r;
  logic      [       NUM_PIPES-1:0][ NUM_PORTS-1:0]              credit_ovf_r;
  logic                                                          dbl_free_r;
  logic                                                          dbl_alloc_r;
  cell_ptr_t                                                     err_ptr_r;
  logic                                                          audit_err_r;
  ecc_evt_t  [    NUM_ECC_MEMS-1:0]                              ecc_evt_r;
  logic                                                          inj_done_r;
  wd_evt_t                                                       wd_evt_r;
  logic      [      NUM_QUEUES-1:0]                              q_cut_r;

  // Counter increments, one stage after the events
  logic      [       NUM_PORTS-1:0][PORT_INC_W-1:0]              rx_inc_r;
  logic      [       NUM_PORTS-1:0][PORT_INC_W-1:0]              tx_inc_r;
  logic      [       NUM_PORTS-1:0][DROP_INC_W-1:0]              port_drop_inc_r;
  logic      [NUM_DROP_REASONS-1:0][DROP_INC_W-1:0]              drop_inc_r;
  logic      [       COV_INC_W-1:0]                              cov_inc_r;
  logic      [      CUT_GROUPS-1:0][ CUT_GRP_W-1:0]              cut_grp_r;
  logic      [       CUT_INC_W-1:0]                              cut_inc_r;

  // Counters and logs
  logic      [       NUM_PORTS-1:0][     CTR_W-1:0]              rx_cnt_r;
  logic      [       NUM_PORTS-1:0][     CTR_W-1:0]              tx_cnt_r;
  logic      [       NUM_PORTS-1:0][     CTR_W-1:0]              port_drop_cnt_r;
  logic      [NUM_DROP_REASONS-1:0][     CTR_W-1:0]              drop_cnt_r;
  logic      [    NUM_ECC_MEMS-1:0][     CTR_W-1:0]              ecc_corr_cnt_r;
  logic      [    NUM_ECC_MEMS-1:0][     CTR_W-1:0]              ecc_uncorr_cnt_r;
  logic      [    NUM_ECC_MEMS-1:0]                              ecc_addr_valid_r;
  logic      [    NUM_ECC_MEMS-1:0][    NODE_W-1:0]              ecc_addr_r;
  logic      [           CTR_W-1:0]                              dbl_free_cnt_r;
  logic      [           CTR_W-1:0]                              dbl_alloc_cnt_r;
  logic                                                          err_cell_valid_r;
  cell_ptr_t                                                     err_cell_r;
  logic      [           CTR_W-1:0]                              audit_cnt_r;
  logic      [           CTR_W-1:0]                              sup_src_cnt_r;
  logic      [           CTR_W-1:0]                              sup_dis_cnt_r;
  logic      [           CTR_W-1:0]                              cpy_drop_cnt_r;
  logic      [           CTR_W-1:0]                              cpy_wred_cnt_r;
  logic      [           CTR_W-1:0]                              credit_ovf_cnt_r;
  logic      [           CTR_W-1:0]                              q_cut_cnt_r;

  logic      [           IRQ_W-1:0]                              irq_set;
  logic      [           IRQ_W-1:0]                              irq_clear;
  logic                                                          unused_inputs;

  // Byte-lane merge of a write into a register's current value
  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] wdata,
                                        input logic [3:0] strb);
    logic [31:0] merged;
    for (int i = 0; i < 4; i++) merged[i*8+:8] = strb[i] ? wdata[i*8+:8] : old[i*8+:8];
    return merged;
  endfunction

  function automatic logic [31:0] tc_qmap_image(input logic [NUM_TC-1:0][QPP_W-1:0] qmap);
    logic [31:0] image;
    image = '0;
    for (int k = 0; k < NUM_TC; k++) image[3*k+:QPP_W] = qmap[k];
    return image;
  endfunction

  // ---------------------------------------------------------------------------
  // Setup phase: decode the address, select the read data, register both
  // ---------------------------------------------------------------------------
  assign addr  = {i_paddr[15:2], 2'b00};  // PADDR[1:0] ignored
  assign setup = i_psel && !i_penable;

  always_comb begin
    dec_hit   = 1'b0;
    dec_rsv   = 1'b0;
    dec_wsel  = W_NONE;
    dec_rdata = '0;
    unique case (addr[15:12])
      4'h0: begin
        if (addr[11:8] == 4'h0) begin
          dec_hit = 1'b1;
          unique case (addr[7:0])
            A_ID: dec_rdata = ID_VALUE;
            A_BUILD: dec_rdata = BUILD_VALUE;
            A_CTRL: begin
              dec_wsel  = W_CTRL;
              dec_rdata = 32'(ig_en_r);
            end
            A_STATUS: dec_rdata = 32'(init_done_r);
            A_IRQ_STATUS: begin
              dec_wsel  = W_IRQ_STATUS;
              dec_rdata = 32'(irq_status_r);
            end
            A_IRQ_ENABLE: begin
              dec_wsel  = W_IRQ_ENABLE;
              dec_rdata = 32'(irq_enable_r);
            end
            A_PORT_EN: begin
              dec_wsel  = W_PORT_EN;
              dec_rdata = 32'(port_en_r);
            end
            A_LOSSLESS_TC: begin
              dec_wsel  = W_LOSSLESS_TC;
              dec_rdata = 32'(lossless_tc_r);
            end
            A_TC_QMAP: begin
              dec_wsel  = W_TC_QMAP;
              dec_rdata = tc_qmap_image(tc_qmap_r);
            end
            A_TC_MCQMAP: begin
              dec_wsel  = W_TC_MCQMAP;
              dec_rdata = 32'(tc_mcqmap_r);
            end
            A_ALPHA_MC: begin
              dec_wsel  = W_ALPHA_MC;
              dec_rdata = 32'(alpha_mc_r);
            end
            A_HR_LIMIT: begin
              dec_wsel  = W_HR_LIMIT;
              dec_rdata = 32'(hr_limit_r);
            end
            A_LL_POOL: begin
              dec_wsel  = W_LL_POOL;
              dec_rdata = 32'(ll_pool_r);
            end
            A_HR_POOL: begin
              dec_wsel  = W_HR_POOL;
              dec_rdata = 32'(hr_pool_r);
            end
            A_LL_FLOOR: begin
              dec_wsel  = W_LL_FLOOR;
              dec_rdata = 32'(ll_floor_r);
            end
            A_SHFREE: dec_rdata = 32'(i_adm_status.shfree);
            A_SHARED_USED: dec_rdata = 32'(i_adm_status.shared_used);
            A_LL_USED: dec_rdata = 32'(i_adm_status.ll_used);
            A_HR_USED: dec_rdata = 32'(i_adm_status.hr_used);
            A_MC_USED: dec_rdata = 32'(i_adm_status.mc_used);
            A_FREE_CELLS: dec_rdata = 32'(i_fcm_evt.free_cells);
            A_LEAKED: dec_rdata = 32'(i_adm_status.leaked);
            A_RECLAIM: dec_rdata = {16'(i_adm_status.reclaim_peak), 16'(i_adm_status.reclaim)};
            A_INJ_CTRL: begin
              dec_wsel  = W_INJ_CTRL;
              dec_rdata = {16'd0, inj_mask_r, 5'd0, inj_mem_r};  // arm reads 0
            end
            default: begin
              if (addr[7:5] == 3'b010) begin  // 0x40: XOFF_TH[g]
                dec_wsel  = W_XOFF_TH;
                dec_rdata = 32'(xoff_th_r[addr[4:2]]);
              end else if (addr[7:5] == 3'b011) begin  // 0x60: XON_TH[g]
                dec_wsel  = W_XON_TH;
                dec_rdata = 32'(xon_th_r[addr[4:2]]);
              end else begin
                dec_hit = 1'b0;
                dec_rsv = (addr[7:4] == 4'hB);  // LFSR seed window
              end
            end
          endcase
        end else if (addr[11:8] == 4'h1) begin  // CAL[p][s]
          if (int'(addr[7:6]) < NUM_PIPES && int'(addr[5:2]) < CAL_SLOTS) begin
            dec_hit   = 1'b1;
            dec_wsel  = W_CAL;
            dec_rdata = 32'(cal_r[addr[6+:PIPE_W]][addr[2+:CAL_W]]);
          end
        end else if (addr[11:8] == 4'h2) begin  // CREDIT_INIT[i]
          if (int'(addr[7:2]) < NUM_PORTS) begin
            dec_hit   = 1'b1;
            dec_wsel  = W_CREDIT;
            dec_rdata = 32'(credit_init_r[addr[2+:PORT_W]]);
          end
        end else if (addr[11:8] == 4'h4) begin
          dec_rsv = 1'b1;  // PFC watchdog window
        end
      end
      4'h1: begin  // QCFG, QMIN, QUANTUM of queue q
        if (int'(addr[11:4]) < NUM_QUEUES && addr[3:2] != 2'd3) begin
          dec_hit = 1'b1;
          unique case (addr[3:2])
            2'd0: begin
              dec_wsel  = W_QCFG;
              dec_rdata = 32'({q_sp_r[addr[4+:QUEUE_W]], q_alpha_r[addr[4+:QUEUE_W]]});
            end
            2'd1: begin
              dec_wsel = W_QMIN;
              if (int'(addr[11:4]) < NUM_UC_QUEUES) dec_rdata = 32'(qmin_r[addr[4+:UCQ_W]]);
            end
            default: begin
              dec_wsel  = W_QUANTUM;
              dec_rdata = 32'(quantum_r[addr[4+:QUEUE_W]]);
            end
          endcase
        end
      end
      4'h2: begin  // QDEPTH[q]
        if (int'(addr[11:2]) < NUM_QUEUES) begin
          dec_hit   = 1'b1;
          dec_rdata = 32'(i_qdepth[addr[2+:QUEUE_W]]);
        end
      end
      4'h3: begin
        if (addr[11:8] == 4'h0) begin  // RX, TX, DROP frames of port i
          if (int'(addr[7:4]) < NUM_PORTS && addr[3:2] != 2'd3) begin
            dec_hit = 1'b1;
            unique case (addr[3:2])
              2'd0: dec_rdata = rx_cnt_r[addr[4+:PORT_W]];
              2'd1: dec_rdata = tx_cnt_r[addr[4+:PORT_W]];
              default: dec_rdata = port_drop_cnt_r[addr[4+:PORT_W]];
            endcase
          end
        end else if (addr[11:8] == 4'h2) begin  // DROP[r]
          if (int'(addr[7:2]) < NUM_DROP_REASONS) begin
            dec_hit   = 1'b1;
            dec_rdata = drop_cnt_r[addr[2+:DROP_W]];
          end
        end else if (addr[11:8] == 4'h3) begin
          dec_hit = 1'b1;
          if (addr[7:5] == 3'b000) begin  // ECC_CORR[m], ECC_UNCORR[m]
            dec_rdata = addr[2] ? ecc_uncorr_cnt_r[addr[4:3]] : ecc_corr_cnt_r[addr[4:3]];
          end else if (addr[7:4] == 4'h2) begin  // ECC_ADDR[m]
            dec_rdata = {ecc_addr_valid_r[addr[3:2]], ECC_ADDR_W'(ecc_addr_r[addr[3:2]])};
          end else begin
            unique case (addr[7:0])
              A_DBL_FREE: dec_rdata = dbl_free_cnt_r;
              A_DBL_ALLOC: dec_rdata = dbl_alloc_cnt_r;
              A_ERR_CELL: dec_rdata = {err_cell_valid_r, 15'd0, ERR_CELL_W'(err_cell_r)};
              A_AUDIT_ERR: dec_rdata = audit_cnt_r;
              A_SUP_SRC: dec_rdata = sup_src_cnt_r;
              A_SUP_DIS: dec_rdata = sup_dis_cnt_r;
              A_CPY_DROP: dec_rdata = cpy_drop_cnt_r;
              A_CREDIT_OVF: dec_rdata = credit_ovf_cnt_r;
              A_Q_CUT: dec_rdata = q_cut_cnt_r;
              A_CPY_WRED: dec_rdata = cpy_wred_cnt_r;
              default: dec_hit = 1'b0;
            endcase
          end
        end
      end
      default: ;
    endcase
    if (!dec_hit) begin
      dec_rdata = '0;
      dec_wsel  = W_NONE;
      if (addr[15:12] == 4'h4 || addr[15:12] == 4'h5) dec_rsv = 1'b1;  // shaper, WRED windows
    end
  end

  // Unit windows: the request goes out in both phases, the answer comes back in the setup
  // phase. A mapped unit register takes precedence over a reserved address.
  assign o_ureq = '{
          setup: setup,
          write: i_pwrite,
          wr: i_psel && i_penable && i_pwrite && pready_r,
          addr: addr,
          wdata: i_pwdata,
          strb: i_pstrb
      };

  always_comb begin
    unit_hit   = 1'b0;
    unit_err   = 1'b0;
    unit_rdata = '0;
    for (int u = 0; u < CSR_UNITS; u++) begin
      unit_hits[u] = i_ursp[u].hit;
      if (i_ursp[u].hit) begin
        unit_hit   = 1'b1;
        unit_err   = unit_err || i_ursp[u].err;
        unit_rdata = unit_rdata | i_ursp[u].rdata;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prdata_r <= '0;
      pready_r <= 1'b0;
      pslverr_r <= 1'b0;
      wsel_r <= W_NONE;
      addr_r <= '0;
    end else begin
      pready_r  <= setup;  // high in the access phase
      pslverr_r <= setup && ((!dec_hit && !unit_hit && !dec_rsv) || (unit_hit && i_pwrite && unit_err));
      if (setup) begin
        prdata_r <= i_pwrite ? '0 : (dec_rdata | unit_rdata);
        wsel_r   <= i_pwrite ? dec_wsel : W_NONE;
        addr_r   <= addr;
      end
    end
  end

  assign o_prdata = prdata_r;
  assign o_pready = pready_r;
  assign o_pslverr = pslverr_r;

  // ---------------------------------------------------------------------------
  // Access phase: writes with the registered decode
  // ---------------------------------------------------------------------------
  assign wr_en = i_psel && i_penable && i_pwrite && pready_r;
  always_comb begin
    for (int i = 0; i < IRQ_W; i++) begin
      irq_clear[i] = wr_en && (wsel_r == W_IRQ_STATUS) && i_pstrb[i/8] && i_pwdata[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ig_en_r <= '1;
      irq_enable_r <= '0;
      port_en_r <= '1;
      lossless_tc_r <= tc_map_t'(DEF_LOSSLESS_TC);
      for (int k = 0; k < NUM_TC; k++) begin
        tc_qmap_r[k] <= QPP_W'(k * QUEUES_PER_PORT / NUM_TC);
        tc_mcqmap_r[k] <= (k >= NUM_TC / 2);
        xoff_th_r[k] <= REG_W'(DEF_XOFF_TH);
        xon_th_r[k] <= REG_W'(DEF_XON_TH);
      end
      alpha_mc_r <= '0;
      hr_limit_r <= HR_LIMIT_W'(HR_LIMIT_CELLS);
      ll_pool_r  <= REG_W'(DEF_LL_POOL);
      hr_pool_r  <= REG_W'(DEF_HR_POOL);
      ll_floor_r <= REG_W'(DEF_LL_FLOOR);
      inj_mem_r  <= '0;
      inj_mask_r <= '0;
      inj_arm_r  <= 1'b0;
    end else begin
      inj_arm_r <= wr_en && (wsel_r == W_INJ_CTRL) && i_pstrb[3] && i_pwdata[31];
      if (wr_en) begin
        unique case (wsel_r)
          W_CTRL: ig_en_r <= NUM_PIPES'(merge(32'(ig_en_r), i_pwdata, i_pstrb));
          W_IRQ_ENABLE: irq_enable_r <= IRQ_W'(merge(32'(irq_enable_r), i_pwdata, i_pstrb));
          W_PORT_EN: port_en_r <= NUM_PORTS'(merge(32'(port_en_r), i_pwdata, i_pstrb));
          W_LOSSLESS_TC: lossless_tc_r <= NUM_TC'(merge(32'(lossless_tc_r), i_pwdata, i_pstrb));
          W_TC_QMAP: begin
            logic [31:0] image;
            image = merge(tc_qmap_image(tc_qmap_r), i_pwdata, i_pstrb);
            for (int k = 0; k < NUM_TC; k++) tc_qmap_r[k] <= image[3*k+:QPP_W];
          end
          W_TC_MCQMAP: tc_mcqmap_r <= NUM_TC'(merge(32'(tc_mcqmap_r), i_pwdata, i_pstrb));
          W_ALPHA_MC: alpha_mc_r <= ALPHA_W'(merge(32'(alpha_mc_r), i_pwdata, i_pstrb));
          W_HR_LIMIT: hr_limit_r <= HR_LIMIT_W'(merge(32'(hr_limit_r), i_pwdata, i_pstrb));
          W_LL_POOL: ll_pool_r <= REG_W'(merge(32'(ll_pool_r), i_pwdata, i_pstrb));
          W_HR_POOL: hr_pool_r <= REG_W'(merge(32'(hr_pool_r), i_pwdata, i_pstrb));
          W_LL_FLOOR: ll_floor_r <= REG_W'(merge(32'(ll_floor_r), i_pwdata, i_pstrb));
          W_XOFF_TH: begin
            xoff_th_r[addr_r[4:2]] <= REG_W'(merge(32'(xoff_th_r[addr_r[4:2]]), i_pwdata, i_pstrb));
          end
          W_XON_TH: begin
            xon_th_r[addr_r[4:2]] <= REG_W'(merge(32'(xon_th_r[addr_r[4:2]]), i_pwdata, i_pstrb));
          end
          W_INJ_CTRL: begin
            if (i_pstrb[0]) inj_mem_r <= i_pwdata[INJ_MEM_W-1:0];
            if (i_pstrb[1]) inj_mask_r <= i_pwdata[15:8];
          end
          default: ;
        endcase
      end
    end
  end

  // Arrays: one write port each, element selected by the registered address
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < NUM_PIPES; p++) begin
        for (int s = 0; s < CAL_SLOTS; s++) cal_r[p][s] <= PPORT_W'(s % PORTS_PER_PIPE);
      end
      credit_init_r <= {NUM_PORTS{CREDIT_W'(DEF_CREDIT)}};
      q_alpha_r <= '0;
      q_sp_r <= '0;
      qmin_r <= {NUM_UC_QUEUES{REG_W'(DEF_QMIN)}};
      quantum_r <= {NUM_QUEUES{REG_W'(DEF_QUANTUM)}};
    end else if (wr_en) begin
      if (wsel_r == W_CAL) begin
        cal_r[addr_r[6+:PIPE_W]][addr_r[2+:CAL_W]] <=
            PPORT_W'(merge(32'(cal_r[addr_r[6+:PIPE_W]][addr_r[2+:CAL_W]]), i_pwdata, i_pstrb));
      end
      if (wsel_r == W_CREDIT) begin
        credit_init_r[addr_r[2+:PORT_W]] <=
            CREDIT_W'(merge(32'(credit_init_r[addr_r[2+:PORT_W]]), i_pwdata, i_pstrb));
      end
      if (wsel_r == W_QCFG && i_pstrb[0]) begin
        q_alpha_r[addr_r[4+:QUEUE_W]] <= i_pwdata[ALPHA_W-1:0];
        q_sp_r[addr_r[4+:QUEUE_W]] <= i_pwdata[4];
      end
      if (wsel_r == W_QMIN && int'(addr_r[11:4]) < NUM_UC_QUEUES) begin  // multicast: ignored
        qmin_r[addr_r[4+:UCQ_W]] <= REG_W'(merge(32'(qmin_r[addr_r[4+:UCQ_W]]), i_pwdata, i_pstrb));
      end
      if (wsel_r == W_QUANTUM) begin
        quantum_r[addr_r[4+:QUEUE_W]] <=
            REG_W'(merge(32'(quantum_r[addr_r[4+:QUEUE_W]]), i_pwdata, i_pstrb));
      end
    end
  end

  // Configuration out: straight from the registers
  always_comb begin
    o_cfg.ig_en = ig_en_r;
    o_cfg.port_en = port_en_r;
    o_cfg.lossless_tc = lossless_tc_r;
    o_cfg.tc_qmap = tc_qmap_r;
    o_cfg.tc_mcqmap = tc_mcqmap_r;
    o_cfg.ll_pool = cnt_t'(ll_pool_r);
    o_cfg.hr_pool = cnt_t'(hr_pool_r);
    o_cfg.ll_floor = cnt_t'(ll_floor_r);
    for (int k = 0; k < NUM_TC; k++) begin
      o_cfg.xoff_th[k] = CNT_W'(xoff_th_r[k]);
      o_cfg.xon_th[k]  = CNT_W'(xon_th_r[k]);
    end
    o_cfg.hr_limit = hr_limit_r;
    o_cfg.alpha_mc = alpha_t'(alpha_mc_r);
    for (int q = 0; q < NUM_UC_QUEUES; q++) o_cfg.qmin[q] = CNT_W'(qmin_r[q]);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      o_cfg.alpha[q]   = q_alpha_r[q];
      o_cfg.quantum[q] = QUANT_W'(quantum_r[q]);
    end
    o_cfg.sp = q_sp_r;
    o_cfg.cal = cal_r;
    o_cfg.credit_init = credit_init_r;
    o_cfg.inj_arm = inj_arm_r;
    o_cfg.inj_mem = mem_e'(inj_mem_r);
    o_cfg.inj_mask = inj_mask_r;
  end

  // ---------------------------------------------------------------------------
  // Status and interrupts
  // ---------------------------------------------------------------------------
  always_comb begin
    irq_set = '0;
    for (int m = 0; m < NUM_ECC_MEMS; m++) begin
      irq_set[IRQ_ECC_CORR]   = irq_set[IRQ_ECC_CORR] | (ecc_evt_r[m].corr != '0);
      irq_set[IRQ_ECC_UNCORR] = irq_set[IRQ_ECC_UNCORR] | (ecc_evt_r[m].uncorr != '0);
    end
    irq_set[IRQ_DBL_FREE] = dbl_free_r;
    irq_set[IRQ_DBL_ALLOC] = dbl_alloc_r;
    irq_set[IRQ_AUDIT] = audit_err_r;
    irq_set[IRQ_CREDIT_OVF] = |credit_ovf_r;
    irq_set[IRQ_Q_CUT] = |q_cut_r;
    irq_set[IRQ_INJ_DONE] = inj_done_r;
    irq_set[IRQ_WD_ENTRY] = wd_evt_r.entry;
    irq_set[IRQ_WD_EXIT] = wd_evt_r.exit;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_r <= 1'b0;
      init_done_r <= 1'b0;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;  // a new event wins over W1C
      irq_r <= |(irq_status_r & irq_enable_r);
      init_done_r <= i_fcm_init_done;
    end
  end

  assign o_init_done = init_done_r;
  assign o_irq = irq_r;

  // ---------------------------------------------------------------------------
  // Counters: events registered, increments registered, then one 32-bit add
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ing_evt_r <= '0;
      rd_evt_r <= '0;
      mcr_evt_r <= '0;
      credit_ovf_r <= '0;
      dbl_free_r <= 1'b0;
      dbl_alloc_r <= 1'b0;
      err_ptr_r <= '0;
      audit_err_r <= 1'b0;
      ecc_evt_r <= '0;
      inj_done_r <= 1'b0;
      q_cut_r <= '0;
      wd_evt_r <= '0;
    end else begin
      ing_evt_r <= i_ing_evt;
      rd_evt_r  <= i_rd_evt;
      mcr_evt_r <= i_mcr_evt;
      for (int p = 0; p < NUM_PIPES; p++) credit_ovf_r[p] <= i_sch_evt[p].credit_ovf;
      dbl_free_r <= i_fcm_evt.dbl_free;
      dbl_alloc_r <= i_fcm_evt.dbl_alloc;
      err_ptr_r <= i_fcm_evt.ptr;
      audit_err_r <= i_fcm_evt.audit_err;
      ecc_evt_r <= i_ecc_evt;
      inj_done_r <= i_inj_done || i_fcm_evt.inj_done;
      q_cut_r <= i_q_cut;
      wd_evt_r <= i_wd_evt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_inc_r <= '0;
      tx_inc_r <= '0;
      port_drop_inc_r <= '0;
      drop_inc_r <= '0;
      cov_inc_r <= '0;
      cut_grp_r <= '0;
      cut_inc_r <= '0;
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        logic [PORT_INC_W-1:0] rx;
        logic [PORT_INC_W-1:0] tx;
        logic [DROP_INC_W-1:0] dropped;
        rx = '0;
        tx = '0;
        dropped = '0;
        for (int p = 0; p < NUM_PIPES; p++) begin
          rx = rx + PORT_INC_W'(ing_evt_r[p].rx && int'(ing_evt_r[p].rx_port) == i);
          tx = tx + PORT_INC_W'(rd_evt_r[p].tx && int'(rd_evt_r[p].tx_port) == i);
          dropped = dropped + DROP_INC_W'(ing_evt_r[p].drop && int'(ing_evt_r[p].drop_port) == i) +
              DROP_INC_W'(rd_evt_r[p].drain && int'(rd_evt_r[p].drain_port) == i);
        end
        rx_inc_r[i] <= rx;
        tx_inc_r[i] <= tx;
        port_drop_inc_r[i] <= dropped;
      end
      for (int r = 0; r < NUM_DROP_REASONS; r++) begin
        logic [DROP_INC_W-1:0] n;
        n = '0;
        for (int p = 0; p < NUM_PIPES; p++) begin
          n = n + DROP_INC_W'(ing_evt_r[p].drop && int'(ing_evt_r[p].reason) == r);
          n = n + DROP_INC_W'(rd_evt_r[p].drain && int'(rd_evt_r[p].drain_reason) == r);
        end
        drop_inc_r[r] <= n;
      end
      begin
        logic [COV_INC_W-1:0] n;
        n = '0;
        for (int p = 0; p < NUM_PIPES; p++) begin
          for (int i = 0; i < NUM_PORTS; i++) n = n + COV_INC_W'(credit_ovf_r[p][i]);
        end
        cov_inc_r <= n;
      end
      for (int g = 0; g < CUT_GROUPS; g++) begin
        logic [CUT_GRP_W-1:0] n;
        n = '0;
        for (int k = 0; k < CUT_GROUP; k++) begin
          if (g * CUT_GROUP + k < NUM_QUEUES) n = n + CUT_GRP_W'(q_cut_r[g*CUT_GROUP+k]);
        end
        cut_grp_r[g] <= n;
      end
      begin
        logic [CUT_INC_W-1:0] n;
        n = '0;
        for (int g = 0; g < CUT_GROUPS; g++) n = n + CUT_INC_W'(cut_grp_r[g]);
        cut_inc_r <= n;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_cnt_r <= '0;
      tx_cnt_r <= '0;
      port_drop_cnt_r <= '0;
      drop_cnt_r <= '0;
      ecc_corr_cnt_r <= '0;
      ecc_uncorr_cnt_r <= '0;
      ecc_addr_valid_r <= '0;
      ecc_addr_r <= '0;
      dbl_free_cnt_r <= '0;
      dbl_alloc_cnt_r <= '0;
      err_cell_valid_r <= 1'b0;
      err_cell_r <= '0;
      audit_cnt_r <= '0;
      sup_src_cnt_r <= '0;
      sup_dis_cnt_r <= '0;
      cpy_drop_cnt_r <= '0;
      cpy_wred_cnt_r <= '0;
      credit_ovf_cnt_r <= '0;
      q_cut_cnt_r <= '0;
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        rx_cnt_r[i] <= rx_cnt_r[i] + CTR_W'(rx_inc_r[i]);
        tx_cnt_r[i] <= tx_cnt_r[i] + CTR_W'(tx_inc_r[i]);
        port_drop_cnt_r[i] <= port_drop_cnt_r[i] + CTR_W'(port_drop_inc_r[i]);
      end
      for (int r = 0; r < NUM_DROP_REASONS; r++) begin
        drop_cnt_r[r] <= drop_cnt_r[r] + CTR_W'(drop_inc_r[r]);
      end
      for (int m = 0; m < NUM_ECC_MEMS; m++) begin
        ecc_corr_cnt_r[m]   <= ecc_corr_cnt_r[m] + CTR_W'(ecc_evt_r[m].corr);
        ecc_uncorr_cnt_r[m] <= ecc_uncorr_cnt_r[m] + CTR_W'(ecc_evt_r[m].uncorr);
        if (!ecc_addr_valid_r[m] && (ecc_evt_r[m].corr != '0 || ecc_evt_r[m].uncorr != '0)) begin
          ecc_addr_valid_r[m] <= 1'b1;
          ecc_addr_r[m] <= ecc_evt_r[m].addr;
        end
      end
      dbl_free_cnt_r  <= dbl_free_cnt_r + CTR_W'(dbl_free_r);
      dbl_alloc_cnt_r <= dbl_alloc_cnt_r + CTR_W'(dbl_alloc_r);
      if (!err_cell_valid_r && (dbl_free_r || dbl_alloc_r)) begin
        err_cell_valid_r <= 1'b1;
        err_cell_r <= err_ptr_r;
      end
      audit_cnt_r <= audit_cnt_r + CTR_W'(audit_err_r);
      sup_src_cnt_r <= sup_src_cnt_r + CTR_W'(mcr_evt_r.sup_src[0]) + CTR_W'(mcr_evt_r.sup_src[1]);
      sup_dis_cnt_r <= sup_dis_cnt_r + CTR_W'(mcr_evt_r.sup_dis[0]) + CTR_W'(mcr_evt_r.sup_dis[1]);
      cpy_drop_cnt_r <= cpy_drop_cnt_r + CTR_W'(mcr_evt_r.cpy_drop[0]) + CTR_W'(mcr_evt_r.cpy_drop[1]);
      cpy_wred_cnt_r <= cpy_wred_cnt_r + CTR_W'(mcr_evt_r.wred[0]) + CTR_W'(mcr_evt_r.wred[1]);
      credit_ovf_cnt_r <= credit_ovf_cnt_r + CTR_W'(cov_inc_r);
      q_cut_cnt_r <= q_cut_cnt_r + CTR_W'(cut_inc_r);
    end
  end

  assign unused_inputs = ^{i_pprot, addr_r[15:12], addr_r[3:0], ll_pool_r, hr_pool_r,
                           ll_floor_r, xoff_th_r, xon_th_r, qmin_r};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if (CNT_W > REG_W || CELL_W > ERR_CELL_W || NODE_W > ECC_ADDR_W) begin : g_width_check
    $error("stf_csr: a field of the register map is narrower than its source");
  end

`ifndef SYNTHESIS
  // APB4: an access phase follows its setup phase with the same transfer
  a_apb_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_psel && i_penable |-> $past(
      i_psel && !i_penable
  ));
  a_apb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_psel && i_penable |-> $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ));
  a_apb_setup_to_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup |=> i_psel && i_penable);
  a_pready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_psel && i_penable |-> o_pready);
  a_pslverr_with_pready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready);
  a_inj_arm_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inj_arm_r |=> !inj_arm_r);
  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == $past(
      |(irq_status_r & irq_enable_r)
  ));
  // A register window belongs to one unit, and never overlaps the registers kept here
  a_unit_one_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    setup |-> $onehot0(unit_hits) && !(unit_hit && dec_hit));
`endif

endmodule
