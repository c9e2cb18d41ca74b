// Random legal stimulus for the stf_mcr_rc property harness under Verilator: a caller
// model in the manner of stf_mcr over a few busy packets, resets under traffic.

module tb_stf_mcr_rc_fv;
  import stf_pkg::*;

  localparam int NSRC = MC_REL_LANES;
  localparam int RESET_EVERY = 2500;
  localparam int BUSY = 6;  // packets in use, the symbolic one among them
  localparam int RC_MAX = (1 << MC_RC_W) - 1;

  typedef enum int {
    IDLE,
    LIVE,
    ZERO,
    OUT
  } phase_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  pkt_t sym;
  logic [NSRC-1:0] valid;
  pkt_t [NSRC-1:0] pkt;
  mc_rc_delta_t [NSRC-1:0] delta;
  logic [NSRC-1:0] cand;
  logic first;
  mc_rel_t rep_rel;
  logic tbl_valid;
  pkt_t tbl_pkt;
  mc_rel_t tbl_rel;
  logic walk_valid;
  pkt_t walk_pkt;
  logic [NSRC-1:0] rel_valid;
  logic [NSRC-1:0][PKT_W-1:0] rel_pkt;

  stf_mcr_rc_fv u_fv (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_sym       (sym),
      .i_valid     (valid),
      .i_pkt       (pkt),
      .i_delta     (delta),
      .i_cand      (cand),
      .i_first     (first),
      .i_rep_rel   (rep_rel),
      .i_tbl_valid (tbl_valid),
      .i_tbl_pkt   (tbl_pkt),
      .i_tbl_rel   (tbl_rel),
      .i_walk_valid(walk_valid),
      .i_walk_pkt  (walk_pkt),
      .o_rel_valid (rel_valid),
      .o_rel_pkt   (rel_pkt)
  );

  always #5 clk = ~clk;

  int cycles;

  int count[BUSY];
  phase_e phase[BUSY];
  mc_rel_t rel[BUSY];
  pkt_t busy[BUSY];
  int n_zero;
  int n_walk;
  int n_sym_rel;
  int n_shared;
  int rep_b;  // busy packet of the last replication update, -1 for none
  logic [BUSY-1:0] paired;  // had its first pair since its job start

  task automatic restart();
    sym = pkt_t'($urandom);
    busy[0] = sym;
    for (int b = 1; b < BUSY; b++) begin
      logic fresh;
      do begin
        busy[b] = pkt_t'($urandom);
        fresh = 1'b1;
        for (int j = 0; j < b; j++) if (busy[j] == busy[b]) fresh = 1'b0;
      end while (!fresh);
    end
    foreach (count[b]) count[b] = 0;
    foreach (phase[b]) phase[b] = IDLE;
    rep_b = -1;
    paired = '0;
  endtask

  // One cycle of updates on live packets: each lane accepted only if the count stays in
  // range; every lane on a packet that ends at zero carries cand (the caller contract).
  // Replication runs one job at a time from its first pair (a live packet at count zero)
  // to its last (cand), keeping the count above zero until then; completions only on a
  // packet whose first pair is in.
  int pairs_left;
  task automatic drive_updates();
    int sum[BUSY];
    int lanes[BUSY];
    int bi[NSRC];
    logic last;
    valid = '0;
    cand = '0;
    first = 1'b0;
    last = 1'b0;
    rep_rel = mc_rel_t'($urandom);
    foreach (lanes[b]) lanes[b] = 0;
    for (int s = 0; s < NSRC; s++) begin
      int b;
      int d;
      b = $urandom_range(BUSY - 1);
      d = -1;
      if (s == 0) begin
        if (rep_b >= 0) begin
          b = rep_b;
        end else begin
          b = -1;
          for (int j = 0; j < BUSY; j++) if (!paired[j] && (phase[j] == LIVE)) b = j;
          if (b < 0) b = 0;
          first = 1'b1;
          pairs_left = $urandom_range(3, 1);
        end
        last = (pairs_left == 1);
        d = int'($urandom_range(2)) + int'(first) - int'(last);
      end
      bi[s] = b;
      pkt[s] = busy[b];
      delta[s] = mc_rc_delta_t'(d);
      if ((phase[b] != LIVE) || ($urandom_range(9) < 4)) continue;
      if ((s == 0) && first && paired[b]) continue;  // first pair only at count zero
      // no copy before the first pair
      if ((s != 0) && (!paired[b] || (valid[0] && first && (bi[0] == b)))) continue;
      if (lanes[b] == 0) sum[b] = count[b];
      if ((sum[b] + d < 0) || (sum[b] + d > RC_MAX)) continue;
      // the open job keeps its extra reference until its last pair
      if ((b == rep_b || ((s == 0) && first)) && !((s == 0) && last) && !(valid[0] && bi[0] == b && last)
          && (sum[b] + d < 1)) continue;
      sum[b] = sum[b] + d;
      lanes[b]++;
      valid[s] = 1'b1;
      cand[s] = (s == 0) ? last : 1'($urandom_range(1));
      if (s == 0) begin
        rep_rel = rel[b];
        rep_b = last ? -1 : b;
        paired[b] = 1'b1;
        pairs_left--;
      end
    end
    if (!valid[0]) first = 1'($urandom);
    for (int s = 1; s < NSRC; s++) begin
      if (valid[s] && (sum[bi[s]] == 0)) cand[s] = 1'b1;
    end
    for (int s = 0; s < NSRC; s++) begin
      int b;
      b = bi[s];
      if (valid[s] && (lanes[b] != 0)) begin
        count[b] = sum[b];
        if (sum[b] == 0) begin
          phase[b] = ZERO;
          n_zero++;
          if (valid[0] && (bi[0] == b) && (lanes[b] > 1)) n_shared++;
        end
        lanes[b] = 0;
      end
    end
  endtask

  // Job start on an idle packet, while the table is not busy
  task automatic drive_job();
    int b;
    tbl_valid = 1'b0;
    tbl_pkt = pkt_t'($urandom);
    tbl_rel = mc_rel_t'($urandom);
    b = $urandom_range(BUSY - 1);
    if ((phase[b] == IDLE) && ($urandom_range(3) == 0)) begin
      tbl_valid = 1'b1;
      tbl_pkt = busy[b];
      tbl_rel.cells = ccnt_t'($urandom_range(MAX_FRAME_CELLS, 1));
      rel[b] = tbl_rel;
      phase[b] = LIVE;  // updates from the next cycle
      paired[b] = 1'b0;
    end
  endtask

  // The walker takes a packet released in an earlier cycle
  task automatic drive_walk();
    int b;
    walk_valid = 1'b0;
    walk_pkt = pkt_t'($urandom);
    b = $urandom_range(BUSY - 1);
    if ((phase[b] == OUT) && ($urandom_range(2) == 0)) begin
      walk_valid = 1'b1;
      walk_pkt = busy[b];
      phase[b] = IDLE;
    end
  endtask

  // Releases at the ports this cycle: the walker may take them from the next one
  task automatic see_releases();
    for (int s = 0; s < NSRC; s++) begin
      if (!rel_valid[s]) continue;
      if (pkt_t'(rel_pkt[s]) == sym) n_sym_rel++;
      for (int b = 0; b < BUSY; b++) if (busy[b] == pkt_t'(rel_pkt[s])) phase[b] = OUT;
    end
  endtask

  initial begin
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
    restart();
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 20000;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      if (cycle % RESET_EVERY < 2) begin
        rst_n = 1'b0;
        valid = '0;
        tbl_valid = 1'b0;
        walk_valid = 1'b0;
        restart();
      end else if (!u_fv.init_done) begin
        rst_n = 1'b1;
        valid = '0;
        tbl_valid = 1'b0;
        walk_valid = 1'b0;
      end else begin
        rst_n = 1'b1;
        // Each step sees the phases of earlier cycles only, as the harness does
        drive_updates();
        drive_job();
        drive_walk();
        see_releases();
        if (walk_valid) n_walk++;
      end
    end
    @(negedge clk);
    $display("tb_stf_mcr_rc_fv: %0d cycles, %0d zeros, %0d releases of the symbolic packet, %0d walks, %0d shared zeros",
             cycles, n_zero, n_sym_rel, n_walk, n_shared);
    if (n_sym_rel == 0 || n_shared == 0) $fatal(1, "tb_stf_mcr_rc_fv: stimulus missed a case");
    $finish;
  end

endmodule
