// Refcounts and packet releases of stf_mcr: the packet in replication counted in registers,
// ended packets in 1R1W RAMs with one writer each (R - K1 - K2); a packet reaching zero
// releases its whole charge on its lane.

module stf_mcr_rc
  import stf_pkg::*;
#(
    parameter int ENTRIES = MC_PKTS,  // packet entries (small in the proof)
    parameter int EPR = (MC_RC_W <= 4) ? 16 : 8,  // counts per RAM row
    parameter int RAM_FLOP_BITS = 0,  // count RAMs on macros unless raised (the proof)
    localparam int IDX_W = $clog2(ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,
    // Updates: 0 replication (S3), 1 + p completions of stf_rd p (delta -1), one cycle
    // after i_done
    input logic [MC_REL_LANES-1:0] i_valid,
    input pkt_t [MC_REL_LANES-1:0] i_pkt,
    input mc_rc_delta_t [MC_REL_LANES-1:0] i_delta,
    input logic [MC_REL_LANES-1:0] i_cand,  // lane 0: the job's last pair
    input logic i_first,  // lane 0: job's first pair
    // What the release carries: replication has it; completions look it up by packet
    input mc_rel_t i_rep_rel,
    input logic i_tbl_valid,  // at job start
    input pkt_t i_tbl_pkt,
    input mc_rel_t i_tbl_rel,
    // Releases to stf_adm, one fixed lane per update source, and the packets to reclaim
    output logic [MC_REL_LANES-1:0] o_rel_valid,
    output release_t [MC_REL_LANES-1:0] o_rel,
    output logic [MC_REL_LANES-1:0][PKT_W-1:0] o_rel_pkt,
    // Cells released next cycle: RECLAIM counts them in the cycle they reach stf_adm
    output cnt_t o_rel_next_cells,
    // A walk starts only on a packet at zero
    input logic i_walk_valid,
    input pkt_t i_walk_pkt,
    // Count tables cleared after reset: no update before
    output logic o_init_done
);

  localparam int NSRC = MC_REL_LANES;
  localparam int NCPL = NSRC - 1;  // completion lanes
  // Completion lanes: read (tables), merge and zero with table data, PAD, next, out;
  // MC_REL_LAG counts from i_done
  localparam int PAD = MC_REL_LAG - 4;
  localparam int ROWS = ENTRIES / EPR;
  localparam int ROW_A = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int SLOT_W = $clog2(EPR);
  localparam int CROW_W = EPR * MC_RC_W;  // bits of a count row

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [ROW_A-1:0] row_t;
  typedef logic [CROW_W-1:0] row_data_t;
  typedef logic [MC_RC_W-1:0] rc_t;

  // Release under way: packet and what it releases
  typedef struct packed {
    pkt_t pkt;
    mc_rel_t rel;
  } rel_stage_t;

  function automatic idx_t to_idx(input pkt_t pkt);
    return idx_t'(pkt);
  endfunction

  function automatic row_t row_of(input pkt_t pkt);
    return row_t'(to_idx(pkt) >> SLOT_W);
  endfunction

  function automatic logic [SLOT_W-1:0] slot_of(input pkt_t pkt);
    return SLOT_W'(to_idx(pkt));
  endfunction

  // ---------------------------------------------------------------------------
  // Counts. The packet in replication: rep_cnt_r (passes + 1 - completions), lane 0 never
  // reads a table. An ended packet: R (remaining at the handoff, written by lane 0) minus
  // K1 and K2 (completions since, each written by its own lane), modulo 2^MC_RC_W; K1 + K2
  // is zero for a packet not ended. Table w has one writer (lane w) and a copy per reader:
  // every completion lane reads all three, lane 0 reads R for its own row write.
  // Read stage (cycle u): rows read. Merge stage (u + 1): a row written at the end of u is
  // taken from the writer's last-write register (the read missed it).
  // ---------------------------------------------------------------------------
  logic         [   NSRC-1:0]               m_valid_r;
  pkt_t         [   NSRC-1:0]               m_pkt_r;
  mc_rc_delta_t [   NSRC-1:0]               m_delta_r;
  logic         [   NSRC-1:0]               m_cand_r;
  logic                                     m_first_r;
  mc_rel_t                                  m_rep_rel_r;
  // Last write of each table
  logic         [   NSRC-1:0]               wb_valid_r;
  row_t         [   NSRC-1:0]               wb_row_r;
  row_data_t    [   NSRC-1:0]               wb_data_r;
  // Packet in replication
  pkt_t                                     rep_pkt_r;
  mc_rc_delta_t                             rep_cnt_r;
  logic                                     rep_active_r;
  // Clear of the completion tables after reset
  logic                                     sweep_busy_r;
  row_t                                     sweep_row_r;

  row_data_t    [   NSRC-1:0][    NSRC-1:0] rd_row;  // [table][reader]
  row_data_t    [   NSRC-1:0][    NSRC-1:0] view;
  rc_t          [   NSRC-1:0][    NSRC-1:0] val;
  logic         [   NSRC-1:0]               tbl_we;
  row_t         [   NSRC-1:0]               tbl_wrow;
  row_data_t    [   NSRC-1:0]               tbl_wdata;

  logic         [   NSRC-1:0]               rep_hit;  // completion merged into rep_cnt_r
  logic         [   NSRC-1:0]               tbl_path;  // completion on an ended packet
  mc_rc_delta_t                             rep_new;
  logic                                     rep_zero;
  logic                                     handoff;
  rc_t          [   NSRC-1:0]               own_new;
  logic         [   NSRC-1:0]               zero;
  logic         [   NSRC-1:0]               lane_last;  // no higher lane on the same packet
  rc_t          [   NSRC-1:0]               remain;  // table path: count after this cycle

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m_valid_r <= '0;
    end else begin
      m_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    m_pkt_r     <= i_pkt;
    m_delta_r   <= i_delta;
    m_cand_r    <= i_cand;
    m_first_r   <= i_first;
    m_rep_rel_r <= i_rep_rel;
  end

  for (genvar w = 0; w < NSRC; w++) begin : g_cnt
    for (genvar r = 0; r < NSRC; r++) begin : g_rd
      if ((r != 0) || (w == 0)) begin : g_copy
        stf_ram_tp #(
            .DEPTH        (ROWS),
            .WIDTH        (CROW_W),
            .FLOP_MAX_BITS(RAM_FLOP_BITS)
        ) u_ram (
            .i_clk  (i_clk),
            .i_re   (i_valid[r]),
            .i_raddr(row_of(i_pkt[r])),
            .o_rdata(rd_row[w][r]),
            .i_we   (tbl_we[w]),
            .i_waddr(tbl_wrow[w]),
            .i_wdata(tbl_wdata[w])
        );
      end else begin : g_none
        assign rd_row[w][r] = '0;
      end
    end
  end

  // Rows as the merge stage sees them, and each lane's count of each table
  always_comb begin
    for (int w = 0; w < NSRC; w++) begin
      for (int r = 0; r < NSRC; r++) begin
        view[w][r] = rd_row[w][r];
        if (wb_valid_r[w] && (wb_row_r[w] == row_of(m_pkt_r[r]))) view[w][r] = wb_data_r[w];
        val[w][r] = view[w][r][slot_of(m_pkt_r[r])*MC_RC_W+:MC_RC_W];
      end
    end
  end

  always_comb begin
    int n_rep;
    // Completions on the packet in replication
    n_rep = 0;
    for (int s = 0; s < NSRC; s++) begin
      rep_hit[s]  = (s != 0) && m_valid_r[s] && rep_active_r && (m_pkt_r[s] == rep_pkt_r);
      tbl_path[s] = (s != 0) && m_valid_r[s] && !rep_hit[s];
      n_rep = n_rep + int'(rep_hit[s]);
      lane_last[s] = 1'b1;
      for (int t = s + 1; t < NSRC; t++) begin
        if (m_valid_r[t] && (m_pkt_r[t] == m_pkt_r[s])) lane_last[s] = 1'b0;
      end
    end
    rep_new = rep_cnt_r;
    if (m_valid_r[0]) begin
      rep_new = (m_first_r ? mc_rc_delta_t'(0) : rep_cnt_r) + m_delta_r[0];
    end
    rep_new  = rep_new - mc_rc_delta_t'(n_rep);
    rep_zero = m_valid_r[0] && m_cand_r[0] && (rep_new == '0);
    handoff  = m_valid_r[0] && m_cand_r[0] && (rep_new != '0);

    // Ended packets: completions so far, this cycle's on the same packet included
    for (int s = 0; s < NSRC; s++) begin
      rc_t done;
      rc_t others;
      done   = '0;
      others = '0;
      for (int t = 1; t < NSRC; t++) begin
        rc_t k_new;
        k_new = val[t][s] + rc_t'(tbl_path[t] && (m_pkt_r[t] == m_pkt_r[s]));
        done  = done + k_new;
        if (t != s) others = others + k_new;
      end
      remain[s] = val[0][s] - done;
      // The zero lane leaves K1 + K2 at zero for the entry's next packet
      own_new[s] = (remain[s] == '0) && lane_last[s] ? -others : val[s][s] + 1'b1;
    end

    // The last lane on the packet reports a shared zero, so a completion meeting the end
    // of replication keeps the completion's lag
    for (int s = 0; s < NSRC; s++) begin
      zero[s] = lane_last[s] && ((s == 0) ? rep_zero :
                                 (tbl_path[s] && (remain[s] == '0)) || (rep_hit[s] && rep_zero));
    end
  end

  // Writes: R at the handoff of a packet not at zero; K of each table-path completion;
  // the sweep clears K1 and K2 after reset
  always_comb begin
    for (int w = 0; w < NSRC; w++) begin
      tbl_wrow[w]  = row_of(m_pkt_r[w]);
      tbl_wdata[w] = view[w][w];
      if (w == 0) begin
        tbl_we[w] = handoff;
        tbl_wdata[w][slot_of(m_pkt_r[w])*MC_RC_W+:MC_RC_W] = rc_t'(rep_new);
      end else begin
        tbl_we[w] = tbl_path[w];
        tbl_wdata[w][slot_of(m_pkt_r[w])*MC_RC_W+:MC_RC_W] = own_new[w];
        if (sweep_busy_r) begin
          tbl_we[w]    = 1'b1;
          tbl_wrow[w]  = sweep_row_r;
          tbl_wdata[w] = '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_valid_r   <= '0;
      rep_active_r <= 1'b0;
      rep_pkt_r    <= '0;
      rep_cnt_r    <= '0;
      sweep_busy_r <= 1'b1;
      sweep_row_r  <= '0;
    end else begin
      wb_valid_r <= tbl_we;
      if (m_valid_r[0]) begin
        rep_active_r <= !m_cand_r[0];
        rep_pkt_r    <= m_pkt_r[0];
      end
      if (m_valid_r[0] || (rep_hit != '0)) rep_cnt_r <= rep_new;
      if (sweep_busy_r) begin
        sweep_row_r <= sweep_row_r + 1'b1;
        if (int'(sweep_row_r) == ROWS - 1) sweep_busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    wb_row_r  <= tbl_wrow;
    wb_data_r <= tbl_wdata;
  end

  assign o_init_done = !sweep_busy_r;

  // ---------------------------------------------------------------------------
  // Release table: one 1R1W copy per completion lane, written at job start, read in the
  // read stage; the data meets the zero in the merge stage
  // ---------------------------------------------------------------------------
  mc_rel_t [NCPL-1:0] cpl_rd_rel;

  for (genvar c = 0; c < NCPL; c++) begin : g_tbl
    stf_ram_tp #(
        .DEPTH(ENTRIES),
        .WIDTH($bits(mc_rel_t))
    ) u_tbl (
        .i_clk  (i_clk),
        .i_re   (i_valid[1+c]),
        .i_raddr(to_idx(i_pkt[1+c])),
        .o_rdata(cpl_rd_rel[c]),
        .i_we   (i_tbl_valid),
        .i_waddr(to_idx(i_tbl_pkt)),
        .i_wdata(i_tbl_rel)
    );
  end

  // ---------------------------------------------------------------------------
  // Release lanes. Replication: merge (zero), out. Completion: read, merge (zero, table
  // data), PAD, next, out, so the release reaches stf_adm MC_REL_LAG cycles after the
  // completion.
  // ---------------------------------------------------------------------------
  rel_stage_t [NCPL-1:0] cpl_stage;
  logic       [NCPL-1:0] pad_valid;  // end of the padding
  rel_stage_t [NCPL-1:0] pad_out;
  logic       [NCPL-1:0] next_valid_r;
  rel_stage_t [NCPL-1:0] next_r;
  logic       [NSRC-1:0] out_valid_r;
  rel_stage_t [NSRC-1:0] out_r;

  always_comb begin
    for (int c = 0; c < NCPL; c++) begin
      cpl_stage[c].pkt = m_pkt_r[1+c];
      cpl_stage[c].rel = cpl_rd_rel[c];
    end
  end

  for (genvar k = 0; k < PAD; k++) begin : g_pad
    logic       [NCPL-1:0] valid_r;
    rel_stage_t [NCPL-1:0] data_r;
    logic       [NCPL-1:0] valid_in;
    rel_stage_t [NCPL-1:0] data_in;

    if (k == 0) begin : g_first
      assign valid_in = zero[NSRC-1:1];
      assign data_in  = cpl_stage;
    end else begin : g_more
      assign valid_in = g_pad[k-1].valid_r;
      assign data_in  = g_pad[k-1].data_r;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) valid_r <= '0;
      else valid_r <= valid_in;
    end

    always_ff @(posedge i_clk) begin
      data_r <= data_in;
    end
  end

  if (PAD == 0) begin : g_no_pad
    assign pad_valid = zero[NSRC-1:1];
    assign pad_out   = cpl_stage;
  end else begin : g_pad_out
    assign pad_valid = g_pad[PAD-1].valid_r;
    assign pad_out   = g_pad[PAD-1].data_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_valid_r <= '0;
      out_valid_r  <= '0;
    end else begin
      next_valid_r <= pad_valid;
      out_valid_r  <= {next_valid_r, zero[0]};
    end
  end

  // Data: qualified by the valid bits
  always_ff @(posedge i_clk) begin
    next_r <= pad_out;
    out_r[0].pkt <= m_pkt_r[0];
    out_r[0].rel <= m_rep_rel_r;
    for (int c = 0; c < NCPL; c++) out_r[1+c] <= next_r[c];
  end

  always_comb begin
    o_rel_next_cells = zero[0] ? cnt_t'(m_rep_rel_r.cells) : '0;
    for (int c = 0; c < NCPL; c++) begin
      if (next_valid_r[c]) o_rel_next_cells = o_rel_next_cells + cnt_t'(next_r[c].rel.cells);
    end
    for (int l = 0; l < NSRC; l++) begin
      o_rel_valid[l] = out_valid_r[l];
      o_rel_pkt[l] = out_r[l].pkt;
      o_rel[l] = '0;
      o_rel[l].kind = REL_MC;
      o_rel[l].src = out_r[l].rel.src;
      o_rel[l].tc = out_r[l].rel.tc;
      o_rel[l].ncells = cnt_t'(out_r[l].rel.cells);
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (PAD >= 0)
    else $fatal(1, "stf_mcr_rc: MC_REL_LAG is shorter than the completion lane");
    assert ((1 << IDX_W) == ENTRIES)
    else $fatal(1, "stf_mcr_rc: ENTRIES must be a power of two");
    assert ((ROWS * EPR == ENTRIES) && ((1 << SLOT_W) == EPR))
    else $fatal(1, "stf_mcr_rc: EPR must be a power of two dividing ENTRIES");
  end

  // Shadow count per packet: the sum of every update applied, checked against the value
  // the unit computes for each lane in the merge stage
  int shadow_r[ENTRIES];
  int shadow_new[NSRC];
  always_comb begin
    for (int s = 0; s < NSRC; s++) begin
      shadow_new[s] = shadow_r[to_idx(m_pkt_r[s])];
      for (int t = 0; t < NSRC; t++) begin
        if (m_valid_r[t] && (m_pkt_r[t] == m_pkt_r[s])) shadow_new[s] += int'(m_delta_r[t]);
      end
    end
  end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < ENTRIES; i++) shadow_r[i] <= 0;
    end else begin
      for (int s = 0; s < NSRC; s++) begin
        if (m_valid_r[s]) shadow_r[to_idx(m_pkt_r[s])] <= shadow_new[s];
      end
    end
  end

  for (genvar s = 0; s < NSRC; s++) begin : g_chk
    a_pkt_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid[s] |-> (int'(i_pkt[s]) < ENTRIES));
    a_rc_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      m_valid_r[s] |-> (shadow_new[s] >= 0) && (shadow_new[s] < (1 << MC_RC_W)));
    if (s == 0) begin : g_rep
      a_rc_value :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        m_valid_r[s] |-> (int'(rep_new) == shadow_new[s]));
    end else begin : g_cpl
      a_rc_value :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        m_valid_r[s] |-> (rep_hit[s] ? (int'(rep_new) == shadow_new[s]) :
                          (remain[s] == rc_t'(shadow_new[s]))));
    end
    a_rc_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      m_valid_r[s] && lane_last[s] && m_cand_r[s] |-> zero[s] == (shadow_new[s] == 0));
    a_rel_cells :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rel_valid[s] |-> (o_rel[s].ncells != '0) &&
                         (o_rel[s].ncells <= cnt_t'(MAX_FRAME_CELLS)));
  end
  // A completion takes one reference
  for (genvar s = 1; s < NSRC; s++) begin : g_cpl_chk
    a_cpl_delta :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid[s] |-> (i_delta[s] == -mc_rc_delta_t'(1)));
  end
  // No completion before a job's first pair is in (its copies are enqueued at that pair)
  for (genvar s = 1; s < NSRC; s++) begin : g_first_chk
    a_no_cpl_at_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      m_valid_r[0] && m_first_r |-> !(m_valid_r[s] && (m_pkt_r[s] == m_pkt_r[0])));
  end
  // No update while the tables are cleared
  a_no_update_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sweep_busy_r |-> (i_valid == '0) && (m_valid_r == '0));
  // The replication register holds its packet's count; a job's first pair finds its
  // count at zero and replication idle, later pairs follow it
  a_rep_cnt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rep_active_r |-> (int'(rep_cnt_r) == shadow_r[to_idx(rep_pkt_r)]));
  a_rep_base :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    m_valid_r[0] |-> (m_first_r ? (!rep_active_r && (shadow_r[to_idx(m_pkt_r[0])] == 0)) :
                      (rep_active_r && (rep_pkt_r == m_pkt_r[0]))));
  logic walk_touched;
  always_comb begin
    walk_touched = 1'b0;
    for (int s = 0; s < NSRC; s++) begin
      walk_touched |= i_valid[s] && (i_pkt[s] == i_walk_pkt);
      walk_touched |= m_valid_r[s] && (m_pkt_r[s] == i_walk_pkt);
    end
  end
  a_walk_at_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_walk_valid |-> (shadow_r[to_idx(i_walk_pkt)] == 0) && !walk_touched &&
                     !(rep_active_r && (rep_pkt_r == i_walk_pkt)));
  // A lane's release follows its update by a fixed number of cycles
  a_rep_lag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) zero[0] |-> ##1 o_rel_valid[0]);
  for (genvar c = 0; c < NCPL; c++) begin : g_lag_chk
    a_cpl_lag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) && zero[1+c] |-> ##(MC_REL_LAG-2) o_rel_valid[1+c] && (o_rel_pkt[1+c] == $past(
        i_pkt[1+c], MC_REL_LAG - 1
    )));
  end
`endif

endmodule
