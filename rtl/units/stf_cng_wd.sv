// PFC watchdog: a storm timer on a prescaled tick for each lossless queue of each port
// (QM_LL_SLOTS slots a port), storm state to admission and the schedulers, entry and exit
// counts and events, registers 0x0400 ...

module stf_cng_wd
  import stf_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  port_map_t                                 i_port_en,      // PORT_EN
    input  tc_map_t                                   i_lossless_tc,  // LOSSLESS_TC
    input  logic      [       NUM_TC-1:0][ QPP_W-1:0] i_tc_qmap,      // TC_QMAP
    // Received pause state and cached queue heads (stf_qm)
    input  logic      [    NUM_PORTS-1:0][NUM_TC-1:0] i_pause,
    input  logic      [NUM_UC_QUEUES-1:0]             i_q_ready,
    input  logic      [NUM_UC_QUEUES-1:0]             i_q_lossless,
    input  tc_t       [NUM_UC_QUEUES-1:0]             i_q_tc,
    // Storm state, registered: stf_adm drops at SOP, stf_sch drains
    output ucq_map_t                                  o_storm,
    output wd_evt_t                                   o_evt,
    // Register window 0x0400 ... 0x04FF
    input  csr_req_t                                  i_csr_req,
    output csr_rsp_t                                  o_csr_rsp
);

  localparam int SLOTS = QM_LL_SLOTS;
  localparam int NUM_SLOTS = NUM_PORTS * SLOTS;
  localparam int NUM_GROUPS = NUM_SLOTS / WD_CNT_GROUP;
  localparam int GRP_W = $clog2(WD_CNT_GROUP + 1);
  localparam int INC_W = $clog2(NUM_SLOTS + 1);
  localparam int QPP = QUEUES_PER_PORT;
  localparam int CTR_W = 32;

  localparam logic [7:0] A_CTRL = 8'h00;
  localparam logic [7:0] A_TICK = 8'h04;
  localparam logic [7:0] A_DETECT = 8'h08;
  localparam logic [7:0] A_RESTORE = 8'h0C;
  localparam logic [7:0] A_STORM = 8'h10;  // + 4k, k < WD_STORM_WORDS
  localparam logic [7:0] A_ENTRIES = 8'h20;
  localparam logic [7:0] A_EXITS = 8'h24;

  function automatic port_t ucq_port(input int q);
    return port_t'(q >> QPP_W);
  endfunction

  // 0 acts as 1: the compare is against value - 1
  function automatic wd_timer_t minus_one(input wd_timer_t value);
    return (value == '0) ? '0 : value - 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  logic                  en_r;
  wd_timer_t             tick_cfg_r;
  wd_timer_t             detect_cfg_r;
  wd_timer_t             restore_cfg_r;
  wd_timer_t             tick_m1_r;
  wd_timer_t             detect_m1_r;
  wd_timer_t             restore_m1_r;
  logic      [CTR_W-1:0] entries_r;
  logic      [CTR_W-1:0] exits_r;
  ucq_map_t              storm_r;
  logic      [     31:0] wd_rdata;
  logic                  wd_hit;
  logic      [      7:0] reg_addr;
  logic                  in_window;

  assign in_window = (i_csr_req.addr[15:8] == 8'h04);
  assign reg_addr  = i_csr_req.addr[7:0];

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] wdata,
                                        input logic [3:0] strb);
    logic [31:0] merged;
    for (int i = 0; i < 4; i++) merged[i*8+:8] = strb[i] ? wdata[i*8+:8] : old[i*8+:8];
    return merged;
  endfunction

  always_comb begin
    wd_hit   = 1'b0;
    wd_rdata = '0;
    if (in_window) begin
      wd_hit = 1'b1;
      case (reg_addr)
        A_CTRL:    wd_rdata = 32'(en_r);
        A_TICK:    wd_rdata = 32'(tick_cfg_r);
        A_DETECT:  wd_rdata = 32'(detect_cfg_r);
        A_RESTORE: wd_rdata = 32'(restore_cfg_r);
        A_ENTRIES: wd_rdata = entries_r;
        A_EXITS:   wd_rdata = exits_r;
        default: begin
          wd_hit = 1'b0;
          for (int k = 0; k < WD_STORM_WORDS; k++) begin
            if (reg_addr == A_STORM + 8'(4 * k)) begin
              wd_hit = 1'b1;
              for (int j = 0; j < 32; j++) begin
                if (32 * k + j < NUM_UC_QUEUES) wd_rdata[j] = storm_r[32*k+j];
              end
            end
          end
        end
      endcase
    end
    o_csr_rsp.hit   = i_csr_req.setup && wd_hit;
    o_csr_rsp.rdata = i_csr_req.setup ? wd_rdata : '0;
  end

  logic wr_ctrl;
  logic wr_tick;
  logic wr_detect;
  logic wr_restore;
  assign wr_ctrl    = i_csr_req.wr && in_window && (reg_addr == A_CTRL);
  assign wr_tick    = i_csr_req.wr && in_window && (reg_addr == A_TICK);
  assign wr_detect  = i_csr_req.wr && in_window && (reg_addr == A_DETECT);
  assign wr_restore = i_csr_req.wr && in_window && (reg_addr == A_RESTORE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      en_r          <= 1'b0;
      tick_cfg_r    <= WD_TIMER_W'(WD_DEF_TICK);
      detect_cfg_r  <= WD_TIMER_W'(WD_DEF_DETECT);
      restore_cfg_r <= WD_TIMER_W'(WD_DEF_RESTORE);
      tick_m1_r     <= WD_TIMER_W'(WD_DEF_TICK - 1);
      detect_m1_r   <= WD_TIMER_W'(WD_DEF_DETECT - 1);
      restore_m1_r  <= WD_TIMER_W'(WD_DEF_RESTORE - 1);
    end else begin
      if (wr_ctrl && i_csr_req.strb[0]) en_r <= i_csr_req.wdata[0];
      if (wr_tick)
        tick_cfg_r <= WD_TIMER_W'(merge(32'(tick_cfg_r), i_csr_req.wdata, i_csr_req.strb));
      if (wr_detect)
        detect_cfg_r <= WD_TIMER_W'(merge(32'(detect_cfg_r), i_csr_req.wdata, i_csr_req.strb));
      if (wr_restore)
        restore_cfg_r <= WD_TIMER_W'(merge(32'(restore_cfg_r), i_csr_req.wdata, i_csr_req.strb));
      // Compare values a cycle after the write: written while the watchdog is off
      tick_m1_r    <= minus_one(tick_cfg_r);
      detect_m1_r  <= minus_one(detect_cfg_r);
      restore_m1_r <= minus_one(restore_cfg_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Tick: every TICK cycles while enabled, the first TICK + 1 cycles after enabling
  // ---------------------------------------------------------------------------
  wd_timer_t pre_r;
  logic      tick_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pre_r  <= '0;
      tick_r <= 1'b0;
    end else if (!en_r) begin
      pre_r  <= '0;
      tick_r <= 1'b0;
    end else begin
      tick_r <= (pre_r == tick_m1_r);
      pre_r  <= (pre_r == tick_m1_r) ? '0 : pre_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Lossless queues: slot s of every port times the queue of the s-th lossless TC
  // (LOSSLESS_TC has at most QM_LL_SLOTS bits; a second TC on the same queue adds no
  // slot). Only lossless heads are watched, so no other queue needs a timer. A change
  // of the set restarts the watchdog: no storm from the cycle after next, as for a
  // clear of ENABLE (such a write is taken only with LL_USED and HR_USED at 0).
  // ---------------------------------------------------------------------------
  typedef logic [QPP_W-1:0] qsel_t;

  tc_map_t                         lossless_tc_r;  // the configuration, registered on arrival
  logic    [NUM_TC-1:0][QPP_W-1:0] tc_qmap_r;
  logic    [ SLOTS-1:0]            ll_valid;
  qsel_t   [ SLOTS-1:0]            ll_sel;
  logic    [ SLOTS-1:0]            ll_valid_r;
  qsel_t   [ SLOTS-1:0]            ll_sel_r;
  logic                            ll_change;

  // LOSSLESS_TC and TC_QMAP take a cycle to the slots: their writes come with LL_USED and
  // HR_USED at 0, so no slot watches a lossless head across the change
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lossless_tc_r <= tc_map_t'(DEF_LOSSLESS_TC);
      for (int tc = 0; tc < NUM_TC; tc++) tc_qmap_r[tc] <= QPP_W'(tc * QUEUES_PER_PORT / NUM_TC);
    end else begin
      lossless_tc_r <= i_lossless_tc;
      tc_qmap_r     <= i_tc_qmap;
    end
  end

  always_comb begin
    int n;
    n = 0;
    ll_valid = '0;
    ll_sel = '0;
    for (int tc = 0; tc < NUM_TC; tc++) begin
      if (lossless_tc_r[tc] && (n < SLOTS)) begin
        ll_valid[n] = 1'b1;
        ll_sel[n]   = tc_qmap_r[tc];
        for (int s = 0; s < SLOTS; s++) begin
          if ((s < n) && ll_valid[s] && (ll_sel[s] == tc_qmap_r[tc])) ll_valid[n] = 1'b0;
        end
        n = n + 1;
      end
    end
    ll_change = (ll_valid != ll_valid_r);
    for (int s = 0; s < SLOTS; s++) begin
      if (ll_valid[s] && (ll_sel[s] != ll_sel_r[s])) ll_change = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage A: watch per queue, and the storm TC's pause per slot, registered
  // ---------------------------------------------------------------------------
  ucq_map_t watch_r;  // W of the last cycle: paused lossless head on an enabled port
  tc_t [NUM_UC_QUEUES-1:0] head_tc_r;  // head TC of the cycle W was seen in
  ucq_map_t watch;
  logic [NUM_PORTS-1:0][SLOTS-1:0] clear;
  logic [NUM_PORTS-1:0][SLOTS-1:0] clear_r;  // R of the last cycle: storm TC's pause low
  tc_t [NUM_PORTS-1:0][SLOTS-1:0] storm_tc_r;

  always_comb begin
    for (int q = 0; q < NUM_UC_QUEUES; q++) begin
      watch[q] = en_r && i_port_en[ucq_port(q)] && i_q_ready[q] && i_q_lossless[q] &&
          i_pause[ucq_port(q)][i_q_tc[q]];
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int s = 0; s < SLOTS; s++) clear[p][s] = !i_pause[p][storm_tc_r[p][s]];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage B: timers and storm state per slot
  // ---------------------------------------------------------------------------
  wd_timer_t [NUM_PORTS-1:0][SLOTS-1:0] timer_r;
  wd_timer_t [NUM_PORTS-1:0][SLOTS-1:0] timer_nxt;
  logic      [NUM_PORTS-1:0][SLOTS-1:0] sstorm_r;  // the slot's queue is in storm
  logic      [NUM_PORTS-1:0][SLOTS-1:0] sstorm_nxt;
  logic      [NUM_PORTS-1:0][SLOTS-1:0] slot_watch;
  tc_t       [NUM_PORTS-1:0][SLOTS-1:0] slot_tc;
  logic      [NUM_SLOTS-1:0]            enter;
  logic      [NUM_SLOTS-1:0]            leave;
  ucq_map_t                             storm_nxt;

  always_comb begin
    logic [QPP-1:0] port_watch;
    tc_t [QPP-1:0] port_tc;
    logic detect_hit;
    logic restore_hit;
    logic run_broken;
    logic [$clog2(NUM_SLOTS)-1:0] slot;
    storm_nxt = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_watch = watch_r[p*QPP+:QPP];
      port_tc = head_tc_r[p*QPP+:QPP];
      for (int s = 0; s < SLOTS; s++) begin
        slot = ($clog2(NUM_SLOTS))'(p * SLOTS + s);
        slot_watch[p][s] = ll_valid_r[s] && port_watch[ll_sel_r[s]];
        slot_tc[p][s] = port_tc[ll_sel_r[s]];
        detect_hit = timer_r[p][s] >= detect_m1_r;
        restore_hit = timer_r[p][s] >= restore_m1_r;
        enter[slot] = en_r && !ll_change && !sstorm_r[p][s] && slot_watch[p][s] && tick_r &&
            detect_hit;
        leave[slot] = en_r && !ll_change && sstorm_r[p][s] && clear_r[p][s] && tick_r &&
            restore_hit;
        sstorm_nxt[p][s] = en_r && !ll_change && (enter[slot] || (sstorm_r[p][s] && !leave[slot]));
        run_broken = sstorm_r[p][s] ? !clear_r[p][s] : !slot_watch[p][s];
        if (!en_r || ll_change || enter[slot] || leave[slot] || run_broken) begin
          timer_nxt[p][s] = '0;
        end else if (tick_r) begin
          timer_nxt[p][s] = timer_r[p][s] + 1'b1;
        end else begin
          timer_nxt[p][s] = timer_r[p][s];
        end
        if (sstorm_nxt[p][s]) storm_nxt[p*QPP+int'(ll_sel_r[s])] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Entry and exit counts: popcount in groups, then their sum, then the add
  // ---------------------------------------------------------------------------
  logic    [NUM_GROUPS-1:0][GRP_W-1:0] enter_grp_r;
  logic    [NUM_GROUPS-1:0][GRP_W-1:0] leave_grp_r;
  logic    [     INC_W-1:0]            enter_inc_r;
  logic    [     INC_W-1:0]            leave_inc_r;
  wd_evt_t                             evt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ll_valid_r  <= '0;
      ll_sel_r    <= '0;
      watch_r     <= '0;
      head_tc_r   <= '0;
      clear_r     <= '0;
      storm_tc_r  <= '0;
      timer_r     <= '0;
      sstorm_r    <= '0;
      storm_r     <= '0;
      enter_grp_r <= '0;
      leave_grp_r <= '0;
      enter_inc_r <= '0;
      leave_inc_r <= '0;
      entries_r   <= '0;
      exits_r     <= '0;
      evt_r       <= '0;
    end else begin
      ll_valid_r <= ll_valid;
      ll_sel_r   <= ll_sel;
      watch_r    <= watch;
      head_tc_r  <= i_q_tc;
      clear_r    <= clear;
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int s = 0; s < SLOTS; s++) begin
          // The TC that enters the storm is the head's of the cycle that W was seen in
          if (enter[p*SLOTS+s]) storm_tc_r[p][s] <= slot_tc[p][s];
        end
      end
      timer_r  <= timer_nxt;
      sstorm_r <= sstorm_nxt;
      storm_r  <= storm_nxt;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        enter_grp_r[g] <= GRP_W'($countones(enter[g*WD_CNT_GROUP+:WD_CNT_GROUP]));
        leave_grp_r[g] <= GRP_W'($countones(leave[g*WD_CNT_GROUP+:WD_CNT_GROUP]));
      end
      begin
        logic [INC_W-1:0] enter_sum;
        logic [INC_W-1:0] leave_sum;
        enter_sum = '0;
        leave_sum = '0;
        for (int g = 0; g < NUM_GROUPS; g++) begin
          enter_sum = enter_sum + INC_W'(enter_grp_r[g]);
          leave_sum = leave_sum + INC_W'(leave_grp_r[g]);
        end
        enter_inc_r <= enter_sum;
        leave_inc_r <= leave_sum;
      end
      entries_r   <= entries_r + CTR_W'(enter_inc_r);
      exits_r     <= exits_r + CTR_W'(leave_inc_r);
      evt_r.entry <= |enter;
      evt_r.exit  <= |leave;
    end
  end

  assign o_storm = storm_r;
  assign o_evt   = evt_r;

  // Only PORT_EN is used; multicast queue heads never storm
  logic unused_in;
  assign unused_in = i_csr_req.write;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  ucq_map_t watched_untimed;

  initial begin
    assert (NUM_SLOTS % WD_CNT_GROUP == 0)
    else $fatal(1, "entry popcount groups must divide the timer slots");
  end

  a_off_no_storm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$past(
      en_r
  ) |-> storm_r == '0);
  for (genvar q = 0; q < NUM_UC_QUEUES; q++) begin : g_q_chk
    // Entry only at a tick, after the queue was paused for DETECT ticks
    a_enter_at_tick :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) && !$past(
        storm_r[q]
    ) && storm_r[q] |-> $past(
        tick_r && watch_r[q]
    ));
  end
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_chk
    for (genvar s = 0; s < SLOTS; s++) begin : g_slot_chk
      // Exit at a tick after RESTORE ticks of R, or on a change of the lossless set
      a_leave_at_tick :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
          i_rst_n
      ) && $past(
          sstorm_r[p][s]
      ) && !sstorm_r[p][s] && $past(
          en_r && !ll_change
      ) |-> $past(
          tick_r && clear_r[p][s]
      ));
      a_timer_no_wrap :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) timer_r[p][s] != '1);
      a_storm_tc_frozen :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
          i_rst_n
      ) && $past(
          sstorm_r[p][s]
      ) && sstorm_r[p][s] |-> $stable(
          storm_tc_r[p][s]
      ) && $stable(
          ll_sel_r[s]
      ));
      a_slot_valid :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (sstorm_r[p][s] || timer_r[p][s] != '0) |-> ll_valid_r[s]);
    end
  end
  // Only a lossless queue's head is watched (LOSSLESS_TC rule): every watched queue has
  // a slot
  always_comb begin
    for (int q = 0; q < NUM_UC_QUEUES; q++) begin
      logic timed;
      timed = 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        if (ll_valid_r[s] && (ll_sel_r[s] == qsel_t'(q % QPP))) timed = 1'b1;
      end
      watched_untimed[q] = watch_r[q] && !timed;
    end
  end
  c_watched_untimed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) watched_untimed != '0);
  a_evt_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_evt.entry == ((storm_r & ~$past(
      storm_r
  )) != '0));
  // A restart (ENABLE cleared, lossless queues changed) ends storms without an exit
  a_evt_exit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_evt.exit == ($past(
      en_r && !ll_change
  ) && ((~storm_r & $past(
      storm_r
  )) != '0)));
`endif

endmodule
