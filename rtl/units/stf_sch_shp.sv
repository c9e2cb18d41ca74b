// Token-bucket shapers of one stf_sch: a bucket per queue and per port of the pipe, a
// refresh wheel that refills one bucket a cycle from the RATE/BURST table, the dequeue
// charge, and the registers. Token fractions sit in a two-port RAM read by the wheel.

module stf_sch_shp
  import stf_pkg::*;
#(
    parameter int PIPE = 0
) (
    input  logic                                                   i_clk,
    input  logic                                                   i_rst_n,
    // Dequeue to charge; stf_sch leaves drain dequeues out
    input  logic                                                   i_deq_valid,
    input  pport_t                                                 i_deq_port,
    input  logic     [        QSEL_W-1:0]                          i_deq_sel,
    input  len_t                                                   i_deq_len,
    // Queue k of port p: its bucket and its port's bucket conform
    output logic     [PORTS_PER_PIPE-1:0][QUEUES_PER_PORT_ALL-1:0] o_conform,
    // Register window (interface specification, "Shapers")
    input  csr_req_t                                               i_csr_req,
    output csr_rsp_t                                               o_csr_rsp
);

  localparam int QA = QUEUES_PER_PORT_ALL;
  localparam int NB = SHP_BUCKETS;
  localparam int NQB = SHP_QBUCKETS;
  localparam int BYTES_W = SHP_TOK_INT_W - 1;  // unsigned byte counts in token arithmetic
  localparam int MAX_CHARGE = MAX_FRAME_BYTES + 2 ** SHP_OVH_W - 1;
  localparam int CHARGE_W = $clog2(MAX_CHARGE + 1);
  // Lowest T: a charge at T = 0, or two after a RATE write between dequeue and charge
  localparam int TOK_FLOOR_BYTES = 2 * MAX_CHARGE;
  localparam int QIDX_W = 8;  // queue index field of the window, address bits [11:4]

  typedef logic [QSEL_W-1:0] sel_t;
  typedef logic [BYTES_W-1:0] bytes_t;
  typedef logic signed [SHP_TOK_INT_W-1:0] tok_int_t;  // T in whole bytes (floor)
  typedef logic [SHP_FRAC_W-1:0] frac_t;
  typedef logic [CHARGE_W-1:0] charge_t;
  typedef struct packed {
    shp_burst_t burst;
    shp_rate_t  rate;
  } rb_t;

  localparam rb_t RB_RESET = '{burst: shp_burst_t'(DEF_SHP_BURST), rate: SHP_RATE_UNLIMITED};

  function automatic shp_tok_t to_fx(input bytes_t bytes);
    return shp_tok_t'({1'b0, bytes, {SHP_FRAC_W{1'b0}}});
  endfunction

  function automatic shp_bkt_t queue_bucket(input pport_t port, input sel_t sel);
    return shp_bkt_t'(port) * shp_bkt_t'(QA) + shp_bkt_t'(sel);
  endfunction

  function automatic shp_bkt_t port_bucket(input pport_t port);
    return shp_bkt_t'(NQB) + shp_bkt_t'(port);
  endfunction

  // Byte-strobe merge of a register write
  function automatic logic [31:0] apply_strb(input logic [31:0] old, input logic [31:0] wdata,
                                             input logic [3:0] strb);
    logic [31:0] merged;
    for (int i = 0; i < 4; i++) begin
      merged[8*i+:8] = strb[i] ? wdata[8*i+:8] : old[8*i+:8];
    end
    return merged;
  endfunction

  rb_t        [NB-1:0] rb_tab;  // register copy, read by the window
  logic       [NB-1:0] unl_r;  // RATE is the unlimited value
  logic       [NB-1:0] unl_nxt;
  // T = {tok_r, fraction}: a charge is whole bytes and leaves the fraction alone, so only
  // the wheel reads and writes the fraction (frac RAM); the integer part stays in flops
  // for the conform bits and the TOKENS register
  tok_int_t   [NB-1:0] tok_r;
  tok_int_t   [NB-1:0] tok_nxt;
  shp_ovh_t            ovh_r;
  shp_ovh_t            ovh_nxt;
  logic       [NB-1:0] conform;

  // ---------------------------------------------------------------------------
  // Refresh wheel: slot s is stage A in cycle s (mod K), written in stage B a cycle later
  // ---------------------------------------------------------------------------
  shp_bkt_t            slot_r;
  shp_wheel_e          phase_r;
  shp_wheel_e          phase_nxt;
  pport_t              wh_port_r;  // port of the slot's bucket
  pport_t              wh_port_nxt;
  sel_t                wh_sel_r;  // queue within the port (queue phase)
  sel_t                wh_sel_nxt;

  always_comb begin
    phase_nxt   = phase_r;
    wh_port_nxt = wh_port_r;
    wh_sel_nxt  = wh_sel_r;
    unique case (phase_r)
      SHP_WH_QUEUE: begin
        if (wh_sel_r == sel_t'(QA - 1)) begin
          wh_sel_nxt = '0;
          if (wh_port_r == pport_t'(PORTS_PER_PIPE - 1)) begin
            wh_port_nxt = '0;
            phase_nxt   = SHP_WH_PORT;
          end else begin
            wh_port_nxt = wh_port_r + 1'b1;
          end
        end else begin
          wh_sel_nxt = wh_sel_r + 1'b1;
        end
      end
      SHP_WH_PORT: begin
        if (wh_port_r == pport_t'(PORTS_PER_PIPE - 1)) begin
          wh_port_nxt = '0;
          phase_nxt   = (NB == SHP_PERIOD) ? SHP_WH_QUEUE : SHP_WH_IDLE;
        end else begin
          wh_port_nxt = wh_port_r + 1'b1;
        end
      end
      default: begin
        if (slot_r == shp_bkt_t'(SHP_PERIOD - 1)) phase_nxt = SHP_WH_QUEUE;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Charge, stage 1: the dequeue as registered at the end of its cycle
  // ---------------------------------------------------------------------------
  logic       chg1_valid_r;
  pport_t     chg1_port_r;
  sel_t       chg1_sel_r;
  len_t       chg1_len_r;

  // ---------------------------------------------------------------------------
  // RATE/BURST: the register copy in flops answers the window in the setup phase; the
  // wheel reads a RAM copy a cycle ahead of stage A. A write is forwarded to the read of
  // its own cycle (the RAM returns the old word); a row never written reads as reset.
  // ---------------------------------------------------------------------------
  localparam int FIELD_W = SHP_RATE_W;  // RATE, BURST or TOKENS of one bucket

  logic       rb_we;
  logic       rb_wrate;  // RATE, else BURST
  shp_bkt_t   rb_raddr;
  shp_rate_t  rate_rdata;
  shp_burst_t burst_rdata;
  logic [NB-1:0] burst_set_r;  // BURST written since reset (RATE is read only when set)
  logic       fwd_rate_r;  // last cycle wrote the field of the row read then
  logic       fwd_burst_r;
  shp_rate_t  fwd_value_r;
  logic       burst_set_slot_r;
  rb_t        rb_slot;  // RATE and BURST of the wheel's slot, stage A

  // Stage A of the wheel, and stage 2 of the charge: a charge that meets the refill of
  // its bucket folds into it (refill first, then the charge), so the lanes never write
  // the same bucket. The sums are three-operand (one carry-save level and one add).
  logic       match_q;
  logic       match_p;
  logic       merge;
  logic       a_valid;
  shp_rate_t  a_rate;
  shp_burst_t a_burst;
  logic       a_unl;
  bytes_t     sub_len;
  bytes_t     sub_ovh;
  shp_tok_t   a_inc;
  shp_tok_t   a_delta;
  shp_tok_t   a_cap;
  shp_tok_t   a_lim;
  shp_bkt_t   chg_qb;
  shp_bkt_t   chg_pb;

  always_comb begin
    a_valid = (phase_r != SHP_WH_IDLE);
    a_rate  = SHP_RATE_UNLIMITED;
    a_burst = '0;
    a_unl   = 1'b1;
    if (int'(slot_r) < NB) begin
      a_rate  = rb_slot.rate;
      a_burst = rb_slot.burst;
      a_unl   = unl_r[slot_r];
    end
    match_q = chg1_valid_r && (phase_r == SHP_WH_QUEUE) && (wh_port_r == chg1_port_r) &&
        (wh_sel_r == chg1_sel_r);
    match_p = chg1_valid_r && (phase_r == SHP_WH_PORT) && (wh_port_r == chg1_port_r);
    merge = (match_q || match_p) && !a_unl;  // an unlimited bucket is not charged
    sub_len = merge ? bytes_t'(chg1_len_r) : '0;
    sub_ovh = merge ? bytes_t'(ovh_r) : '0;
    a_inc = shp_tok_t'({1'b0, a_rate, {SHP_WHEEL_W{1'b0}}});  // K x RATE
    a_delta = a_inc - to_fx(sub_len) - to_fx(sub_ovh);
    a_cap = to_fx(bytes_t'(a_burst)) - to_fx(sub_len) - to_fx(sub_ovh);
    a_lim = to_fx(bytes_t'(a_burst)) - a_inc;  // T above this would pass the cap
    chg_qb = queue_bucket(chg1_port_r, chg1_sel_r);
    chg_pb = port_bucket(chg1_port_r);
  end

  logic     rf_valid_r;
  shp_bkt_t rf_bkt_r;
  logic     rf_unl_r;
  shp_tok_t rf_delta_r;  // K x RATE - charge
  shp_tok_t rf_cap_r;  // BURST - charge
  shp_tok_t rf_lim_r;  // BURST - K x RATE
  logic     chg2_q_r;  // charge the queue bucket by the charge lane
  logic     chg2_p_r;  // charge the port bucket by the charge lane
  shp_bkt_t chg2_qb_r;
  pport_t   chg2_port_r;  // the port bucket charged: NQB + port
  charge_t  chg2_amt_r;  // len + OVERHEAD

  // ---------------------------------------------------------------------------
  // Stage B and the charge lanes: one refill and two charges a cycle, on distinct buckets
  // ---------------------------------------------------------------------------
  shp_tok_t rf_tok;
  shp_tok_t rf_new;
  logic     rf_over;
  frac_t    rf_frac;
  frac_t    frac_rdata;
  logic     first_round_r;  // the wheel's first round after reset: no fraction written yet
  logic     rf_first_r;
  tok_int_t q_new;
  tok_int_t p_new;
  tok_int_t [           NQB-1:0] tok_q;
  tok_int_t [PORTS_PER_PIPE-1:0] tok_p;

  assign tok_q = tok_r[NQB-1:0];
  assign tok_p = tok_r[NB-1:NQB];

  // Fraction of each bucket: read in stage A at the wheel's slot, written with the refill
  // at the end of stage B; a bucket is read again K cycles after its write. Before its
  // first visit a bucket holds T = BURST, fraction 0.
  stf_ram_tp #(
      .DEPTH        (SHP_PERIOD),
      .WIDTH        (SHP_FRAC_W),
      .FLOP_MAX_BITS(0)
  ) u_frac (
      .i_clk  (i_clk),
      .i_re   (1'b1),
      .i_raddr(slot_r),
      .o_rdata(frac_rdata),
      .i_we   (rf_valid_r),
      .i_waddr(rf_bkt_r),
      .i_wdata(rf_new[SHP_FRAC_W-1:0])
  );

  always_comb begin
    rf_frac = rf_first_r ? '0 : frac_rdata;
    rf_tok  = shp_tok_t'({tok_r[rf_bkt_r], rf_frac});
    rf_over = rf_tok > rf_lim_r;
    rf_new  = (rf_unl_r || rf_over) ? rf_cap_r : rf_tok + rf_delta_r;
    // The queue lane reads only queue buckets, the port lane only port buckets
    q_new   = tok_q[chg2_qb_r] - tok_int_t'(chg2_amt_r);
    p_new   = tok_p[chg2_port_r] - tok_int_t'(chg2_amt_r);
    for (int b = 0; b < NB; b++) begin
      tok_nxt[b] = tok_r[b];
      if (rf_valid_r && (rf_bkt_r == shp_bkt_t'(b))) begin
        tok_nxt[b] = rf_new[SHP_TOK_W-1:SHP_FRAC_W];
      end
      if (b < NQB) begin
        if (chg2_q_r && (chg2_qb_r == shp_bkt_t'(b))) tok_nxt[b] = q_new;
      end else begin
        if (chg2_p_r && (chg2_port_r == pport_t'(b - NQB))) tok_nxt[b] = p_new;
      end
    end
  end

  // Conformance straight from the token flops: a charge written at the end of d + 2 is
  // seen by the port's next choice at d + 3
  always_comb begin
    for (int b = 0; b < NB; b++) begin
      conform[b] = unl_r[b] || !tok_r[b][SHP_TOK_INT_W-1];
    end
    for (int p = 0; p < PORTS_PER_PIPE; p++) begin
      for (int k = 0; k < QA; k++) begin
        o_conform[p][k] = conform[p*QA+k] && conform[NQB+p];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Registers: answer in the setup phase, write in the access phase
  // ---------------------------------------------------------------------------
  logic     [QIDX_W-1:0] dec_q;
  logic     [QIDX_W-1:0] dec_mq;
  port_t                 dec_gport;
  sel_t                  dec_sel;
  logic                  dec_bkt_valid;  // a bucket of this pipe
  shp_bkt_t              dec_bkt;
  logic                  dec_ovh;
  shp_reg_e              dec_reg;
  logic                  dec_hit;
  logic     [      31:0] dec_rdata;
  logic     [      31:0] wr_value;

  always_comb begin
    logic [15:0] addr;
    logic        gport_ok;
    addr = i_csr_req.addr;
    dec_q = addr[11:4];
    dec_mq = dec_q - QIDX_W'(NUM_UC_QUEUES);
    dec_reg = shp_reg_e'(addr[3:2]);
    dec_gport = '0;
    dec_sel = '0;
    gport_ok = 1'b0;
    dec_bkt = '0;
    dec_bkt_valid = 1'b0;
    dec_ovh = (addr[15:12] == 4'h4) && (addr[11:0] == 12'hF00);
    if (addr[15:12] == 4'h4 && addr[11:10] != 2'b11) begin
      // Queue block 0x4000 + 0x10q
      if (dec_q < QIDX_W'(NUM_UC_QUEUES)) begin
        dec_gport = port_t'(dec_q >> QPP_W);
        dec_sel   = sel_t'(dec_q[QPP_W-1:0]);
        gport_ok  = 1'b1;
      end else if (dec_q < QIDX_W'(NUM_QUEUES)) begin
        dec_gport = port_t'(dec_mq >> 1);
        dec_sel   = sel_t'(QUEUES_PER_PORT) + sel_t'(dec_mq[0]);
        gport_ok  = 1'b1;
      end
      dec_bkt = queue_bucket(pport_t'(dec_gport), dec_sel);
    end else if (addr[15:12] == 4'h4 && addr[11:8] == 4'hC) begin
      // Port block 0x4C00 + 0x10g
      gport_ok  = (int'(addr[7:4]) < NUM_PORTS);
      dec_gport = port_t'(addr[7:4]);
      dec_bkt   = port_bucket(pport_t'(dec_gport));
    end
    dec_bkt_valid = gport_ok && (port_pipe(dec_gport) == PIPE_W'(PIPE)) &&
        (dec_reg != SHP_REG_NONE);
    // Both pipes hold OVERHEAD; pipe 0 answers for it
    dec_hit = dec_bkt_valid || (dec_ovh && (PIPE == 0));
  end

  // Read data: each bucket's field picked by the register bits, then one mux on the bucket
  logic [NB-1:0][FIELD_W-1:0] field;
  logic [FIELD_W-1:0] dec_field;

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      unique case (dec_reg)
        SHP_REG_RATE:  field[b] = rb_tab[b].rate;
        SHP_REG_BURST: field[b] = FIELD_W'(rb_tab[b].burst);
        default:       field[b] = FIELD_W'(signed'(tok_r[b]));
      endcase
    end
    dec_field = (int'(dec_bkt) < NB) ? field[dec_bkt] : '0;
    dec_rdata = '0;
    if (dec_bkt_valid) begin
      unique case (dec_reg)
        SHP_REG_RATE, SHP_REG_BURST: dec_rdata = 32'(dec_field);
        SHP_REG_TOKENS: dec_rdata = 32'(signed'(dec_field[SHP_TOK_INT_W-1:0]));
        default: dec_rdata = '0;
      endcase
    end else if (dec_ovh) begin
      dec_rdata = 32'(ovh_r);
    end
  end

  // The access kind is not needed: reads have no side effect, writes come as wr
  logic unused_req;
  assign unused_req = i_csr_req.write ^ (^wr_value[31:SHP_RATE_W]);

  assign o_csr_rsp = '{
          hit: i_csr_req.setup && dec_hit,
          rdata: (i_csr_req.setup && dec_hit) ? dec_rdata : '0
      };

  always_comb begin
    unl_nxt  = unl_r;
    ovh_nxt  = ovh_r;
    // The access phase sees the same decode as its setup phase: the old field is read now
    wr_value = apply_strb(dec_rdata, i_csr_req.wdata, i_csr_req.strb);
    rb_we    = i_csr_req.wr && dec_bkt_valid &&
        ((dec_reg == SHP_REG_RATE) || (dec_reg == SHP_REG_BURST));
    rb_wrate = (dec_reg == SHP_REG_RATE);
    if (rb_we && rb_wrate) begin
      unl_nxt[dec_bkt] = (shp_rate_t'(wr_value) == SHP_RATE_UNLIMITED);
    end
    if (i_csr_req.wr && dec_ovh) begin
      ovh_nxt = shp_ovh_t'(apply_strb(32'(ovh_r), i_csr_req.wdata, i_csr_req.strb));
    end
  end

  assign rb_raddr = slot_r + 1'b1;  // wraps with the wheel

  stf_ram_tp #(
      .DEPTH        (SHP_PERIOD),
      .WIDTH        (SHP_RATE_W),
      .FLOP_MAX_BITS(0)
  ) u_rate (
      .i_clk  (i_clk),
      .i_re   (1'b1),
      .i_raddr(rb_raddr),
      .o_rdata(rate_rdata),
      .i_we   (rb_we && rb_wrate),
      .i_waddr(dec_bkt),
      .i_wdata(shp_rate_t'(wr_value))
  );

  stf_ram_tp #(
      .DEPTH        (SHP_PERIOD),
      .WIDTH        (SHP_BURST_W),
      .FLOP_MAX_BITS(0)
  ) u_burst (
      .i_clk  (i_clk),
      .i_re   (1'b1),
      .i_raddr(rb_raddr),
      .o_rdata(burst_rdata),
      .i_we   (rb_we && !rb_wrate),
      .i_waddr(dec_bkt),
      .i_wdata(shp_burst_t'(wr_value))
  );

  // A RATE never written is unlimited (unl_r), and then not used by the refill
  always_comb begin
    rb_slot.rate = unl_r[slot_r] ? SHP_RATE_UNLIMITED : rate_rdata;
    if (fwd_rate_r) rb_slot.rate = fwd_value_r;
    if (fwd_burst_r) rb_slot.burst = shp_burst_t'(fwd_value_r);
    else if (burst_set_slot_r) rb_slot.burst = burst_rdata;
    else rb_slot.burst = shp_burst_t'(DEF_SHP_BURST);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb_tab <= {NB{RB_RESET}};
      burst_set_r <= '0;
      fwd_rate_r <= 1'b0;
      fwd_burst_r <= 1'b0;
      fwd_value_r <= '0;
      burst_set_slot_r <= 1'b0;
    end else begin
      // One field of one bucket a write
      for (int b = 0; b < NB; b++) begin
        if (rb_we && (dec_bkt == shp_bkt_t'(b))) begin
          if (rb_wrate) begin
            rb_tab[b].rate <= shp_rate_t'(wr_value);
          end else begin
            rb_tab[b].burst <= shp_burst_t'(wr_value);
            burst_set_r[b]  <= 1'b1;
          end
        end
      end
      fwd_rate_r <= rb_we && rb_wrate && (dec_bkt == rb_raddr);
      fwd_burst_r <= rb_we && !rb_wrate && (dec_bkt == rb_raddr);
      fwd_value_r <= shp_rate_t'(wr_value);
      burst_set_slot_r <= (int'(rb_raddr) < NB) && burst_set_r[rb_raddr];
    end
  end

  // ---------------------------------------------------------------------------
  // Flops
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unl_r <= '1;
      tok_r <= {NB{tok_int_t'(DEF_SHP_BURST)}};
      first_round_r <= 1'b1;
      rf_first_r <= 1'b1;
      ovh_r <= shp_ovh_t'(DEF_SHP_OVERHEAD);
      slot_r <= '0;
      phase_r <= SHP_WH_QUEUE;
      wh_port_r <= '0;
      wh_sel_r <= '0;
      chg1_valid_r <= 1'b0;
      chg1_port_r <= '0;
      chg1_sel_r <= '0;
      chg1_len_r <= '0;
      rf_valid_r <= 1'b0;
      rf_bkt_r <= '0;
      rf_unl_r <= 1'b1;
      rf_delta_r <= '0;
      rf_cap_r <= '0;
      rf_lim_r <= '0;
      chg2_q_r <= 1'b0;
      chg2_p_r <= 1'b0;
      chg2_qb_r <= '0;
      chg2_port_r <= '0;
      chg2_amt_r <= '0;
    end else begin
      unl_r <= unl_nxt;
      tok_r <= tok_nxt;
      ovh_r <= ovh_nxt;
      slot_r <= slot_r + 1'b1;
      if (slot_r == shp_bkt_t'(SHP_PERIOD - 1)) first_round_r <= 1'b0;
      rf_first_r <= first_round_r;
      phase_r <= phase_nxt;
      wh_port_r <= wh_port_nxt;
      wh_sel_r <= wh_sel_nxt;
      chg1_valid_r <= i_deq_valid;
      chg1_port_r <= i_deq_port;
      chg1_sel_r <= i_deq_sel;
      chg1_len_r <= i_deq_len;
      rf_valid_r <= a_valid;
      rf_bkt_r <= slot_r;
      rf_unl_r <= a_unl;
      rf_delta_r <= a_delta;
      rf_cap_r <= a_cap;
      rf_lim_r <= a_lim;
      // Unlimited is judged in stage 1 for both lanes (RATE as written up to cycle d)
      chg2_q_r <= chg1_valid_r && !match_q && !unl_r[chg_qb];
      chg2_p_r <= chg1_valid_r && !match_p && !unl_r[chg_pb];
      chg2_qb_r <= chg_qb;
      chg2_port_r <= chg1_port_r;
      chg2_amt_r <= charge_t'(chg1_len_r) + charge_t'(ovh_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Full-precision T (integer flops and a copy of the fraction RAM), for the checks below
  // and the unit bench
  frac_t      [NB-1:0] frac_v;
  shp_tok_t   [NB-1:0] tok_v;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frac_v <= '0;
    end else if (rf_valid_r && int'(rf_bkt_r) < NB) begin
      frac_v[rf_bkt_r] <= rf_new[SHP_FRAC_W-1:0];
    end
  end
  always_comb begin
    for (int b = 0; b < NB; b++) tok_v[b] = shp_tok_t'({tok_r[b], frac_v[b]});
  end

  // The wheel reads the fraction it wrote a round before
  a_frac_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rf_valid_r && !rf_first_r && int'(rf_bkt_r) < NB |-> rf_frac == frac_v[rf_bkt_r]);

  // The table as one bucket a row, for the checks below
  shp_rate_t  [NB-1:0] rate_v;
  shp_burst_t [NB-1:0] burst_v;
  always_comb begin
    for (int b = 0; b < NB; b++) begin
      rate_v[b]  = rb_tab[b].rate;
      burst_v[b] = rb_tab[b].burst;
    end
  end

  // The wheel's RATE and BURST are the register copy's as written up to the last cycle
  a_rb_slot_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(slot_r) < NB |-> rb_slot == rb_tab[slot_r]);

  logic   deq_d1;
  logic   deq_d2;
  pport_t deq_port_d1;
  pport_t deq_port_d2;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deq_d1 <= 1'b0;
      deq_d2 <= 1'b0;
    end else begin
      deq_d1 <= i_deq_valid;
      deq_d2 <= deq_d1;
    end
    deq_port_d1 <= i_deq_port;
    deq_port_d2 <= deq_port_d1;
  end

  // A port's next dequeue comes after its charge is written (d + 4 at the earliest)
  a_charge_before_next_deq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_deq_valid |-> !(deq_d1 && deq_port_d1 == i_deq_port) &&
                    !(deq_d2 && deq_port_d2 == i_deq_port));
  a_deq_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_deq_valid |-> int'(i_deq_sel) < QA && int'(i_deq_port) < PORTS_PER_PIPE);
  // No charge without a dequeue two cycles before
  a_charge_has_deq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (chg2_q_r || chg2_p_r) |-> deq_d2);
  a_merge_has_deq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) merge |-> deq_d1);
  a_lanes_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rf_valid_r |-> !(chg2_q_r && chg2_qb_r == rf_bkt_r) &&
      !(chg2_p_r && port_bucket(chg2_port_r) == rf_bkt_r));
  // The refill never leaves T above the cap
  a_refill_capped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rf_valid_r |-> rf_new <= rf_cap_r);
  a_csr_hit_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_csr_rsp.hit |-> i_csr_req.setup);
  for (genvar b = 0; b < NB; b++) begin : g_bucket_chk
    a_tok_floor :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) tok_v[b] >= -to_fx(
        bytes_t'(TOK_FLOOR_BYTES)
    ));
    a_tok_ceiling :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) tok_v[b] <= to_fx(
        bytes_t'(2 ** SHP_BURST_W - 1)
    ));
    a_unl_flag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      unl_r[b] == (rate_v[b] == SHP_RATE_UNLIMITED));
    // An unlimited bucket is never charged: T only moves to BURST (at a visit). Led by ##2
    // so that $past never looks back across a reset.
    a_unlimited_uncharged :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ##2 ($past(
        rate_v[b] == SHP_RATE_UNLIMITED
    ) && $past(
        rate_v[b] == SHP_RATE_UNLIMITED, 2
    ) && (tok_v[b] != $past(
        tok_v[b]
    ))) |-> tok_v[b] == to_fx(
        bytes_t'($past(burst_v[b], 2))
    ));
  end
  for (genvar p = 0; p < PORTS_PER_PIPE; p++) begin : g_port_chk
    for (genvar k = 0; k < QA; k++) begin : g_queue_chk
      a_unlimited_conform :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (rate_v[p*QA+k] == SHP_RATE_UNLIMITED) && (rate_v[NQB+p] == SHP_RATE_UNLIMITED) |->
          o_conform[p][k]);
    end
  end
`endif

endmodule
