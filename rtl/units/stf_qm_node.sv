// One node memory (NEXT or INFO) seen from stf_qm: staged writes into per-bank posted
// write queues, two read channels with bank arbitration and write-queue forwarding.

module stf_qm_node
  import stf_pkg::*;
#(
    parameter int WIDTH = NODE_W
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    // Writes from the enqueue stage, staged one cycle, then posted
    input  logic      [QM_ENQ_SRC-1:0]            i_wr_valid,
    input  node_t     [QM_ENQ_SRC-1:0]            i_wr_node,
    input  logic      [QM_ENQ_SRC-1:0][WIDTH-1:0] i_wr_data,
    // Read channels: a request is held until granted
    input  logic      [ NUM_PIPES-1:0]            i_rd_valid,
    input  node_t     [ NUM_PIPES-1:0]            i_rd_node,
    input  queue_t    [ NUM_PIPES-1:0]            i_rd_tag,
    output logic      [ NUM_PIPES-1:0]            o_rd_grant,
    output logic      [ NUM_PIPES-1:0]            o_ret_valid,
    output queue_t    [ NUM_PIPES-1:0]            o_ret_tag,
    output logic      [ NUM_PIPES-1:0][WIDTH-1:0] o_ret_data,
    output logic      [ NUM_PIPES-1:0]            o_ret_err,
    output logic                                  o_near_full,
    // RAM banks in stf_lnk
    output logic      [NODE_BANKS-1:0]            o_en,
    output logic      [NODE_BANKS-1:0]            o_we,
    output node_row_t [NODE_BANKS-1:0]            o_addr,
    output logic      [NODE_BANKS-1:0][WIDTH-1:0] o_wdata,
    input  logic      [NODE_BANKS-1:0][WIDTH-1:0] i_rdata,
    input  logic      [NODE_BANKS-1:0]            i_uncorr
);

  localparam int WQ_CNT_W = $clog2(QM_WQ_DEPTH + 1);
  localparam int URGENT_LEVEL = QM_WQ_DEPTH - QM_WQ_NEAR_FREE;

  typedef logic [NODE_BANK_W-1:0] bank_t;

  // Read in flight, NODE_RD_LAT stages
  typedef struct packed {
    logic valid;
    queue_t tag;
    bank_t bank;
    logic fwd;
    logic [WIDTH-1:0] fwd_data;
  } rd_flight_t;

  function automatic node_row_t node_row(input node_t node);
    return node_row_t'(node >> NODE_BANK_W);
  endfunction

  // ---------------------------------------------------------------------------
  // Write staging
  // ---------------------------------------------------------------------------
  logic  [QM_ENQ_SRC-1:0]            wr_valid_r;
  node_t [QM_ENQ_SRC-1:0]            wr_node_r;
  logic  [QM_ENQ_SRC-1:0][WIDTH-1:0] wr_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= '0;
    end else begin
      wr_valid_r <= i_wr_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_node_r <= i_wr_node;
    wr_data_r <= i_wr_data;
  end

  // ---------------------------------------------------------------------------
  // Per-bank write queues
  // ---------------------------------------------------------------------------
  logic      [NODE_BANKS-1:0][QM_ENQ_SRC-1:0]            push_valid;
  node_row_t [QM_ENQ_SRC-1:0]                            push_addr;
  logic      [NODE_BANKS-1:0]                            wq_pop;
  logic      [NODE_BANKS-1:0]                            wq_head_valid;
  node_row_t [NODE_BANKS-1:0]                            wq_head_addr;
  logic      [NODE_BANKS-1:0][     WIDTH-1:0]            wq_head_data;
  logic      [NODE_BANKS-1:0][  WQ_CNT_W-1:0]            wq_count;
  logic      [NODE_BANKS-1:0][  WQ_CNT_W-1:0]            wq_count_nxt;
  node_row_t [ NUM_PIPES-1:0]                            lookup_addr;
  logic      [NODE_BANKS-1:0][ NUM_PIPES-1:0]            lookup_hit;
  logic      [NODE_BANKS-1:0][ NUM_PIPES-1:0][WIDTH-1:0] lookup_data;
  logic      [NODE_BANKS-1:0]                            wq_urgent;

  always_comb begin
    for (int k = 0; k < QM_ENQ_SRC; k++) begin
      push_addr[k] = node_row(wr_node_r[k]);
      for (int b = 0; b < NODE_BANKS; b++) begin
        push_valid[b][k] = wr_valid_r[k] && (wr_node_r[k][NODE_BANK_W-1:0] == bank_t'(b));
      end
    end
    for (int p = 0; p < NUM_PIPES; p++) begin
      lookup_addr[p] = node_row(i_rd_node[p]);
    end
  end

  for (genvar b = 0; b < NODE_BANKS; b++) begin : g_bank
    stf_qm_wq #(
        .DEPTH   (QM_WQ_DEPTH),
        .ADDR_W  (NODE_ROW_W),
        .WIDTH   (WIDTH),
        .PUSH_N  (QM_ENQ_SRC),
        .LOOKUP_N(NUM_PIPES)
    ) u_wq (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_push_valid (push_valid[b]),
        .i_push_addr  (push_addr),
        .i_push_data  (wr_data_r),
        .i_pop        (wq_pop[b]),
        .o_head_valid (wq_head_valid[b]),
        .o_head_addr  (wq_head_addr[b]),
        .o_head_data  (wq_head_data[b]),
        .o_count      (wq_count[b]),
        .o_count_nxt  (wq_count_nxt[b]),
        .i_lookup_addr(lookup_addr),
        .o_lookup_hit (lookup_hit[b]),
        .o_lookup_data(lookup_data[b])
    );
    // Past the near-full level the drain takes the bank ahead of reads
    assign wq_urgent[b] = (int'(wq_count[b]) > URGENT_LEVEL);
  end

  // ---------------------------------------------------------------------------
  // Bank arbitration: urgent drain, then reads (channel priority alternates),
  // then drain
  // ---------------------------------------------------------------------------
  logic  [PIPE_W-1:0]    chan_pri_r;  // channel that wins a bank conflict
  bank_t [NUM_PIPES-1:0] rd_bank;
  logic  [NODE_BANKS-1:0] bank_read;
  logic  [NUM_PIPES-1:0] rd_uses_bank;

  always_comb begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      rd_bank[p] = i_rd_node[p][NODE_BANK_W-1:0];
    end
    o_rd_grant = '0;
    rd_uses_bank = '0;
    bank_read  = '0;
    // NUM_PIPES channels in priority order starting at chan_pri_r. A read that hits a
    // queued write is served from the write queue and leaves the RAM idle: reading the
    // RAM word (not yet written) would report a false SECDED error.
    for (int n = 0; n < NUM_PIPES; n++) begin
      int p;
      p = int'(chan_pri_r) + n;
      if (p >= NUM_PIPES) p -= NUM_PIPES;
      if (i_rd_valid[p] && lookup_hit[rd_bank[p]][p]) begin
        o_rd_grant[p] = 1'b1;
      end else if (i_rd_valid[p] && !wq_urgent[rd_bank[p]] && !bank_read[rd_bank[p]]) begin
        o_rd_grant[p] = 1'b1;
        rd_uses_bank[p] = 1'b1;
        bank_read[rd_bank[p]] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NODE_BANKS; b++) begin
      wq_pop[b]  = wq_head_valid[b] && !bank_read[b];
      o_en[b]    = bank_read[b] || wq_pop[b];
      o_we[b]    = wq_pop[b];
      o_addr[b]  = wq_head_addr[b];
      o_wdata[b] = wq_head_data[b];
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (rd_uses_bank[p] && (rd_bank[p] == bank_t'(b))) begin
          o_addr[b] = lookup_addr[p];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chan_pri_r <= '0;
    end else begin
      chan_pri_r <= (int'(chan_pri_r) == NUM_PIPES - 1) ? '0 : chan_pri_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Reads in flight and returns
  // ---------------------------------------------------------------------------
  rd_flight_t [NODE_RD_LAT-1:0][NUM_PIPES-1:0] flight_r;
  rd_flight_t [  NUM_PIPES-1:0]                flight_in;

  always_comb begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      flight_in[p].valid    = o_rd_grant[p];
      flight_in[p].tag      = i_rd_tag[p];
      flight_in[p].bank     = rd_bank[p];
      flight_in[p].fwd      = lookup_hit[rd_bank[p]][p];
      flight_in[p].fwd_data = lookup_data[rd_bank[p]][p];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
    end else begin
      flight_r[0] <= flight_in;
      for (int s = 1; s < NODE_RD_LAT; s++) begin
        flight_r[s] <= flight_r[s-1];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      rd_flight_t ret;
      ret = flight_r[NODE_RD_LAT-1][p];
      o_ret_valid[p] = ret.valid;
      o_ret_tag[p] = ret.tag;
      o_ret_data[p] = ret.fwd ? ret.fwd_data : i_rdata[ret.bank];
      o_ret_err[p] = ret.valid && !ret.fwd && i_uncorr[ret.bank];
    end
  end

  // ---------------------------------------------------------------------------
  // Near full: any bank's queue, with this cycle's pushes, has few free entries
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_near_full <= 1'b0;
    end else begin
      o_near_full <= 1'b0;
      for (int b = 0; b < NODE_BANKS; b++) begin
        if (int'(wq_count_nxt[b]) > URGENT_LEVEL) o_near_full <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_assert
    a_hold_request :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid[p] && !o_rd_grant[p] |=> i_rd_valid[p] && $stable(
        i_rd_node[p]
    ) && $stable(
        i_rd_tag[p]
    ));
    a_grant_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_grant[p] |-> i_rd_valid[p]);
  end
  for (genvar b = 0; b < NODE_BANKS; b++) begin : g_assert_bank
    a_one_op :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(bank_read[b] && wq_pop[b]));
  end
`endif

endmodule
