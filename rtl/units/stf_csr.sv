// Registers: APB4 slave, configuration to every unit, status and interrupts; statistics
// in stf_csr_stats. Register map: interface specification, "Register map". Decode and read
// data are registered in the setup phase; counter reads and writes wait for stf_csr_stats,
// unit window accesses for the unit's registered answer.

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
    // PORT_EN as it stands in the next cycle, from flops: stf_sch registers it
    output port_map_t                      o_port_en_nxt,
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
    input  cnt_t        [      NUM_PG-1:0] i_pg_p,
    input  cnt_t        [      NUM_PG-1:0] i_pg_hr,
    input  logic        [   NUM_PORTS-1:0][NUM_TC-1:0] i_pfc_xoff,
    input  logic        [   NUM_PORTS-1:0][NUM_TC-1:0] i_pfc_pause,
    // SOP requests, for the LOSSLESS_TC rule
    input  logic        [   NUM_PIPES-1:0]             i_adm_req_valid,
    input  adm_req_t    [   NUM_PIPES-1:0]             i_adm_req,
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

  localparam int REG_W = 16;  // width of the QUANTUM, FREE_CELLS, LEAKED and RECLAIM fields
  localparam int HR_LIMIT_W = CCNT_W + 2;
  localparam int INJ_MEM_W = 3;
  localparam int CAL_W = $clog2(CAL_SLOTS);
  localparam int LL_TC_MAX = QM_LL_SLOTS;  // lossless TCs stf_qm can account per port
  localparam int STATS_MIN_WAIT = 4;  // wait states of a statistics read, at least
  localparam int LL_VIS_LAG = ADM_WAIT + 2;  // SOP request to the LL_USED/HR_USED with its cell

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
  logic                                                          dec_win;  // a unit window
  logic                                                          unit_hit;
  logic      [           CSR_UNITS-1:0]                          unit_hits;
  logic      [                31:0]                              unit_rdata;
  csr_req_t                                                      apb_req;  // to stf_csr_stats
  csr_req_t                                                      ureq_r;
  logic                                                          win_wr_r;
  logic      [         CSR_RSP_LAT:0]                            win_rd_r;
  logic      [                31:0]                              dec_rdata;
  logic      [                31:0]                              prdata_r;
  logic                                                          pready_r;
  logic                                                          pslverr_r;

  // Configuration
  logic      [       NUM_PIPES-1:0]                              ig_en_r;
  logic      [           IRQ_W-1:0]                              irq_status_r;
  logic      [           IRQ_W-1:0]                              irq_enable_r;
  port_map_t                                                     port_en_r;
  port_map_t                                                     port_en_nxt;
  logic                                                          port_en_wr_r;
  port_map_t                                                     port_en_wval_r;
  tc_map_t                                                       lossless_tc_r;
  logic      [          NUM_TC-1:0][     QPP_W-1:0]              tc_qmap_r;
  logic      [          NUM_TC-1:0]                              tc_mcqmap_r;
  logic      [         ALPHA_W-1:0]                              alpha_mc_r;
  logic      [      HR_LIMIT_W-1:0]                              hr_limit_r;
  logic      [           CNT_W-1:0]                              ll_pool_r;
  logic      [           CNT_W-1:0]                              hr_pool_r;
  logic      [           CNT_W-1:0]                              ll_floor_r;
  logic      [          NUM_TC-1:0][     CNT_W-1:0]              xoff_th_r;
  logic      [          NUM_TC-1:0][     CNT_W-1:0]              xon_th_r;
  logic      [       INJ_MEM_W-1:0]                              inj_mem_r;
  logic      [      SECDED_MAX-1:0]                              inj_mask_r;
  logic                                                          inj_arm_r;
  logic      [       NUM_PIPES-1:0][ CAL_SLOTS-1:0][PPORT_W-1:0] cal_r;
  logic      [       NUM_PORTS-1:0][  CREDIT_W-1:0]              credit_init_r;
  logic      [      NUM_QUEUES-1:0][   ALPHA_W-1:0]              q_alpha_r;
  logic      [      NUM_QUEUES-1:0]                              q_sp_r;
  logic      [   NUM_UC_QUEUES-1:0][     CNT_W-1:0]              qmin_r;
  logic      [      NUM_QUEUES-1:0][     REG_W-1:0]              quantum_r;
  logic                                                          init_done_r;
  logic                                                          irq_r;

  // Statistics and refused writes
  logic                                                          stats_hit;
  logic                                                          stats_wait;
  logic                                                          stats_rd_done;
  logic      [                31:0]                              stats_rdata;
  logic                                                          stats_clear_done;
  stat_irq_t                                                     stats_irq;
  logic                                                          dec_ll_reg;
  logic                                                          ll_pend_r;
  logic                                                          ll_is_tc_r;
  logic                                                          ll_refuse;
  logic                                                          ll_req_now;
  logic      [        LL_VIS_LAG-2:0]                            ll_req_hist_r;
  logic                                                          ll_busy;
  logic      [                31:0]                              ll_image;
  wd_evt_t                                                       wd_evt_r;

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
    dec_win   = 1'b0;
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
                dec_win = (addr[7:4] == 4'hB);  // LFSR seeds, stf_cng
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
          dec_win = 1'b1;  // PFC watchdog, stf_cng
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
      default: ;
    endcase
    if (!dec_hit) begin
      dec_rdata = '0;
      dec_wsel  = W_NONE;
      if (addr[15:12] == 4'h4 || addr[15:12] == 4'h5) dec_win = 1'b1;  // shapers, WRED
    end
  end

  // Writes the design cannot account are refused (PSLVERR, old value kept): stf_qm tracks
  // LL_TC_MAX lossless queues per port, and a lossless queue must not move while it holds
  // cells or while a lossless SOP is on its way to them (interface specification,
  // "Statistics", configuration rules). stf_adm takes LOSSLESS_TC and TC_QMAP in the SOP
  // request cycle, and LL_USED/HR_USED hold the frame's first cell LL_VIS_LAG cycles later,
  // so the rule is taken in the first access cycle (that cycle's requests seen) and the
  // write done at its end; PREADY and PSLVERR follow in the next cycle.
  assign dec_ll_reg = setup && i_pwrite && (dec_wsel == W_LOSSLESS_TC || dec_wsel == W_TC_QMAP);

  always_comb begin
    ll_req_now = 1'b0;
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (i_adm_req_valid[p] && lossless_tc_r[i_adm_req[p].tc]) ll_req_now = 1'b1;
    end
    ll_busy = (i_adm_status.ll_used != '0) || (i_adm_status.hr_used != '0) || ll_req_now ||
        (ll_req_hist_r != '0);
    ll_refuse = 1'b0;
    if (ll_is_tc_r) begin
      ll_image = merge(32'(lossless_tc_r), i_pwdata, i_pstrb);
      ll_refuse = ($countones(ll_image[NUM_TC-1:0]) > LL_TC_MAX) ||
          (ll_busy && ll_image[NUM_TC-1:0] != lossless_tc_r);
      // stf_qm keeps one TC per lossless queue: two lossless TCs never share a queue
      for (int k = 0; k < NUM_TC; k++) begin
        for (int j = k + 1; j < NUM_TC; j++) begin
          if (ll_image[k] && ll_image[j] && tc_qmap_r[k] == tc_qmap_r[j]) ll_refuse = 1'b1;
        end
      end
    end else begin
      ll_image = merge(tc_qmap_image(tc_qmap_r), i_pwdata, i_pstrb);
      for (int k = 0; k < NUM_TC; k++) begin
        if (ll_busy && lossless_tc_r[k] && ll_image[3*k+:QPP_W] != tc_qmap_r[k]) ll_refuse = 1'b1;
        for (int j = k + 1; j < NUM_TC; j++) begin
          if (lossless_tc_r[k] && lossless_tc_r[j] &&
              ll_image[3*k+:QPP_W] == ll_image[3*j+:QPP_W]) begin
            ll_refuse = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ll_pend_r <= 1'b0;
      ll_is_tc_r <= 1'b0;
      ll_req_hist_r <= '0;
    end else begin
      ll_pend_r <= dec_ll_reg;
      if (setup) ll_is_tc_r <= (dec_wsel == W_LOSSLESS_TC);
      ll_req_hist_r <= {ll_req_hist_r[LL_VIS_LAG-3:0], ll_req_now};
    end
  end

  // Unit windows: the request leaves a flop the cycle after the setup phase, the units
  // answer CSR_RSP_LAT cycles later from their own flops (csr_req_t). A write applies in
  // the cycle after its request, PREADY with it; a read waits for the answer. No window
  // address gives PSLVERR, so no answer is needed for PSLVERR.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ureq_r   <= '0;
      win_wr_r <= 1'b0;
      win_rd_r <= '0;
    end else begin
      ureq_r.setup <= setup;
      ureq_r.wr    <= setup && i_pwrite;
      if (setup) begin
        ureq_r.write <= i_pwrite;
        ureq_r.addr  <= addr;
        ureq_r.wdata <= i_pwdata;
        ureq_r.strb  <= i_pstrb;
      end
      win_wr_r <= setup && dec_win && i_pwrite;
      win_rd_r <= {win_rd_r[CSR_RSP_LAT-1:0], setup && dec_win && !i_pwrite};
    end
  end

  assign o_ureq = ureq_r;

  always_comb begin
    unit_hit   = 1'b0;
    unit_rdata = '0;
    for (int u = 0; u < CSR_UNITS; u++) begin
      unit_hits[u] = i_ursp[u].hit;
      if (i_ursp[u].hit) begin
        unit_hit   = 1'b1;
        unit_rdata = unit_rdata | i_ursp[u].rdata;
      end
    end
  end

  // stf_csr_stats decodes the APB request itself, in the setup phase
  assign apb_req = '{
          setup: setup,
          write: i_pwrite,
          wr: i_psel && i_penable && i_pwrite && pready_r,
          addr: addr,
          wdata: i_pwdata,
          strb: i_pstrb
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prdata_r <= '0;
      pready_r <= 1'b0;
      pslverr_r <= 1'b0;
      wsel_r <= W_NONE;
      addr_r <= '0;
    end else begin
      // High in the first access cycle, or when a statistics access or a window access is
      // done
      pready_r <= (setup && !stats_wait && !dec_ll_reg && !dec_win) || stats_rd_done ||
          ll_pend_r || win_wr_r || win_rd_r[CSR_RSP_LAT];
      pslverr_r <= (setup && !dec_hit && !dec_win && !stats_hit) || (ll_pend_r && ll_refuse);
      if (setup) begin
        prdata_r <= i_pwrite ? '0 : dec_rdata;
        wsel_r   <= (i_pwrite && !dec_ll_reg) ? dec_wsel : W_NONE;
        addr_r   <= addr;
      end else if (stats_rd_done) begin
        prdata_r <= stats_rdata;
      end else if (win_rd_r[CSR_RSP_LAT]) begin
        prdata_r <= unit_rdata;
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
        xoff_th_r[k] <= CNT_W'(DEF_XOFF_TH);
        xon_th_r[k] <= CNT_W'(DEF_XON_TH);
      end
      alpha_mc_r <= '0;
      hr_limit_r <= HR_LIMIT_W'(HR_LIMIT_CELLS);
      ll_pool_r  <= CNT_W'(DEF_LL_POOL);
      hr_pool_r  <= CNT_W'(DEF_HR_POOL);
      ll_floor_r <= CNT_W'(DEF_LL_FLOOR);
      inj_mem_r  <= '0;
      inj_mask_r <= '0;
      inj_arm_r  <= 1'b0;
    end else begin
      inj_arm_r <= wr_en && (wsel_r == W_INJ_CTRL) && i_pstrb[3] && i_pwdata[31];
      port_en_r <= port_en_nxt;
      if (ll_pend_r && !ll_refuse) begin
        if (ll_is_tc_r) lossless_tc_r <= NUM_TC'(ll_image);
        else for (int k = 0; k < NUM_TC; k++) tc_qmap_r[k] <= ll_image[3*k+:QPP_W];
      end
      if (wr_en) begin
        unique case (wsel_r)
          W_CTRL: ig_en_r <= NUM_PIPES'(merge(32'(ig_en_r), i_pwdata, i_pstrb));
          W_IRQ_ENABLE: irq_enable_r <= IRQ_W'(merge(32'(irq_enable_r), i_pwdata, i_pstrb));
          W_TC_MCQMAP: tc_mcqmap_r <= NUM_TC'(merge(32'(tc_mcqmap_r), i_pwdata, i_pstrb));
          W_ALPHA_MC: alpha_mc_r <= ALPHA_W'(merge(32'(alpha_mc_r), i_pwdata, i_pstrb));
          W_HR_LIMIT: hr_limit_r <= HR_LIMIT_W'(merge(32'(hr_limit_r), i_pwdata, i_pstrb));
          W_LL_POOL: ll_pool_r <= CNT_W'(merge(32'(ll_pool_r), i_pwdata, i_pstrb));
          W_HR_POOL: hr_pool_r <= CNT_W'(merge(32'(hr_pool_r), i_pwdata, i_pstrb));
          W_LL_FLOOR: ll_floor_r <= CNT_W'(merge(32'(ll_floor_r), i_pwdata, i_pstrb));
          W_XOFF_TH: begin
            xoff_th_r[addr_r[4:2]] <= CNT_W'(merge(32'(xoff_th_r[addr_r[4:2]]), i_pwdata, i_pstrb));
          end
          W_XON_TH: begin
            xon_th_r[addr_r[4:2]] <= CNT_W'(merge(32'(xon_th_r[addr_r[4:2]]), i_pwdata, i_pstrb));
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

  // PORT_EN: the write and its merged value are taken in the setup phase (it has no wait
  // state, so its access phase is the next cycle), so the value of the next cycle comes
  // from flops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_en_wr_r   <= 1'b0;
      port_en_wval_r <= '1;
    end else begin
      port_en_wr_r <= setup && i_pwrite && (dec_wsel == W_PORT_EN);
      if (setup) port_en_wval_r <= NUM_PORTS'(merge(32'(port_en_r), i_pwdata, i_pstrb));
    end
  end

  assign port_en_nxt   = port_en_wr_r ? port_en_wval_r : port_en_r;
  assign o_port_en_nxt = port_en_nxt;

  // Arrays: one write port each, element selected by the registered address
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < NUM_PIPES; p++) begin
        for (int s = 0; s < CAL_SLOTS; s++) cal_r[p][s] <= PPORT_W'(s % PORTS_PER_PIPE);
      end
      credit_init_r <= {NUM_PORTS{CREDIT_W'(DEF_CREDIT)}};
      q_alpha_r <= '0;
      q_sp_r <= '0;
      for (int q = 0; q < NUM_UC_QUEUES; q++) qmin_r[q] <= CNT_W'(def_qmin(q % QUEUES_PER_PORT));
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
        qmin_r[addr_r[4+:UCQ_W]] <= CNT_W'(merge(32'(qmin_r[addr_r[4+:UCQ_W]]), i_pwdata, i_pstrb));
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
    o_cfg.ll_pool = ll_pool_r;
    o_cfg.hr_pool = hr_pool_r;
    o_cfg.ll_floor = ll_floor_r;
    o_cfg.xoff_th = xoff_th_r;
    o_cfg.xon_th = xon_th_r;
    o_cfg.hr_limit = hr_limit_r;
    o_cfg.alpha_mc = alpha_t'(alpha_mc_r);
    o_cfg.qmin = qmin_r;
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
    irq_set[IRQ_ECC_CORR] = stats_irq.ecc_corr;
    irq_set[IRQ_ECC_UNCORR] = stats_irq.ecc_uncorr;
    irq_set[IRQ_DBL_FREE] = stats_irq.dbl_free;
    irq_set[IRQ_DBL_ALLOC] = stats_irq.dbl_alloc;
    irq_set[IRQ_AUDIT] = stats_irq.audit;
    irq_set[IRQ_CREDIT_OVF] = stats_irq.credit_ovf;
    irq_set[IRQ_Q_CUT] = stats_irq.q_cut;
    irq_set[IRQ_INJ_DONE] = stats_irq.inj_done;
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
      init_done_r <= i_fcm_init_done && stats_clear_done;  // free lists and counter RAMs
    end
  end

  assign o_init_done = init_done_r;
  assign o_irq = irq_r;

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------
  stf_csr_stats u_stats (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_clear_done(stats_clear_done),
      .i_req       (apb_req),
      .o_hit       (stats_hit),
      .o_wait      (stats_wait),
      .o_rd_done   (stats_rd_done),
      .o_rd_data   (stats_rdata),
      .i_ing_evt   (i_ing_evt),
      .i_rd_evt    (i_rd_evt),
      .i_mcr_evt   (i_mcr_evt),
      .i_sch_evt   (i_sch_evt),
      .i_fcm_evt   (i_fcm_evt),
      .i_ecc_evt   (i_ecc_evt),
      .i_inj_done  (i_inj_done),
      .i_q_cut     (i_q_cut),
      .i_qdepth    (i_qdepth),
      .i_pg_p      (i_pg_p),
      .i_pg_hr     (i_pg_hr),
      .i_pfc_xoff  (i_pfc_xoff),
      .i_pfc_pause (i_pfc_pause),
      .o_irq       (stats_irq)
  );

  // Watchdog entries and exits raise their interrupt bits a cycle later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wd_evt_r <= '0;
    end else begin
      wd_evt_r <= i_wd_evt;
    end
  end

  assign unused_inputs = ^{i_pprot, addr_r[15:12], addr_r[3:0]};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if (CNT_W > REG_W) begin : g_width_check
    $error("stf_csr: a field of the register map is narrower than its source");
  end

`ifndef SYNTHESIS
  // APB4: an access phase follows its setup phase, or its own cycle with PREADY low
  a_apb_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && i_psel && i_penable |-> $past(
      i_psel && (!i_penable || !o_pready)
  ));
  a_apb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && i_psel && i_penable |-> $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ));
  a_apb_setup_to_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup |=> i_psel && i_penable);
  // Wait states only for statistics accesses, STATS_MIN_WAIT or more, one for the
  // LOSSLESS_TC and TC_QMAP writes, and the unit windows' (below)
  a_wait_only_stats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    setup && !stats_wait && !dec_ll_reg && !dec_win |=> o_pready);
  // Unit windows: one wait state for a write, CSR_RSP_LAT + 1 for a read
  a_win_write_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    setup && dec_win && i_pwrite |=> !o_pready ##1 o_pready);
  a_win_read_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    setup && dec_win && !i_pwrite |=> !o_pready [* CSR_RSP_LAT + 1] ##1 o_pready);
  a_win_not_stats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup && dec_win |-> !stats_hit);
  a_ll_one_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dec_ll_reg |=> !o_pready ##1 o_pready);
  a_ll_not_stats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_ll_reg |-> !stats_wait);
  a_stats_read_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    setup && stats_hit && !i_pwrite |-> stats_wait);
  a_stats_min_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    setup && stats_wait |=> !o_pready [* STATS_MIN_WAIT]);
  a_stats_done_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stats_rd_done |=> o_pready);
  a_refused_write_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ll_pend_r && ll_refuse |=> $stable(lossless_tc_r) && $stable(tc_qmap_r));
  // LOSSLESS_TC and TC_QMAP change only by a write the rule took
  a_ll_moves_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && ($changed(
      lossless_tc_r
  ) || $changed(
      tc_qmap_r
  )) |-> $past(
      ll_pend_r && !ll_refuse
  ));
  a_pslverr_with_pready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready);
  a_port_en_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    port_en_wr_r |-> wr_en && wsel_r == W_PORT_EN);
  a_inj_arm_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inj_arm_r |=> !inj_arm_r);
  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_irq == $past(
      |(irq_status_r & irq_enable_r)
  ));
  // A register window belongs to one unit, and a unit answers only a window read's request
  // or a window write's
  a_unit_one_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(unit_hits));
  a_unit_hit_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    unit_hit |-> win_rd_r[CSR_RSP_LAT] || $past(win_wr_r, CSR_RSP_LAT));
`endif

endmodule
