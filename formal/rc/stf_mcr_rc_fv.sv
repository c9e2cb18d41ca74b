// Property harness of stf_mcr_rc for SymbiYosys and Verilator: a shadow of one symbolic
// packet (count, phase, release written at job start), the caller contract, and the checks.
// The unit is built with 2^SPAN_W packet entries, every one of them in use, 4 to a count row.

module stf_mcr_rc_fv
  import stf_pkg::*;
#(
    parameter int SPAN_W = PKT_W  // packet entries of the unit: 2^SPAN_W
) (
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input pkt_t                                   i_sym,         // symbolic packet, taken in reset
    input logic         [MC_REL_LANES-1:0]        i_valid,
    input pkt_t         [MC_REL_LANES-1:0]        i_pkt,
    input mc_rc_delta_t [MC_REL_LANES-1:0]        i_delta,
    input logic         [MC_REL_LANES-1:0]        i_cand,
    input logic                                   i_first,
    input mc_rel_t                                i_rep_rel,
    input logic                                   i_tbl_valid,
    input pkt_t                                   i_tbl_pkt,
    input mc_rel_t                                i_tbl_rel,
    input logic                                   i_walk_valid,
    input pkt_t                                   i_walk_pkt,
    output logic         [MC_REL_LANES-1:0]        o_rel_valid,
    output logic         [MC_REL_LANES-1:0][PKT_W-1:0] o_rel_pkt
);

  localparam int NSRC = MC_REL_LANES;
  localparam int NCPL = NSRC - 1;
  localparam int RC_MAX = (1 << MC_RC_W) - 1;
  // Update to release at the unit's ports: lane 0 two cycles, completions MC_REL_LAG - 1
  // (the completion reached stf_mcr one cycle before its update)
  localparam int LAG_REP = 2;
  localparam int LAG_CPL = MC_REL_LAG - 1;
  localparam int ENTRIES = 1 << SPAN_W;
  localparam int EPR = 8;  // counts per row: two rows, several packets a row
  localparam int SLOT_W = $clog2(EPR);

  pkt_t [NSRC-1:0] pkt;
  pkt_t walk_pkt;
  pkt_t tbl_pkt;
  release_t [NSRC-1:0] rel;
  cnt_t rel_next_cells;
  logic init_done;

  // Packet numbers within the unit's entries
  always_comb begin
    for (int s = 0; s < NSRC; s++) pkt[s] = pkt_t'(i_pkt[s][SPAN_W-1:0]);
    walk_pkt = pkt_t'(i_walk_pkt[SPAN_W-1:0]);
    tbl_pkt  = pkt_t'(i_tbl_pkt[SPAN_W-1:0]);
  end

  stf_mcr_rc #(
      .ENTRIES      (ENTRIES),
      .EPR          (EPR),
      .RAM_FLOP_BITS(4096)
  ) u_rc (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_valid         (i_valid),
      .i_pkt           (pkt),
      .i_delta         (i_delta),
      .i_cand          (i_cand),
      .i_first         (i_first),
      .i_rep_rel       (i_rep_rel),
      .i_tbl_valid     (i_tbl_valid),
      .i_tbl_pkt       (tbl_pkt),
      .i_tbl_rel       (i_tbl_rel),
      .o_rel_valid     (o_rel_valid),
      .o_rel           (rel),
      .o_rel_pkt       (o_rel_pkt),
      .o_rel_next_cells(rel_next_cells),
      .i_walk_valid    (i_walk_valid),
      .i_walk_pkt      (walk_pkt),
      .o_init_done     (init_done)
  );

  // ---------------------------------------------------------------------------
  // Shadow of the symbolic packet. Phases: idle (free entry) -> live (job started, its
  // release written) -> zero (count reached zero, release due) -> out (released, waits
  // for its walk) -> idle. Within live: paired (its first pair in), open (its last pair
  // not yet in: the count in the unit's replication register, else in its tables).
  // ---------------------------------------------------------------------------
  pkt_t sym_r;
  int sym_cnt_r;
  int sym_cnt_new;
  logic idle_r, live_r, zero_r, out_r;
  mc_rel_t sym_rel_r;
  logic sym_upd;
  logic sym_upd_plain;  // updated by a lane without i_cand
  logic sym_zero;
  logic [NSRC-1:0] zero_lane;  // the lane that carries this cycle's zero
  logic sym_tbl;
  logic sym_walk;
  logic [LAG_CPL-1:0] due_r[NSRC];  // bit k: zero on that lane k + 1 cycles ago
  logic [NSRC-1:0] due;  // release expected at the ports this cycle
  logic [NSRC-1:0] sym_out;  // release of the symbolic packet at the ports
  logic [MC_RC_W-1:0] unit_cnt;
  int n_due;  // zeros in flight to the ports
  int sym_cnt_prev_r;  // the shadow count one cycle ago: the unit's table lags one cycle
  pkt_t last0_r;  // packet of the last replication update
  logic last0_valid_r;
  logic open_r;  // a job between its first pair and its last
  logic sym_rep;  // replication update of the symbolic packet
  logic paired_r, sym_open_r;  // shadow as of the updates before this cycle
  logic paired_prev_r, sym_open_prev_r, live_prev_r;  // and one cycle older: the unit's state
  logic sym_cpl;  // completion update of the symbolic packet
  logic sym_last;  // its last pair

  always_comb begin
    sym_cnt_new = sym_cnt_r;
    sym_upd = 1'b0;
    sym_upd_plain = 1'b0;
    zero_lane = '0;
    for (int s = 0; s < NSRC; s++) begin
      if (i_valid[s] && (pkt[s] == sym_r)) begin
        sym_cnt_new = sym_cnt_new + int'(i_delta[s]);
        sym_upd = 1'b1;
        if (!i_cand[s]) sym_upd_plain = 1'b1;
        zero_lane = '0;
        zero_lane[s] = 1'b1;  // the last lane on the packet takes a shared zero
      end
    end
    sym_zero = sym_upd && (sym_cnt_new == 0);
    if (!sym_zero) zero_lane = '0;
    n_due = 0;
    for (int s = 0; s < NSRC; s++) begin
      due[s] = (s == 0) ? due_r[s][LAG_REP-1] : due_r[s][LAG_CPL-1];
      for (int k = 0; k < LAG_CPL; k++) begin
        if ((s != 0) || (k < LAG_REP)) n_due = n_due + int'(due_r[s][k]);
      end
      sym_out[s] = o_rel_valid[s] && (pkt_t'(o_rel_pkt[s]) == sym_r);
    end
  end

  assign sym_tbl  = i_tbl_valid && (tbl_pkt == sym_r);
  assign sym_walk = i_walk_valid && (walk_pkt == sym_r);
  assign sym_rep  = i_valid[0] && (pkt[0] == sym_r);
  assign sym_last = sym_rep && i_cand[0];
  always_comb begin
    sym_cpl = 1'b0;
    for (int s = 1; s < NSRC; s++) sym_cpl |= i_valid[s] && (pkt[s] == sym_r);
  end

  // The unit's count of the packet: the replication register while its job is open, else
  // R - K1 - K2 from the tables (copy 1 of each), zero before its first pair
  logic [SLOT_W-1:0] sym_slot;
  logic [SPAN_W-SLOT_W-1:0] sym_row;
  logic [MC_RC_W-1:0] rv[NSRC];  // R, copies 0 .. 2
  logic [MC_RC_W-1:0] kv[NSRC][NSRC];  // [table 1, 2][copy 1, 2]
  logic [MC_RC_W-1:0] ksum;
  logic [MC_RC_W-1:0] tbl_cnt;
  logic [NSRC-1:0] wb_sym;
  assign sym_slot = sym_r[SLOT_W-1:0];
  assign sym_row  = sym_r[SPAN_W-1:SLOT_W];
`ifdef SYNTHESIS
  `define RC_MEM(w, r) u_rc.g_cnt[w].g_rd[r].g_copy.u_ram.g_flops.mem_r
`else
  `define RC_MEM(w, r) u_rc.g_cnt[w].g_rd[r].g_copy.u_ram.mem_r
`endif
  always_comb begin
    rv[0] = `RC_MEM(0, 0)[sym_row][sym_slot*MC_RC_W+:MC_RC_W];
    rv[1] = `RC_MEM(0, 1)[sym_row][sym_slot*MC_RC_W+:MC_RC_W];
    rv[2] = `RC_MEM(0, 2)[sym_row][sym_slot*MC_RC_W+:MC_RC_W];
    for (int w = 0; w < NSRC; w++) for (int r = 0; r < NSRC; r++) kv[w][r] = '0;
    kv[1][1] = `RC_MEM(1, 1)[sym_row][sym_slot*MC_RC_W+:MC_RC_W];
    kv[1][2] = `RC_MEM(1, 2)[sym_row][sym_slot*MC_RC_W+:MC_RC_W];
    kv[2][1] = `RC_MEM(2, 1)[sym_row][sym_slot*MC_RC_W+:MC_RC_W];
    kv[2][2] = `RC_MEM(2, 2)[sym_row][sym_slot*MC_RC_W+:MC_RC_W];
    ksum = kv[1][1] + kv[2][1];
    tbl_cnt = rv[1] - ksum;
    for (int w = 0; w < NSRC; w++) begin
      wb_sym[w] = u_rc.wb_valid_r[w] && (u_rc.wb_row_r[w] == sym_row);
    end
    if (!live_prev_r || !paired_prev_r) unit_cnt = '0;
    else if (sym_open_prev_r) unit_cnt = MC_RC_W'(u_rc.rep_cnt_r);
    else unit_cnt = tbl_cnt;
  end
`undef RC_MEM

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sym_r <= pkt_t'(i_sym[SPAN_W-1:0]);
      sym_cnt_r <= 0;
      sym_cnt_prev_r <= 0;
      last0_valid_r <= 1'b0;
      last0_r <= '0;
      open_r <= 1'b0;
      paired_r <= 1'b0;
      sym_open_r <= 1'b0;
      paired_prev_r <= 1'b0;
      sym_open_prev_r <= 1'b0;
      live_prev_r <= 1'b0;
      {idle_r, live_r, zero_r, out_r} <= 4'b1000;
      for (int s = 0; s < NSRC; s++) due_r[s] <= '0;
    end else begin
      sym_cnt_r <= sym_cnt_new;
      sym_cnt_prev_r <= sym_cnt_r;
      if (i_valid[0]) begin
        last0_valid_r <= 1'b1;
        last0_r <= pkt[0];
        open_r <= !i_cand[0];
      end
      if (sym_rep) begin
        paired_r <= 1'b1;
        sym_open_r <= !i_cand[0];
      end
      if (idle_r && sym_tbl) paired_r <= 1'b0;
      paired_prev_r <= paired_r;
      sym_open_prev_r <= sym_open_r;
      live_prev_r <= live_r;
      if (idle_r && sym_tbl) {idle_r, live_r} <= 2'b01;
      if (live_r && sym_zero) {live_r, zero_r} <= 2'b01;
      if (zero_r && (due != '0)) {zero_r, out_r} <= 2'b01;
      if (out_r && sym_walk) {out_r, idle_r} <= 2'b01;
      for (int s = 0; s < NSRC; s++) due_r[s] <= {due_r[s][LAG_CPL-2:0], zero_lane[s]};
    end
  end

  // Written at job start, held until the next job start
  always_ff @(posedge i_clk) begin
    if (idle_r && sym_tbl) sym_rel_r <= i_tbl_rel;
  end

  // ---------------------------------------------------------------------------
  // Caller contract (stf_mcr): nothing before the count tables are cleared; a completion
  // takes one; the count
  // stays in 0 .. 2^MC_RC_W - 1; lane 0's i_cand marks a job's last pair, the only lane-0
  // update that may end at zero; the release is written at job start, on a free entry,
  // never in the cycle a completion reads that entry; updates come only between job
  // start and zero, completions only after the job's first pair; replication passes the
  // packet's release; a job's first pair finds its count at zero and no job open, its
  // later pairs follow it to its last with no other job's pair between, and the count
  // stays above zero until that last pair; the walker takes a packet only after its
  // release
  // ---------------------------------------------------------------------------
  logic tbl_rd_same;
  always_comb begin
    tbl_rd_same = 1'b0;
    for (int c = 0; c < NCPL; c++) tbl_rd_same |= i_valid[1+c] && (pkt[1+c] == tbl_pkt);
  end

  m_rc_range :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    (sym_cnt_new >= 0) && (sym_cnt_new <= RC_MAX));
  m_rc_cand :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !sym_upd_plain || (sym_cnt_new != 0));
  for (genvar s = 1; s < NSRC; s++) begin : g_cpl_m
    m_rc_cpl_delta :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_valid[s] || (i_delta[s] == -mc_rc_delta_t'(1)));
  end
  m_rc_init :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    init_done || ((i_valid == '0) && !i_tbl_valid && !i_walk_valid));
  m_rc_cpl_paired :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !sym_cpl || paired_r);
  m_rc_ref_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    !((sym_open_r || (sym_rep && i_first)) && !sym_last && sym_upd) || (sym_cnt_new >= 1));
  m_rc_first_closed :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !(i_valid[0] && i_first) || !open_r);
  m_rc_upd_live :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !sym_upd || live_r);
  m_rc_tbl_idle :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !sym_tbl || idle_r);
  m_rc_tbl_no_rd :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !i_tbl_valid || !tbl_rd_same);
  m_rc_rep_rel :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_valid[0] && (pkt[0] == sym_r)) || (i_rep_rel == sym_rel_r));
  m_rc_first :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    !(sym_rep && i_first) || ((sym_cnt_r == 0) && !paired_r));
  m_rc_pair_follows :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_valid[0] && !i_first) || (open_r && (last0_r == pkt[0])));
  m_rc_walk_out :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !sym_walk || out_r);

  // ---------------------------------------------------------------------------
  // Properties: one boolean each, for Yosys and Verilator alike
  // ---------------------------------------------------------------------------
  // The count is the sum of the applied deltas (in the unit a cycle after the update),
  // and zero outside a job
  p_rc_count_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(unit_cnt) == sym_cnt_prev_r) && (live_r || (sym_cnt_r == 0)));
  for (genvar s = 0; s < NSRC; s++) begin : g_lane
    // The release of each zero leaves on the zeroing lane exactly the lag later, and the
    // packet is released at no other time or lane; with due one-hot per zero, once
    p_rc_rel_exact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) sym_out[s] == due[s]);
    // A release names a packet of the span (every release is some symbolic packet's)
    p_rc_rel_span :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_rel_valid[s] || (o_rel_pkt[s] >> SPAN_W) == '0);
    // It carries what was written at job start
    p_rc_rel_data :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !due[s] || ((rel[s].kind == REL_MC) && (rel[s].ncells == cnt_t'(sym_rel_r.cells)) &&
                  (rel[s].src == sym_rel_r.src) && (rel[s].tc == sym_rel_r.tc)));
  end
  // A walk of the packet starts only at zero
  p_rc_walk_at_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !sym_walk || ((unit_cnt == '0) && (ksum == '0)));

  // Helpers for the induction: the shadow is in one phase at a time, with one zero in
  // flight exactly in the zero phase; the packets held in registers are of the span
  p_rc_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((int'(idle_r) + int'(live_r) + int'(zero_r) + int'(out_r)) == 1) &&
    (n_due == int'(zero_r)) && ((sym_r >> SPAN_W) == '0) &&
    ((u_rc.rep_pkt_r >> SPAN_W) == '0) && (!sym_open_r || (live_r && paired_r)) &&
    (!(live_r && paired_r) || (sym_cnt_r > 0)) && (live_r || !paired_r || idle_r || (sym_cnt_r == 0)) &&
    (init_done || (idle_r && (u_rc.m_valid_r == '0))));
  // Inside the unit: the merge stage holds the shadow's last step; a merge-stage update
  // of the packet starts from the current count (read, or bypass of the last write); the
  // last writes and the replication register hold the table's value; the merge stage
  // carries the shadow's step and replication's release; the last replication packet is
  // the replication register's
  logic [NSRC-1:0] m_sym;
  int m_sum;
  always_comb begin
    m_sum = 0;
    for (int s = 0; s < NSRC; s++) begin
      m_sym[s] = u_rc.m_valid_r[s] && (pkt_t'(u_rc.m_pkt_r[s]) == sym_r);
      if (m_sym[s]) m_sum = m_sum + int'(u_rc.m_delta_r[s]);
    end
  end
  p_rc_pipe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sym_cnt_r == sym_cnt_prev_r + m_sum);
  // Tables: the copies of each table agree on the packet once the clear has passed its
  // row; R holds the count plus K1 + K2 while the packet is in the tables, K1 + K2 is zero
  // whenever it is not; each last-write register holds what its table holds
  logic swept;
  assign swept = init_done || (u_rc.sweep_row_r > sym_row);
  p_rc_tables :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!swept || ((kv[1][1] == kv[1][2]) && (kv[2][1] == kv[2][2]))) &&
    (!(live_prev_r && paired_prev_r && !sym_open_prev_r) ||
     ((rv[0] == rv[1]) && (rv[2] == rv[1]))) &&
    (!init_done || (live_prev_r && paired_prev_r && !sym_open_prev_r) || (ksum == '0)) &&
    (!(u_rc.sweep_busy_r && swept) || ((kv[1][1] == '0) && (kv[2][1] == '0))));
  for (genvar w = 0; w < NSRC; w++) begin : g_pipe
    p_rc_bypass :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !wb_sym[w] || (u_rc.wb_data_r[w][sym_slot*MC_RC_W+:MC_RC_W] ==
                     ((w == 0) ? rv[1] : kv[w][1])));
  end
  // A merge-stage update of the packet on the table path starts from the unit's count
  for (genvar s = 1; s < NSRC; s++) begin : g_base
    p_rc_base :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(m_sym[s] && u_rc.tbl_path[s]) ||
      ((MC_RC_W'(u_rc.val[0][s] - u_rc.val[1][s] - u_rc.val[2][s]) == unit_cnt) &&
       (u_rc.val[1][s] == kv[1][1]) && (u_rc.val[2][s] == kv[2][1]) && (live_r || zero_r)));
  end
  // The replication register: open job, its packet and its count
  p_rc_rep_reg :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (open_r == (u_rc.m_valid_r[0] ? !u_rc.m_cand_r[0] : u_rc.rep_active_r)) &&
    (!open_r ||
     (last0_r == (u_rc.m_valid_r[0] ? pkt_t'(u_rc.m_pkt_r[0]) : pkt_t'(u_rc.rep_pkt_r)))) &&
    (!(u_rc.rep_active_r && (pkt_t'(u_rc.rep_pkt_r) == sym_r)) ||
     (sym_open_prev_r && live_prev_r && paired_prev_r)) &&
    (!(sym_open_prev_r && live_prev_r && paired_prev_r) ||
     (u_rc.rep_active_r && (pkt_t'(u_rc.rep_pkt_r) == sym_r))) &&
    (!m_sym[0] || (u_rc.m_rep_rel_r == sym_rel_r)) &&
    (!(sym_open_prev_r && live_prev_r && paired_prev_r) ||
     (int'(u_rc.rep_cnt_r) == sym_cnt_prev_r)) &&
    (!(u_rc.m_valid_r[0] && u_rc.m_first_r) || !u_rc.rep_active_r));
  // Each table copy holds the packet's release from job start to release
  for (genvar c = 0; c < NCPL; c++) begin : g_view
    mc_rel_t view;
`ifdef SYNTHESIS
    assign view = u_rc.g_tbl[c].u_tbl.g_flops.mem_r[sym_r[SPAN_W-1:0]];  // within the flop line
`else
    assign view = u_rc.g_tbl[c].u_tbl.mem_r[sym_r[SPAN_W-1:0]];
`endif
    p_rc_tbl_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) idle_r || out_r || (view == sym_rel_r));
  end

  // Reachability: a completion's release after a count above one, a completion meeting
  // the end of replication, and a walk
  logic seen_high_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) seen_high_r <= 1'b0;
    else seen_high_r <= (seen_high_r && !idle_r) || (sym_cnt_r > 1);
  end
  c_rc_rel :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sym_out[NSRC-1] && seen_high_r);
  c_rc_rel_shared :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    sym_zero && (i_valid[0] && (pkt[0] == sym_r)) && (i_valid[1] && (pkt[1] == sym_r)));
  c_rc_rel_three :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    sym_zero && (i_valid == '1) && (pkt[0] == sym_r) && (pkt[1] == sym_r) && (pkt[2] == sym_r));
  c_rc_walk :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sym_walk);

`ifdef FORMAL
  // Reset in the first cycle; free afterwards (reset under traffic)
  logic fv_first_r = 1'b1;
  always_ff @(posedge i_clk) fv_first_r <= 1'b0;
  m_reset_first :
  assume property (@(posedge i_clk) !fv_first_r || !i_rst_n);
`endif

  logic unused;
  assign unused = ^{rel_next_cells, rel};

endmodule
