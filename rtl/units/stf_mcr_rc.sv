// Refcounts and packet releases of stf_mcr: a count per packet entry in flops, updated by
// one unit per lane (read, then merge and write back); a packet reaching zero releases its
// whole charge on its lane.

module stf_mcr_rc
  import stf_pkg::*;
#(
    parameter int ENTRIES = MC_PKTS,  // packet entries (small in the proof)
    localparam int IDX_W = $clog2(ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,
    // Updates: 0 replication (S3), 1 + p completions of stf_rd p, one cycle after i_done
    input logic [MC_REL_LANES-1:0] i_valid,
    input pkt_t [MC_REL_LANES-1:0] i_pkt,
    input mc_rc_delta_t [MC_REL_LANES-1:0] i_delta,
    input logic [MC_REL_LANES-1:0] i_cand,  // may end at zero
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
    input pkt_t i_walk_pkt
);

  localparam int NSRC = MC_REL_LANES;
  localparam int NCPL = NSRC - 1;  // completion lanes
  // Completion lanes: read (table and count), merge and zero with table data, PAD, next,
  // out; MC_REL_LAG counts from i_done
  localparam int PAD = MC_REL_LAG - 4;

  typedef logic [IDX_W-1:0] idx_t;

  // Release under way: packet and what it releases
  typedef struct packed {
    pkt_t pkt;
    mc_rel_t rel;
  } rel_stage_t;

  function automatic idx_t to_idx(input pkt_t pkt);
    return idx_t'(pkt);
  endfunction

  // ---------------------------------------------------------------------------
  // Update pipeline. Read stage (cycle u): completion lanes read their count. Merge
  // stage (u + 1): base from the read, or from the merge stage's write of cycle u (the
  // read in u misses it); every lane on one packet adds all of that packet's deltas, so
  // same-packet lanes write the same value. Lane 0 reads no count: its packet is the one
  // in replication, held in rep_cnt_r (zero before the job's first pair).
  // ---------------------------------------------------------------------------
  // Packed, so synthesis keeps the counts as flops with per-lane update units (not a RAM)
  logic [ENTRIES-1:0][MC_RC_W-1:0] count_r;
  logic         [   NSRC-1:0] m_valid_r;
  pkt_t         [   NSRC-1:0] m_pkt_r;
  mc_rc_delta_t [   NSRC-1:0] m_delta_r;
  logic         [   NSRC-1:0] m_cand_r;
  logic                       m_first_r;
  mc_rel_t                    m_rep_rel_r;
  logic         [MC_RC_W-1:0] rd_cnt_r    [   NCPL];
  // Writes of the last merge stage, for the bypass
  logic         [   NSRC-1:0] wb_valid_r;
  pkt_t         [   NSRC-1:0] wb_pkt_r;
  mc_rc_delta_t [   NSRC-1:0] wb_cnt_r;
  // Count of the packet of the last replication update, kept current by every lane
  pkt_t                       rep_pkt_r;
  logic         [MC_RC_W-1:0] rep_cnt_r;
  logic                       rep_valid_r;

  mc_rc_delta_t [   NSRC-1:0] base;
  mc_rc_delta_t [   NSRC-1:0] count_new;
  logic         [   NSRC-1:0] zero;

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
    for (int c = 0; c < NCPL; c++) begin
      if (i_valid[1+c]) rd_cnt_r[c] <= count_r[to_idx(i_pkt[1+c])];
    end
  end

  always_comb begin
    base[0] = (m_first_r || !rep_valid_r) ? '0 : mc_rc_delta_t'(rep_cnt_r);
    for (int c = 0; c < NCPL; c++) begin
      base[1+c] = mc_rc_delta_t'(rd_cnt_r[c]);
      for (int t = 0; t < NSRC; t++) begin
        if (wb_valid_r[t] && (wb_pkt_r[t] == m_pkt_r[1+c])) base[1+c] = wb_cnt_r[t];
      end
    end
    for (int s = 0; s < NSRC; s++) begin
      logic dup;
      count_new[s] = base[s];
      dup = 1'b0;
      for (int t = 0; t < NSRC; t++) begin
        if (m_valid_r[t] && (m_pkt_r[t] == m_pkt_r[s])) begin
          count_new[s] = count_new[s] + m_delta_r[t];
          if (t > s) dup = 1'b1;
        end
      end
      // The last lane on the packet reports a shared zero, so a completion meeting the
      // end of replication keeps the completion's lag
      zero[s] = m_valid_r[s] && m_cand_r[s] && (count_new[s] == '0) && !dup;
    end
  end

  // Decoded write-back: one value per lane, same-packet lanes agree
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < ENTRIES; i++) count_r[i] <= '0;
    end else begin
      for (int s = 0; s < NSRC; s++) begin
        if (m_valid_r[s]) count_r[to_idx(m_pkt_r[s])] <= MC_RC_W'(count_new[s]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_valid_r  <= '0;
      rep_valid_r <= 1'b0;
      rep_pkt_r   <= '0;
      rep_cnt_r   <= '0;
    end else begin
      wb_valid_r <= m_valid_r;
      if (m_valid_r[0]) begin
        rep_valid_r <= 1'b1;
        rep_pkt_r   <= m_pkt_r[0];
        rep_cnt_r   <= MC_RC_W'(count_new[0]);
      end else begin
        for (int c = 0; c < NCPL; c++) begin
          if (m_valid_r[1+c] && (m_pkt_r[1+c] == rep_pkt_r)) begin
            rep_cnt_r <= MC_RC_W'(count_new[1+c]);
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    wb_pkt_r <= m_pkt_r;
    wb_cnt_r <= count_new;
  end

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
  end

  for (genvar s = 0; s < NSRC; s++) begin : g_chk
    a_pkt_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid[s] |-> (int'(i_pkt[s]) < ENTRIES));
    a_rc_not_negative :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) m_valid_r[s] |-> (count_new[s] >= 0));
    a_rc_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      m_valid_r[s] |-> (count_new[s] < mc_rc_delta_t'(1 << MC_RC_W)));
    a_rel_cells :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rel_valid[s] |-> (o_rel[s].ncells != '0) &&
                         (o_rel[s].ncells <= cnt_t'(MAX_FRAME_CELLS)));
  end
  // The replication register holds the table's count of its packet
  a_rep_cnt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rep_valid_r |-> (rep_cnt_r == count_r[to_idx(
      rep_pkt_r
  )]));
  // A job's first pair finds its entry at zero, and later pairs are the same packet's
  a_rep_base :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    m_valid_r[0] |-> (m_first_r ? (count_r[to_idx(
      m_pkt_r[0]
  )] == '0) : (rep_valid_r && (rep_pkt_r == m_pkt_r[0]))));
  logic walk_touched;
  always_comb begin
    walk_touched = 1'b0;
    for (int s = 0; s < NSRC; s++) begin
      walk_touched |= i_valid[s] && (i_pkt[s] == i_walk_pkt);
      walk_touched |= m_valid_r[s] && (m_pkt_r[s] == i_walk_pkt);
    end
  end
  a_walk_at_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_walk_valid |-> (count_r[to_idx(
      i_walk_pkt
  )] == '0) && !walk_touched);
  // A lane's release follows its update by a fixed number of cycles
  a_rep_lag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) zero[0] |-> ##1 o_rel_valid[0]);
  for (genvar c = 0; c < NCPL; c++) begin : g_lag_chk
    a_cpl_lag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      zero[1+c] |-> ##(MC_REL_LAG - 2) o_rel_valid[1+c] && (o_rel_pkt[1+c] == $past(
        i_pkt[1+c], MC_REL_LAG - 1
    )));
  end
`endif

endmodule
