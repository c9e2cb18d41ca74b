// One node memory (NEXT or INFO) seen from stf_qm: staged writes into one posted write
// ring per enqueue source, read channels with bank arbitration and forwarding.

module stf_qm_node
  import stf_pkg::*;
#(
    parameter int WIDTH = NODE_W,
    // Read channels: one per egress pipe, then any low-priority reader (the cut walk)
    parameter int RD_N = NUM_PIPES,
    // Top data bits equal to the node id in the unicast rings (INFO's head cell)
    parameter int NODE_DATA_W = 0
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    // Writes from the enqueue stage, staged one cycle, then posted
    input  logic      [QM_ENQ_SRC-1:0]            i_wr_valid,
    input  node_t     [QM_ENQ_SRC-1:0]            i_wr_node,
    input  logic      [QM_ENQ_SRC-1:0][WIDTH-1:0] i_wr_data,
    // Read channels: a request is held until granted
    input  logic      [      RD_N-1:0]            i_rd_valid,
    input  node_t     [      RD_N-1:0]            i_rd_node,
    input  queue_t    [      RD_N-1:0]            i_rd_tag,
    output logic      [      RD_N-1:0]            o_rd_grant,
    output logic      [      RD_N-1:0]            o_ret_valid,
    output queue_t    [      RD_N-1:0]            o_ret_tag,
    output logic      [      RD_N-1:0][WIDTH-1:0] o_ret_data,
    output logic      [      RD_N-1:0]            o_ret_err,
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
  localparam int NEAR_LEVEL = QM_WQ_DEPTH - QM_WQ_NEAR_FREE;
  localparam int RING_W = (QM_ENQ_SRC > 1) ? $clog2(QM_ENQ_SRC) : 1;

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
  // Write rings, one per enqueue source
  // ---------------------------------------------------------------------------
  logic  [QM_ENQ_SRC-1:0][         1:0]            wq_drain;
  logic  [QM_ENQ_SRC-1:0][         1:0]            wq_front_live;
  node_t [QM_ENQ_SRC-1:0][         1:0]            wq_front_node;
  logic  [QM_ENQ_SRC-1:0][         1:0][WIDTH-1:0] wq_front_data;
  logic  [QM_ENQ_SRC-1:0][WQ_CNT_W-1:0]            wq_count;
  logic  [QM_ENQ_SRC-1:0][WQ_CNT_W-1:0]            wq_count_nxt;
  logic  [      RD_N-1:0]                          lookup_hit;
  logic  [      RD_N-1:0][   WIDTH-1:0]            lookup_data;
  logic  [QM_ENQ_SRC-1:0]                          ring_urgent;
  logic  [NODE_BANKS-1:0]                          wq_urgent;
  logic  [NODE_BANKS-1:0]                          wq_near;

  stf_qm_wq #(
      .RINGS          (QM_ENQ_SRC),
      .DEPTH          (QM_WQ_DEPTH),
      .WIDTH          (WIDTH),
      .LOOKUP_N       (RD_N),
      .NODE_DATA_RINGS((NODE_DATA_W > 0) ? NUM_PIPES : 0),
      .NODE_DATA_W    (NODE_DATA_W)
  ) u_wq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push_valid (wr_valid_r),
      .i_push_node  (wr_node_r),
      .i_push_data  (wr_data_r),
      .i_drain      (wq_drain),
      .o_front_live (wq_front_live),
      .o_front_node (wq_front_node),
      .o_front_data (wq_front_data),
      .o_count      (wq_count),
      .o_count_nxt  (wq_count_nxt),
      .i_lookup_node(i_rd_node),
      .o_lookup_hit (lookup_hit),
      .o_lookup_data(lookup_data)
  );

  // Past QM_WQ_URGENT entries a ring's head takes its bank ahead of a read that did not
  // wait last cycle; past the near-full level, ahead of every read
  always_comb begin
    wq_urgent = '0;
    wq_near   = '0;
    for (int r = 0; r < QM_ENQ_SRC; r++) begin
      bank_t b;
      b = wq_front_node[r][0][NODE_BANK_W-1:0];
      ring_urgent[r] = wq_front_live[r][0] && (int'(wq_count[r]) > QM_WQ_URGENT);
      if (ring_urgent[r]) wq_urgent[b] = 1'b1;
      if (ring_urgent[r] && (int'(wq_count[r]) > NEAR_LEVEL)) wq_near[b] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Bank arbitration: urgent ring heads, then reads (channel priority alternates),
  // then the other heads, then the second entries of the rings; rings of one bank in
  // a rotating order. Two drains a cycle per ring let a ring catch up on a lost cycle;
  // a read refused once goes ahead of urgent heads below the near-full level.
  // ---------------------------------------------------------------------------
  logic  [    PIPE_W-1:0]                      chan_pri_r;  // channel that wins a bank conflict
  logic  [    RING_W-1:0]                      ring_pri_r;  // ring that wins a drain conflict
  bank_t [      RD_N-1:0]                      rd_bank;
  logic  [NODE_BANKS-1:0]                      bank_read;
  logic  [      RD_N-1:0]                      rd_uses_bank;
  logic  [      RD_N-1:0]                      rd_wait_r;  // request refused last cycle
  logic  [NODE_BANKS-1:0]                      bank_drain;
  logic  [NODE_BANKS-1:0]                      bank_cand;
  logic  [NODE_BANKS-1:0][QM_ENQ_SRC-1:0][1:0] drain_sel;  // one-hot (ring, slot)

  always_comb begin
    for (int p = 0; p < RD_N; p++) begin
      rd_bank[p] = i_rd_node[p][NODE_BANK_W-1:0];
    end
    o_rd_grant = '0;
    rd_uses_bank = '0;
    bank_read = '0;
    // NUM_PIPES channels in priority order starting at chan_pri_r. A read that hits a
    // queued write is served from the write ring and leaves the RAM idle: reading the
    // RAM word (not yet written) would report a false SECDED error.
    for (int n = 0; n < NUM_PIPES; n++) begin
      int p;
      p = int'(chan_pri_r) + n;
      if (p >= NUM_PIPES) p -= NUM_PIPES;
      if (i_rd_valid[p] && lookup_hit[p]) begin
        o_rd_grant[p] = 1'b1;
      end else if (i_rd_valid[p] && !wq_near[rd_bank[p]]
          && (rd_wait_r[p] || !wq_urgent[rd_bank[p]]) && !bank_read[rd_bank[p]]) begin
        o_rd_grant[p] = 1'b1;
        rd_uses_bank[p] = 1'b1;
        bank_read[rd_bank[p]] = 1'b1;
      end
    end
    // Low-priority readers take a bank the channels left
    for (int p = NUM_PIPES; p < RD_N; p++) begin
      if (i_rd_valid[p] && lookup_hit[p]) begin
        o_rd_grant[p] = 1'b1;
      end else if (i_rd_valid[p] && !wq_near[rd_bank[p]]
          && (rd_wait_r[p] || !wq_urgent[rd_bank[p]]) && !bank_read[rd_bank[p]]) begin
        o_rd_grant[p] = 1'b1;
        rd_uses_bank[p] = 1'b1;
        bank_read[rd_bank[p]] = 1'b1;
      end
    end
  end

  // Each bank picks on its own (a ring slot belongs to one bank): urgent heads, else
  // other heads, else second entries; within a class, the first ring from ring_pri_r
  // on. The classes are tested in parallel, not as one priority chain, and the pick
  // does not wait for the read grants (the late signal): a read of the bank cancels it
  // at the bank port and at the ring.
  function automatic logic [QM_ENQ_SRC-1:0] rot_first(input logic [QM_ENQ_SRC-1:0] req,
                                                      input logic [RING_W-1:0] pri);
    logic [QM_ENQ_SRC-1:0] from_pri;
    logic [QM_ENQ_SRC-1:0] pick;
    for (int r = 0; r < QM_ENQ_SRC; r++) from_pri[r] = req[r] && (RING_W'(r) >= pri);
    if (from_pri == '0) from_pri = req;
    pick = '0;
    for (int r = QM_ENQ_SRC - 1; r >= 0; r--) begin
      if (from_pri[r]) pick = QM_ENQ_SRC'(1) << r;
    end
    return pick;
  endfunction

  always_comb begin
    for (int b = 0; b < NODE_BANKS; b++) begin
      logic [QM_ENQ_SRC-1:0] urgent_here;
      logic [QM_ENQ_SRC-1:0] head_here;
      logic [QM_ENQ_SRC-1:0] second_here;
      logic [QM_ENQ_SRC-1:0] ring_pick;
      for (int r = 0; r < QM_ENQ_SRC; r++) begin
        head_here[r] = wq_front_live[r][0] && (wq_front_node[r][0][NODE_BANK_W-1:0] == bank_t'(b));
        urgent_here[r] = head_here[r] && ring_urgent[r];
        second_here[r] = wq_front_live[r][1]
            && (wq_front_node[r][1][NODE_BANK_W-1:0] == bank_t'(b));
      end
      drain_sel[b] = '0;
      if (urgent_here != '0) ring_pick = rot_first(urgent_here, ring_pri_r);
      else if (head_here != '0) ring_pick = rot_first(head_here, ring_pri_r);
      else ring_pick = rot_first(second_here, ring_pri_r);
      for (int r = 0; r < QM_ENQ_SRC; r++) begin
        drain_sel[b][r][0] = ring_pick[r] && (head_here != '0);
        drain_sel[b][r][1] = ring_pick[r] && (head_here == '0);
      end
      bank_cand[b]  = (head_here != '0) || (second_here != '0);
      bank_drain[b] = bank_cand[b] && !bank_read[b];
    end
    for (int r = 0; r < QM_ENQ_SRC; r++) begin
      for (int k = 0; k < 2; k++) begin
        wq_drain[r][k] = 1'b0;
        for (int b = 0; b < NODE_BANKS; b++) begin
          wq_drain[r][k] = wq_drain[r][k] | (drain_sel[b][r][k] && !bank_read[b]);
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NODE_BANKS; b++) begin
      node_t drain_node;
      drain_node = '0;
      o_wdata[b] = '0;
      for (int r = 0; r < QM_ENQ_SRC; r++) begin
        for (int k = 0; k < 2; k++) begin
          if (drain_sel[b][r][k]) begin
            drain_node = drain_node | wq_front_node[r][k];
            o_wdata[b] = o_wdata[b] | wq_front_data[r][k];
          end
        end
      end
      o_en[b]   = bank_read[b] || bank_cand[b];
      o_we[b]   = bank_drain[b];
      o_addr[b] = node_row(drain_node);
      for (int p = 0; p < RD_N; p++) begin
        if (rd_uses_bank[p] && (rd_bank[p] == bank_t'(b))) begin
          o_addr[b] = node_row(i_rd_node[p]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chan_pri_r <= '0;
      ring_pri_r <= '0;
      rd_wait_r  <= '0;
    end else begin
      rd_wait_r  <= i_rd_valid & ~o_rd_grant;
      chan_pri_r <= (int'(chan_pri_r) == NUM_PIPES - 1) ? '0 : chan_pri_r + 1'b1;
      ring_pri_r <= (int'(ring_pri_r) == QM_ENQ_SRC - 1) ? '0 : ring_pri_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Reads in flight and returns
  // ---------------------------------------------------------------------------
  rd_flight_t [NODE_RD_LAT-1:0][RD_N-1:0] flight_r;
  rd_flight_t [       RD_N-1:0]           flight_in;

  always_comb begin
    for (int p = 0; p < RD_N; p++) begin
      flight_in[p].valid    = o_rd_grant[p];
      flight_in[p].tag      = i_rd_tag[p];
      flight_in[p].bank     = rd_bank[p];
      flight_in[p].fwd      = lookup_hit[p];
      flight_in[p].fwd_data = lookup_data[p];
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
    for (int p = 0; p < RD_N; p++) begin
      rd_flight_t ret;
      ret = flight_r[NODE_RD_LAT-1][p];
      o_ret_valid[p] = ret.valid;
      o_ret_tag[p] = ret.tag;
      o_ret_data[p] = ret.fwd ? ret.fwd_data : i_rdata[ret.bank];
      o_ret_err[p] = ret.valid && !ret.fwd && i_uncorr[ret.bank];
    end
  end

  // ---------------------------------------------------------------------------
  // Near full: any ring, with this cycle's push and pop, has few free entries
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_near_full <= 1'b0;
    end else begin
      o_near_full <= 1'b0;
      for (int r = 0; r < QM_ENQ_SRC; r++) begin
        if (int'(wq_count_nxt[r]) > NEAR_LEVEL) o_near_full <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < RD_N; p++) begin : g_assert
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
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(bank_read[b] && bank_drain[b]));
  end
`endif

endmodule
