// Unit test of stf_mcr_rc against a count model written from the microarchitecture's
// stf_mcr contract: releases on the last lane on the packet, 2 cycles after a replication
// update and MC_REL_LAG - 1 after a completion update. Directed worst cases, then random,
// then a reset in mid replication and the directed cases again.

module tb_stf_mcr_rc;
  import stf_pkg::*;

  localparam int NSRC = MC_REL_LANES;
  localparam int RC_MAX = (1 << MC_RC_W) - 1;
  localparam int LAG_REP = 2;
  localparam int LAG_CPL = MC_REL_LAG - 1;
  localparam int RANDOM_CYCLES = 20000;
  localparam int HOT = 12;  // packets the random phase uses

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic         [NSRC-1:0]            valid;
  pkt_t         [NSRC-1:0]            pkt;
  mc_rc_delta_t [NSRC-1:0]            delta;
  logic         [NSRC-1:0]            cand;
  logic                               first;
  mc_rel_t                            rep_rel;
  logic                               tbl_valid;
  pkt_t                               tbl_pkt;
  mc_rel_t                            tbl_rel;
  logic         [NSRC-1:0]            rel_valid;
  release_t     [NSRC-1:0]            rel;
  logic         [NSRC-1:0][PKT_W-1:0] rel_pkt;
  cnt_t                               rel_next_cells;
  logic                               walk_valid;
  pkt_t                               walk_pkt;
  logic                               init_done;

  stf_mcr_rc u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_valid         (valid),
      .i_pkt           (pkt),
      .i_delta         (delta),
      .i_cand          (cand),
      .i_first         (first),
      .i_rep_rel       (rep_rel),
      .i_tbl_valid     (tbl_valid),
      .i_tbl_pkt       (tbl_pkt),
      .i_tbl_rel       (tbl_rel),
      .o_rel_valid     (rel_valid),
      .o_rel           (rel),
      .o_rel_pkt       (rel_pkt),
      .o_rel_next_cells(rel_next_cells),
      .i_walk_valid    (walk_valid),
      .i_walk_pkt      (walk_pkt),
      .o_init_done     (init_done)
  );

  // Model
  typedef enum int {
    IDLE,
    LIVE,
    OUT
  } phase_e;

  int m_cnt[MC_PKTS];
  phase_e m_phase[MC_PKTS];
  logic m_paired[MC_PKTS];
  mc_rel_t m_rel[MC_PKTS];
  int last_rep;  // packet in replication (its last pair not yet sent), -1 for none
  int exp_pkt[int][NSRC];  // cycle -> lane -> packet released, -1 for none
  int cycle;
  int fails;
  int n_rel;
  int n_shared3;  // replication and both completions zero one packet together
  int n_shared_cpl;
  int n_back;  // same packet updated in two cycles in a row
  int n_row;  // two packets of one count row crossed on the completion lanes

  function automatic void expect_rel(int at, int lane, int p);
    if (!exp_pkt.exists(at)) begin
      for (int l = 0; l < NSRC; l++) exp_pkt[at][l] = -1;
    end
    if (exp_pkt[at][lane] != -1) begin
      $error("tb_stf_mcr_rc: model schedules two releases on lane %0d in cycle %0d", lane, at);
      fails++;
    end
    exp_pkt[at][lane] = p;
  endfunction

  function automatic int exp_at(int at, int lane);
    return exp_pkt.exists(at) ? exp_pkt[at][lane] : -1;
  endfunction

  // Returns 0 when this cycle's updates would break the caller contract: counts in range;
  // a job's pairs from its first (count zero) to its last with no other job's between;
  // the packet in replication keeps its extra reference until its last pair
  function automatic bit legal(logic [NSRC-1:0] v, pkt_t [NSRC-1:0] p, int d[NSRC], logic f,
                               logic l);
    int sum[int];
    for (int s = 0; s < NSRC; s++) begin
      if (!v[s]) continue;
      if (m_phase[p[s]] != LIVE) return 0;
      if ((s != 0) && !m_paired[p[s]]) return 0;  // no copy before the first pair
      if (!sum.exists(p[s])) sum[p[s]] = m_cnt[p[s]];
      sum[p[s]] += d[s];
    end
    foreach (sum[k]) if ((sum[k] < 0) || (sum[k] > RC_MAX)) return 0;
    if (v[0]) begin
      if (f && (m_paired[p[0]] || (m_cnt[p[0]] != 0) || (last_rep >= 0))) return 0;
      if (!f && (last_rep != int'(p[0]))) return 0;
    end
    if ((last_rep >= 0) && !(v[0] && l) && sum.exists(last_rep) && (sum[last_rep] < 1)) return 0;
    if (v[0] && f && !l && sum.exists(p[0]) && (sum[p[0]] < 1)) return 0;
    return 1;
  endfunction

  // Drive one cycle of updates (legal by construction) and record the model's releases
  task automatic step(logic [NSRC-1:0] v, pkt_t [NSRC-1:0] p, int d[NSRC], logic f, logic l,
                      logic tv = 1'b0, pkt_t tp = '0, logic wv = 1'b0, pkt_t wp = '0);
    int sum[int];
    int last[int];
    int touched[int];
    valid = v;
    pkt = p;
    first = f;
    tbl_valid = tv;
    tbl_pkt = tp;
    tbl_rel = mc_rel_t'($urandom);
    tbl_rel.cells = ccnt_t'($urandom_range(MAX_FRAME_CELLS, 1));
    walk_valid = wv;
    walk_pkt = wp;
    rep_rel = v[0] ? m_rel[p[0]] : mc_rel_t'($urandom);
    for (int s = 0; s < NSRC; s++) begin
      delta[s] = mc_rc_delta_t'(d[s]);
      if (!v[s]) continue;
      if (!sum.exists(p[s])) sum[p[s]] = m_cnt[p[s]];
      sum[p[s]] += d[s];
      last[p[s]] = s;
      touched[p[s]] = touched.exists(p[s]) ? touched[p[s]] + 1 : 1;
    end
    if (!legal(v, p, d, f, l)) begin
      $error("tb_stf_mcr_rc: cycle %0d stimulus breaks the caller contract", cycle);
      fails++;
    end
    cand = v;
    cand[0] = v[0] && l;
    foreach (sum[k]) begin
      m_cnt[k] = sum[k];
      if (sum[k] == 0) begin
        int lane = last[k];
        expect_rel(cycle + ((lane == 0) ? LAG_REP : LAG_CPL), lane, k);
        m_phase[k] = OUT;
        if (touched[k] == NSRC) n_shared3++;
        if ((touched[k] == 2) && !v[0]) n_shared_cpl++;
        if (last_rep == k) last_rep = -1;
      end
    end
    if (v[0]) begin
      last_rep = l ? -1 : int'(p[0]);
      m_paired[p[0]] = 1'b1;
    end
    if (tv) begin
      m_phase[tp] = LIVE;
      m_paired[tp] = 1'b0;
      m_rel[tp] = tbl_rel;
    end
    if (wv) m_phase[wp] = IDLE;
    @(negedge clk);
  endtask

  // Outputs of the current cycle against the model
  always @(negedge clk) begin
    if (rst_n) begin
      cnt_t next_cells;
      next_cells = '0;
      for (int l = 0; l < NSRC; l++) begin
        int e;
        int n;
        e = exp_at(cycle, l);
        n = exp_at(cycle + 1, l);
        if (n >= 0) next_cells += cnt_t'(m_rel[n].cells);
        if (rel_valid[l] !== (e >= 0)) begin
          $error("tb_stf_mcr_rc: cycle %0d lane %0d release %0b, model %0s", cycle, l,
                 rel_valid[l], (e >= 0) ? $sformatf("packet %0d", e) : "none");
          fails++;
        end else if (e >= 0) begin
          n_rel++;
          if ((int'(rel_pkt[l]) != e) || (rel[l].kind != REL_MC) ||
              (rel[l].ncells != cnt_t'(m_rel[e].cells)) || (rel[l].src != m_rel[e].src) ||
              (rel[l].tc != m_rel[e].tc)) begin
            $error(
                "tb_stf_mcr_rc: cycle %0d lane %0d released packet %0d cells %0d, model packet %0d cells %0d",
                cycle, l, rel_pkt[l], rel[l].ncells, e, m_rel[e].cells);
            fails++;
          end
        end
      end
      if (rel_next_cells != next_cells) begin
        $error("tb_stf_mcr_rc: cycle %0d next-cycle cells %0d, model %0d", cycle, rel_next_cells,
               next_cells);
        fails++;
      end
      exp_pkt.delete(cycle);
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic logic [NSRC-1:0] lanes(bit l0, bit l1, bit l2);
    return {l2, l1, l0};
  endfunction

  // A job start, then nothing else this cycle
  task automatic job(pkt_t p);
    int d[NSRC] = '{default: 0};
    step('0, '0, d, 1'b0, 1'b0, 1'b1, p);
  endtask

  task automatic idle(int n);
    int d[NSRC] = '{default: 0};
    repeat (n) step('0, '0, d, 1'b0, 1'b0);
  endtask

  task automatic walk(pkt_t p);
    int d[NSRC] = '{default: 0};
    step('0, '0, d, 1'b0, 1'b0, 1'b0, '0, 1'b1, p);
  endtask

  // Directed: one packet hit by replication's end and both completions in one cycle,
  // after both completions hit it the cycle before, then the next packet in the next
  // cycles, both completions ending a third packet right after its hand-off to the tables
  // (the read misses the write), a packet with no copy, an entry reused at once after its
  // walk, and two packets of one count row crossed on the completion lanes
  task automatic directed(int base);
    pkt_t a, b, c, z, e;
    pkt_t [NSRC-1:0] p;
    int d[NSRC];
    a = pkt_t'(base);
    b = pkt_t'(base + 1);
    c = pkt_t'(base + 2);
    z = pkt_t'(base + 3);
    e = pkt_t'(base + 4);
    job(a);
    job(b);
    job(c);
    job(z);
    job(e);
    // a: first pair +1 +2 copies, second pair +2 copies: 5
    p = {a, a, a};
    d = '{3, 0, 0};
    step(lanes(1, 0, 0), p, d, 1'b1, 1'b0);
    d = '{2, 0, 0};
    step(lanes(1, 0, 0), p, d, 1'b0, 1'b0);
    // both completions, then the last pair (-1) with both completions: zero on lane 2
    d = '{0, -1, -1};
    step(lanes(0, 1, 1), p, d, 1'b0, 1'b0);
    n_back++;
    d = '{-1, -1, -1};
    step(lanes(1, 1, 1), p, d, 1'b0, 1'b1);
    // b right behind: first pair +1 +2 copies, then its last pair with both completions
    p = {b, b, b};
    d = '{3, 0, 0};
    step(lanes(1, 0, 0), p, d, 1'b1, 1'b0);
    d = '{-1, -1, -1};
    step(lanes(1, 1, 1), p, d, 1'b0, 1'b1);
    // c: first pair +1 +2, last pair -1 the next cycle: 2 left, handed to the tables; both
    // completions zero it in the next cycle
    p = {c, c, c};
    d = '{3, 0, 0};
    step(lanes(1, 0, 0), p, d, 1'b1, 1'b0);
    d = '{-1, 0, 0};
    step(lanes(1, 0, 0), p, d, 1'b0, 1'b1);
    d = '{0, -1, -1};
    step(lanes(0, 1, 1), p, d, 1'b0, 1'b0);
    // z: one pair, first and last, no copy
    p = {z, z, z};
    d = '{0, 0, 0};
    step(lanes(1, 0, 0), p, d, 1'b1, 1'b1);
    // e and a packet of its row (both in the tables): completions crossed on the lanes in
    // three cycles in a row, each read missing the other lane's last write
    begin
      pkt_t f;
      f = pkt_t'(base + 5);
      job(f);
      // each: +1 +2 copies, last pair +1 copy -1: 3 left, handed to the tables
      p = {e, e, e};
      d = '{3, 0, 0};
      step(lanes(1, 0, 0), p, d, 1'b1, 1'b0);
      d = '{0, 0, 0};
      step(lanes(1, 0, 0), p, d, 1'b0, 1'b1);
      p = {f, f, f};
      d = '{3, 0, 0};
      step(lanes(1, 0, 0), p, d, 1'b1, 1'b0);
      d = '{0, 0, 0};
      step(lanes(1, 0, 0), p, d, 1'b0, 1'b1);
      d = '{0, -1, -1};
      p = {f, e, a};
      step(lanes(0, 1, 1), p, d, 1'b0, 1'b0);
      p = {e, f, a};
      step(lanes(0, 1, 1), p, d, 1'b0, 1'b0);
      p = {f, e, a};
      step(lanes(0, 1, 1), p, d, 1'b0, 1'b0);
      n_row++;
      idle(MC_REL_LAG + 1);
      walk(e);
      walk(f);
    end
    idle(MC_REL_LAG + 1);
    // a again at once: walk, job start, first pair, last pair with a completion
    walk(a);
    job(a);
    p = {a, a, a};
    d = '{2, 0, 0};
    step(lanes(1, 0, 0), p, d, 1'b1, 1'b0);
    d = '{-1, -1, 0};
    step(lanes(1, 1, 0), p, d, 1'b0, 1'b1);
    idle(MC_REL_LAG + 1);
    walk(b);
    walk(c);
    walk(z);
  endtask

  // Random legal traffic on a few packets: jobs of 1 to 4 pairs, completions on any live
  // packet with a copy left
  int pairs_left;
  task automatic random_phase(int n);
    pkt_t hot[HOT];
    for (int h = 0; h < HOT; h++) hot[h] = pkt_t'(100 + 7 * h);
    repeat (n) begin
      logic [NSRC-1:0] v;
      pkt_t [NSRC-1:0] p;
      int d[NSRC];
      logic f;
      logic l;
      logic tv;
      logic wv;
      pkt_t tp;
      pkt_t wp;
      v = '0;
      f = 1'b0;
      l = 1'b0;
      for (int s = 0; s < NSRC; s++) begin
        p[s] = hot[$urandom_range(HOT-1)];
        d[s] = -1;
      end
      if (last_rep >= 0) begin
        p[0] = pkt_t'(last_rep);
        l = (pairs_left == 1);
      end else begin
        f = 1'b1;
        pairs_left = $urandom_range(4, 1);
        l = (pairs_left == 1);
      end
      d[0] = $urandom_range(2) + int'(f) - int'(l);
      for (int s = 0; s < NSRC; s++) begin
        logic [NSRC-1:0] t;
        t = v;
        t[s] = $urandom_range(1);
        if (t[s] && legal(t, p, d, f, l)) v = t;
      end
      if (v[0]) pairs_left--;
      tp = hot[$urandom_range(HOT-1)];
      wp = hot[$urandom_range(HOT-1)];
      tv = (m_phase[tp] == IDLE) && ($urandom_range(3) == 0);
      for (int s = 1; s < NSRC; s++) if (v[s] && (p[s] == tp)) tv = 1'b0;
      wv = (m_phase[wp] == OUT) && ($urandom_range(2) == 0) && !(tv && (wp == tp));
      for (int l2 = 0; l2 < NSRC; l2++) begin
        for (int k = 0; k <= LAG_CPL; k++) if (exp_at(cycle + k, l2) == int'(wp)) wv = 1'b0;
      end
      step(v, p, d, f, v[0] && l, tv, tp, wv, wp);
    end
  endtask

  // Reset, the model cleared, the count tables cleared by the unit before updates
  task automatic restart();
    rst_n = 1'b0;
    valid = '0;
    tbl_valid = 1'b0;
    walk_valid = 1'b0;
    repeat (2) @(negedge clk);
    exp_pkt.delete();
    last_rep = -1;
    for (int i = 0; i < MC_PKTS; i++) begin
      m_cnt[i] = 0;
      m_phase[i] = IDLE;
      m_paired[i] = 1'b0;
    end
    rst_n = 1'b1;
    @(negedge clk);
    if (init_done) begin
      $error("tb_stf_mcr_rc: count tables ready right after reset");
      fails++;
    end
    while (!init_done) @(negedge clk);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    valid = '0;
    pkt = '0;
    delta = '0;
    cand = '0;
    first = 1'b0;
    rep_rel = '0;
    tbl_valid = 1'b0;
    tbl_pkt = '0;
    tbl_rel = '0;
    walk_valid = 1'b0;
    walk_pkt = '0;
    cycle = 0;
    fails = 0;
    repeat (2) @(negedge clk);
    restart();
    directed(8);
    directed(MC_PKTS - 8);
    random_phase(RANDOM_CYCLES);
    // Reset in mid replication (a job with pairs left), then the same cases again
    while (last_rep < 0) random_phase(1);
    restart();
    directed(8);
    random_phase(RANDOM_CYCLES / 4);
    idle(MC_REL_LAG + 2);
    $display(
        "tb_stf_mcr_rc: %0d releases checked, %0d three-lane zeros, %0d two-completion zeros, %0d back-to-back cases",
        n_rel, n_shared3, n_shared_cpl, n_back);
    if ((n_shared3 < 3) || (n_shared_cpl < 2) || (n_rel < 100) || (n_row < 3)) begin
      $error("tb_stf_mcr_rc: stimulus missed a case");
      fails++;
    end
    if (fails == 0) $display("TEST PASS tb_stf_mcr_rc");
    else $display("TEST FAIL tb_stf_mcr_rc: %0d mismatches", fails);
    $finish;
  end

endmodule
