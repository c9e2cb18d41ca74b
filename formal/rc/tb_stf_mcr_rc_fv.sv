// Random legal stimulus for the stf_mcr_rc property harness under Verilator: a caller
// model in the manner of stf_mcr over a few busy packets, resets under traffic.

module tb_stf_mcr_rc_fv;
  import stf_pkg::*;

  localparam int NSRC = 1 + NUM_PIPES;
  localparam int RESET_EVERY = 2500;
  localparam int BUSY = 6;  // packets in use, the symbolic one among them
  localparam int RC_MAX = (1 << MC_RC_W) - 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  pkt_t sym;
  logic [NSRC-1:0] valid;
  pkt_t [NSRC-1:0] pkt;
  mc_rc_delta_t [NSRC-1:0] delta;
  logic [NSRC-1:0] cand;
  logic walk_valid;
  pkt_t walk_pkt;

  stf_mcr_rc_fv #(
      .NSRC(NSRC)
  ) u_fv (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_sym       (sym),
      .i_valid     (valid),
      .i_pkt       (pkt),
      .i_delta     (delta),
      .i_cand      (cand),
      .i_walk_valid(walk_valid),
      .i_walk_pkt  (walk_pkt)
  );

  always #5 clk = ~clk;

  int cycles;

  int count[MC_PKTS];
  bit pend[MC_PKTS];
  pkt_t busy[BUSY];
  int n_zero;
  int n_walk;
  int n_sym_zero;
  int n_shared;

  task automatic restart();
    foreach (count[i]) count[i] = 0;
    foreach (pend[i]) pend[i] = 1'b0;
    sym = pkt_t'($urandom);
    busy[0] = sym;
    for (int b = 1; b < BUSY; b++) busy[b] = pkt_t'($urandom);
  endtask

  // One cycle of updates: each lane accepted only if the count stays in range; every
  // lane on a packet that ends at zero carries cand (the caller contract)
  task automatic drive_updates();
    int sum[MC_PKTS];
    int lanes[MC_PKTS];
    valid = '0;
    cand = '0;
    for (int s = 0; s < NSRC; s++) begin
      pkt_t p;
      int d;
      p = busy[$urandom_range(BUSY - 1)];
      pkt[s] = p;
      d = (s == 0) ? int'($urandom_range(3)) - 1 : -1;
      delta[s] = mc_rc_delta_t'(d);
      if (pend[p] || ($urandom_range(9) < 4)) continue;
      if (lanes[p] == 0) sum[p] = count[p];
      if ((sum[p] + d < 0) || (sum[p] + d > RC_MAX)) continue;
      sum[p] = sum[p] + d;
      lanes[p]++;
      valid[s] = 1'b1;
      cand[s] = 1'($urandom_range(1));
    end
    for (int s = 0; s < NSRC; s++) begin
      if (valid[s] && (sum[pkt[s]] == 0)) cand[s] = 1'b1;
    end
    for (int s = 0; s < NSRC; s++) begin
      if (valid[s] && (lanes[pkt[s]] != 0)) begin
        count[pkt[s]] = sum[pkt[s]];
        if (sum[pkt[s]] == 0) begin
          pend[pkt[s]] = 1'b1;
          n_zero++;
          if (pkt[s] == sym) n_sym_zero++;
        end
        if (lanes[pkt[s]] > 1) n_shared++;
        lanes[pkt[s]] = 0;
      end
    end
  endtask

  // The walker takes a packet reported in an earlier cycle
  task automatic drive_walk();
    int unsigned b;
    walk_valid = 1'b0;
    walk_pkt = pkt_t'($urandom);
    b = $urandom_range(BUSY - 1);
    if (pend[busy[b]] && ($urandom_range(2) == 0)) begin
      walk_valid = 1'b1;
      walk_pkt = busy[b];
    end
  endtask

  initial begin
    valid = '0;
    pkt = '0;
    delta = '0;
    cand = '0;
    walk_valid = 1'b0;
    walk_pkt = '0;
    restart();
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 20000;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      if (cycle % RESET_EVERY < 2) begin
        rst_n = 1'b0;
        valid = '0;
        walk_valid = 1'b0;
        restart();
      end else begin
        rst_n = 1'b1;
        drive_walk();
        drive_updates();  // pending packets, the walked one too, get no update
        if (walk_valid) pend[walk_pkt] = 1'b0;
      end
    end
    @(negedge clk);
    $display("tb_stf_mcr_rc_fv: %0d cycles, %0d zeros (%0d of the symbolic packet), %0d walks, %0d shared updates",
             cycles, n_zero, n_sym_zero, n_walk, n_shared);
    if (n_sym_zero == 0 || n_shared == 0) $fatal(1, "tb_stf_mcr_rc_fv: stimulus missed a case");
    $finish;
  end

  always @(posedge clk) if (rst_n && walk_valid) n_walk <= n_walk + 1;

endmodule
