// Refcounts and packet releases of stf_mcr: one counter per packet entry in flops, several
// signed updates a cycle; a packet reaching zero releases its whole charge on its lane.

module stf_mcr_rc
  import stf_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    // Updates: 0 replication (S3), 1 + p completions of stf_rd p, one cycle after i_done
    input  logic         [MC_REL_LANES-1:0]            i_valid,
    input  pkt_t         [MC_REL_LANES-1:0]            i_pkt,
    input  mc_rc_delta_t [MC_REL_LANES-1:0]            i_delta,
    input  logic         [MC_REL_LANES-1:0]            i_cand,            // may end at zero
    // What the release carries: replication has it; completions look it up by packet
    input  mc_rel_t                                    i_rep_rel,
    input  logic                                       i_tbl_valid,       // at job start
    input  pkt_t                                       i_tbl_pkt,
    input  mc_rel_t                                    i_tbl_rel,
    output logic                                       o_tbl_busy,
    // Releases to stf_adm, one fixed lane per update source, and the packets to reclaim
    output logic         [MC_REL_LANES-1:0]            o_rel_valid,
    output release_t     [MC_REL_LANES-1:0]            o_rel,
    output logic         [MC_REL_LANES-1:0][PKT_W-1:0] o_rel_pkt,
    // Cells released next cycle: RECLAIM counts them in the cycle they reach stf_adm
    output cnt_t                                       o_rel_next_cells,
    // A walk starts only on a packet at zero
    input  logic                                       i_walk_valid,
    input  pkt_t                                       i_walk_pkt
);

  localparam int NSRC = MC_REL_LANES;
  localparam int NCPL = NSRC - 1;  // completion lanes
  // Completion lanes: update, table read, PAD, next, out; MC_REL_LAG counts from i_done
  localparam int PAD = MC_REL_LAG - 4;

  // Release under way: packet and what it releases
  typedef struct packed {
    pkt_t pkt;
    mc_rel_t rel;
  } rel_stage_t;

  logic         [MC_RC_W-1:0] count     [MC_PKTS];
  mc_rc_delta_t [   NSRC-1:0] count_new;
  logic         [   NSRC-1:0] zero;

  // New count of each updated packet, all of this cycle's updates included; the last
  // source reports a shared zero, so a completion meeting the end of replication keeps
  // the completion's lag
  always_comb begin
    for (int s = 0; s < NSRC; s++) begin
      logic dup;
      count_new[s] = mc_rc_delta_t'(count[i_pkt[s]]);
      dup = 1'b0;
      for (int t = 0; t < NSRC; t++) begin
        if (i_valid[t] && (i_pkt[t] == i_pkt[s])) begin
          count_new[s] = count_new[s] + i_delta[t];
          if (t > s) dup = 1'b1;
        end
      end
      zero[s] = i_valid[s] && i_cand[s] && (count_new[s] == '0) && !dup;
    end
  end

  for (genvar i = 0; i < MC_PKTS; i++) begin : g_entry
    logic         [MC_RC_W-1:0] count_r;
    mc_rc_delta_t               delta;

    always_comb begin
      delta = '0;
      for (int s = 0; s < NSRC; s++) begin
        if (i_valid[s] && (i_pkt[s] == pkt_t'(i))) delta = delta + i_delta[s];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) count_r <= '0;
      else count_r <= MC_RC_W'(mc_rc_delta_t'(count_r) + delta);
    end

    assign count[i] = count_r;
  end

  // ---------------------------------------------------------------------------
  // Release table: one copy per completion lane, read at every completion
  // ---------------------------------------------------------------------------
  logic    [NCPL-1:0]            cpl_rd_valid;
  logic    [NCPL-1:0][PKT_W-1:0] cpl_rd_pkt;
  mc_rel_t [NCPL-1:0]            cpl_rd_rel;

  always_comb begin
    for (int c = 0; c < NCPL; c++) begin
      cpl_rd_valid[c] = i_valid[1+c];
      cpl_rd_pkt[c]   = i_pkt[1+c];
    end
  end

  stf_mcr_map #(
      .ENTRIES(MC_PKTS),
      .WIDTH  ($bits(mc_rel_t)),
      .BANKS  (MC_REL_BANKS),
      .WR_N   (1),
      .RD_N   (NCPL)
  ) u_rel_tbl (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(i_tbl_valid),
      .i_wr_addr (i_tbl_pkt),
      .i_wr_data (i_tbl_rel),
      .i_rd_valid(cpl_rd_valid),
      .i_rd_addr (cpl_rd_pkt),
      .o_rd_data (cpl_rd_rel),
      .o_busy    (o_tbl_busy)
  );

  // ---------------------------------------------------------------------------
  // Release lanes. Replication: zero, next, out. Completion: zero, table data, PAD,
  // next, out, so the release reaches stf_adm MC_REL_LAG cycles after the completion.
  // ---------------------------------------------------------------------------
  logic       [NCPL-1:0] cpl_zero_r;  // table data returns this cycle
  pkt_t       [NCPL-1:0] cpl_pkt_r;
  rel_stage_t [NCPL-1:0] cpl_stage;
  logic       [NCPL-1:0] pad_valid;  // end of the padding
  rel_stage_t [NCPL-1:0] pad_out;
  logic       [NSRC-1:0] next_valid_r;
  rel_stage_t [NSRC-1:0] next_r;
  logic       [NSRC-1:0] out_valid_r;
  rel_stage_t [NSRC-1:0] out_r;

  always_comb begin
    for (int c = 0; c < NCPL; c++) begin
      cpl_stage[c].pkt = cpl_pkt_r[c];
      cpl_stage[c].rel = cpl_rd_rel[c];
    end
  end

  for (genvar k = 0; k < PAD; k++) begin : g_pad
    logic       [NCPL-1:0] valid_r;
    rel_stage_t [NCPL-1:0] data_r;
    logic       [NCPL-1:0] valid_in;
    rel_stage_t [NCPL-1:0] data_in;

    if (k == 0) begin : g_first
      assign valid_in = cpl_zero_r;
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
    assign pad_valid = cpl_zero_r;
    assign pad_out   = cpl_stage;
  end else begin : g_pad_out
    assign pad_valid = g_pad[PAD-1].valid_r;
    assign pad_out   = g_pad[PAD-1].data_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cpl_zero_r   <= '0;
      next_valid_r <= '0;
      out_valid_r  <= '0;
    end else begin
      cpl_zero_r   <= zero[NSRC-1:1];
      next_valid_r <= {pad_valid, zero[0]};
      out_valid_r  <= next_valid_r;
    end
  end

  // Data: qualified by the valid bits
  always_ff @(posedge i_clk) begin
    cpl_pkt_r <= i_pkt[NSRC-1:1];
    next_r[0].pkt <= i_pkt[0];
    next_r[0].rel <= i_rep_rel;
    for (int c = 0; c < NCPL; c++) next_r[1+c] <= pad_out[c];
    out_r <= next_r;
  end

  always_comb begin
    o_rel_next_cells = '0;
    for (int l = 0; l < NSRC; l++) begin
      o_rel_valid[l] = out_valid_r[l];
      o_rel_pkt[l] = out_r[l].pkt;
      o_rel[l] = '0;
      o_rel[l].kind = REL_MC;
      o_rel[l].src = out_r[l].rel.src;
      o_rel[l].tc = out_r[l].rel.tc;
      o_rel[l].ncells = cnt_t'(out_r[l].rel.cells);
      if (next_valid_r[l]) o_rel_next_cells = o_rel_next_cells + cnt_t'(next_r[l].rel.cells);
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (PAD >= 0)
    else $fatal(1, "stf_mcr_rc: MC_REL_LAG is shorter than the completion lane");
  end

  for (genvar s = 0; s < NSRC; s++) begin : g_chk
    a_rc_not_negative :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid[s] |-> (count_new[s] >= 0));
    a_rc_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid[s] |-> (count_new[s] < mc_rc_delta_t'(1 << MC_RC_W)));
    a_rel_cells :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rel_valid[s] |-> (o_rel[s].ncells != '0) &&
                         (o_rel[s].ncells <= cnt_t'(MAX_FRAME_CELLS)));
  end
  logic walk_touched;
  always_comb begin
    walk_touched = 1'b0;
    for (int s = 0; s < NSRC; s++) walk_touched |= i_valid[s] && (i_pkt[s] == i_walk_pkt);
  end
  a_walk_at_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_walk_valid |-> (count[i_walk_pkt] == '0) && !walk_touched);
  // A lane's release is the zero reported on it, a fixed number of cycles later
  a_rep_lag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) zero[0] |-> ##2 o_rel_valid[0]);
  for (genvar c = 0; c < NCPL; c++) begin : g_lag_chk
    a_cpl_lag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      zero[1+c] |-> ##(MC_REL_LAG - 1) o_rel_valid[1+c] && (o_rel_pkt[1+c] == $past(
        i_pkt[1+c], MC_REL_LAG - 1
    )));
  end
`endif

endmodule
