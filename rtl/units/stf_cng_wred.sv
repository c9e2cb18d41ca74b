// WRED and ECN verdicts: eight shared profiles, a profile index per queue, one LFSR per
// evaluation point, and the profile, index and seed registers (interface specification,
// "WRED and ECN").

module stf_cng_wred
  import stf_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Evaluations: points 0/1 SOP of each pipe, 2/3 copy lanes
    input  logic     [CNG_POINTS-1:0] i_valid,
    input  queue_t   [CNG_POINTS-1:0] i_queue,
    input  cnt_t     [CNG_POINTS-1:0] i_depth,
    // Verdicts, registered: the cycle after the evaluation
    output logic     [CNG_POINTS-1:0] o_mark,
    output logic     [CNG_POINTS-1:0] o_drop,
    // Register window: profiles 0x5000 + 0x10p, indices 0x5800 + 4q, seeds 0x00B0 + 4k
    input  csr_req_t                  i_csr_req,
    output csr_rsp_t                  o_csr_rsp
);

  localparam logic [15:0] A_SEED_BASE = 16'h00B0;
  localparam logic [3:0] A_WRED_PAGE = 4'h5;
  localparam int REG_MIN = 0;  // word offsets in a profile's 16-byte block
  localparam int REG_MAX = 1;
  localparam int REG_CTL = 2;
  localparam int PT_W = $clog2(CNG_POINTS);
  localparam int SUM_W = ((CNT_W > LFSR_W) ? CNT_W : LFSR_W) + 1;  // min + (R >> slope)
  localparam int CTL_W = SLOPE_W + 2;
  localparam int CTL_WRED_EN = SLOPE_W;
  localparam int CTL_ECN_EN = SLOPE_W + 1;
  localparam int QIDX_W = 9;  // queue field of the index block, address bits [10:2]

  typedef logic [WRED_PROF_W-1:0] prof_idx_t;

  // x^16 + x^14 + x^13 + x^11 + 1, shifting toward the MSB
  function automatic lfsr_t lfsr_step(input lfsr_t s);
    return {s[LFSR_W-2:0], s[15] ^ s[13] ^ s[12] ^ s[10]};
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] wdata,
                                        input logic [3:0] strb);
    logic [31:0] v;
    for (int b = 0; b < 4; b++) v[8*b+:8] = strb[b] ? wdata[8*b+:8] : old[8*b+:8];
    return v;
  endfunction

  wred_prof_t [WRED_PROFILES-1:0] prof_r;
  prof_idx_t  [   NUM_QUEUES-1:0] pidx_r;
  lfsr_t      [   CNG_POINTS-1:0] lfsr_r;

  // ---------------------------------------------------------------------------
  // Register window: decoded from the address in both phases, answered in setup
  // ---------------------------------------------------------------------------
  logic                   prof_sel;
  logic                   pidx_sel;
  logic                   seed_sel;
  prof_idx_t              reg_prof_idx;
  logic      [QIDX_W-1:0] reg_queue;
  logic      [       1:0] reg_word;
  logic      [  PT_W-1:0] reg_point;
  logic      [      31:0] reg_rdata;
  wred_prof_t             reg_prof;

  assign reg_prof_idx = prof_idx_t'(i_csr_req.addr[4+:WRED_PROF_W]);
  assign reg_queue = i_csr_req.addr[2+:QIDX_W];
  assign reg_word = i_csr_req.addr[3:2];
  assign reg_point = i_csr_req.addr[2+:PT_W];
  assign reg_prof = prof_r[reg_prof_idx];
  // Profiles 0x5000 ... 0x507F, indices 0x5800 + 4q
  assign prof_sel  = (i_csr_req.addr[15:12] == A_WRED_PAGE) && (i_csr_req.addr[11] == 1'b0) &&
      (int'(i_csr_req.addr[10:4]) < WRED_PROFILES) && (int'(reg_word) <= REG_CTL);
  assign pidx_sel  = (i_csr_req.addr[15:12] == A_WRED_PAGE) && (i_csr_req.addr[11] == 1'b1) &&
      (int'(reg_queue) < NUM_QUEUES);
  assign seed_sel  = (i_csr_req.addr[15:4] == A_SEED_BASE[15:4]) &&
      (int'(i_csr_req.addr[3:2]) < CNG_POINTS);

  always_comb begin
    reg_rdata = '0;
    if (seed_sel) begin
      reg_rdata = 32'(lfsr_r[reg_point]);
    end else if (pidx_sel) begin
      reg_rdata = 32'(pidx_r[reg_queue]);
    end else if (prof_sel) begin
      unique case (int'(reg_word))
        REG_MIN: reg_rdata = 32'(reg_prof.min_th);
        REG_MAX: reg_rdata = 32'(reg_prof.max_th);
        default: reg_rdata = 32'({reg_prof.ecn_en, reg_prof.wred_en, reg_prof.slope});
      endcase
    end
  end

  assign o_csr_rsp.hit   = i_csr_req.setup && (prof_sel || pidx_sel || seed_sel);
  assign o_csr_rsp.rdata = o_csr_rsp.hit ? reg_rdata : '0;

  // Writes in the access phase
  logic                   prof_wr;
  logic                   pidx_wr;
  logic  [CNG_POINTS-1:0] seed_wr;
  logic  [          31:0] wr_value;
  lfsr_t                  seed_value;

  assign prof_wr = i_csr_req.wr && prof_sel;
  assign pidx_wr = i_csr_req.wr && pidx_sel;
  assign wr_value = merge(reg_rdata, i_csr_req.wdata, i_csr_req.strb);
  assign seed_value = (lfsr_t'(wr_value) == '0) ? lfsr_t'(1) : lfsr_t'(wr_value);  // never 0

  always_comb begin
    for (int k = 0; k < CNG_POINTS; k++)
    seed_wr[k] = i_csr_req.wr && seed_sel && (reg_point == PT_W'(k));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < WRED_PROFILES; p++) begin
        prof_r[p].min_th  <= '1;
        prof_r[p].max_th  <= '1;
        prof_r[p].slope   <= '0;
        prof_r[p].wred_en <= 1'b0;
        prof_r[p].ecn_en  <= 1'b0;
      end
    end else if (prof_wr) begin
      unique case (int'(reg_word))
        REG_MIN: prof_r[reg_prof_idx].min_th <= cnt_t'(wr_value);
        REG_MAX: prof_r[reg_prof_idx].max_th <= cnt_t'(wr_value);
        default: begin
          prof_r[reg_prof_idx].slope   <= wr_value[SLOPE_W-1:0];
          prof_r[reg_prof_idx].wred_en <= wr_value[CTL_WRED_EN];
          prof_r[reg_prof_idx].ecn_en  <= wr_value[CTL_ECN_EN];
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pidx_r <= '0;
    end else if (pidx_wr) begin
      pidx_r[reg_queue] <= prof_idx_t'(wr_value);
    end
  end

  // ---------------------------------------------------------------------------
  // Verdicts. R < (U - min) << slope is evaluated as min + (R >> slope) < U (exact). The
  // thresholds come from registers only, so every profile's verdict is formed beside the
  // queue's profile lookup and the lookup selects one: the depth meets three compares and
  // an 8:1 select, the queue an index mux and the same select.
  // ---------------------------------------------------------------------------
  typedef logic [SUM_W-1:0] sum_t;  // min + (R >> slope)

  sum_t       [CNG_POINTS-1:0][WRED_PROFILES-1:0] rand_th;
  logic       [CNG_POINTS-1:0][WRED_PROFILES-1:0] prof_mark;
  logic       [CNG_POINTS-1:0][WRED_PROFILES-1:0] prof_drop;
  prof_idx_t  [CNG_POINTS-1:0]                    qprof;
  logic       [CNG_POINTS-1:0]                    mark;
  logic       [CNG_POINTS-1:0]                    drop;
  logic       [CNG_POINTS-1:0]                    mark_r;
  logic       [CNG_POINTS-1:0]                    drop_r;

  always_comb begin
    logic hit;
    for (int k = 0; k < CNG_POINTS; k++) begin
      for (int p = 0; p < WRED_PROFILES; p++) begin
        rand_th[k][p] = sum_t'(prof_r[p].min_th) + sum_t'(lfsr_t'(lfsr_r[k] >> prof_r[p].slope));
        hit = (i_depth[k] >= prof_r[p].min_th) &&
            ((i_depth[k] >= prof_r[p].max_th) || (sum_t'(i_depth[k]) > rand_th[k][p]));
        prof_mark[k][p] = hit && prof_r[p].ecn_en;
        prof_drop[k][p] = hit && !prof_r[p].ecn_en && prof_r[p].wred_en;
      end
      qprof[k] = pidx_r[i_queue[k]];
      mark[k]  = i_valid[k] && prof_mark[k][qprof[k]];
      drop[k]  = i_valid[k] && prof_drop[k][qprof[k]];
    end
  end

  // One advance per evaluation; a seed write wins over the advance of its cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < CNG_POINTS; k++) lfsr_r[k] <= LFSR_SEED_RESET + lfsr_t'(k);
      mark_r <= '0;
      drop_r <= '0;
    end else begin
      for (int k = 0; k < CNG_POINTS; k++) begin
        if (seed_wr[k]) lfsr_r[k] <= seed_value;
        else if (i_valid[k]) lfsr_r[k] <= lfsr_step(lfsr_r[k]);
      end
      mark_r <= mark;
      drop_r <= drop;
    end
  end

  assign o_mark = mark_r;
  assign o_drop = drop_r;

  logic unused_addr;
  assign unused_addr = ^{i_csr_req.addr[1:0], i_csr_req.write, wr_value[31:CTL_W]};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  if (CNT_W > LFSR_W) begin : g_width_check
    $error("stf_cng_wred: depth wider than the LFSR compare");
  end
  if (NUM_QUEUES > 2 ** QIDX_W) begin : g_index_check
    $error("stf_cng_wred: queues beyond the index block");
  end

  for (genvar k = 0; k < CNG_POINTS; k++) begin : g_assert
    a_lfsr_nonzero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) lfsr_r[k] != '0);
    a_one_advance :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid[k] && !seed_wr[k] |=> lfsr_r[k] == lfsr_step(
        $past(lfsr_r[k])
    ));
    a_no_advance :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid[k] && !seed_wr[k] |=> $stable(
        lfsr_r[k]
    ));
    a_seed_load :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) seed_wr[k] |=> lfsr_r[k] == $past(
        seed_value
    ));
    a_verdict_after_eval :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) && (o_mark[k] || o_drop[k]) |-> $past(
        i_valid[k]
    ));
    a_one_verdict :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_mark[k] && o_drop[k]));
    a_queue_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid[k] |-> int'(i_queue[k]) < NUM_QUEUES);
  end
  a_one_write_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({prof_wr, pidx_wr, seed_wr != '0}));
`endif

endmodule
