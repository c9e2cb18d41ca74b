// Top-level test bench of stf_top: 425 MHz clock, interfaces, the block, and the test
// named by +TEST=<name> with +SEED=<n>. Tests named env_* run on a loopback in place of
// the block (environment self-check).

// verilator lint_off WIDTHEXPAND
module tb_top;
  import stf_pkg::*;
  import stf_dv_pkg::*;

  localparam int HALF_LOW_PS = 1177;  // 2.353 ns period
  localparam int HALF_HIGH_PS = 1176;
  localparam int LB_DEPTH = 16;
  localparam int LB_LATENCY = 12;

  logic clk;
  initial begin
    clk = 1'b0;
    forever begin
      #(HALF_LOW_PS * 1ps) clk = 1'b1;
      #(HALF_HIGH_PS * 1ps) clk = 1'b0;
    end
  end

  stf_sys_if sys (.clk(clk));
  stf_ig_if ig0 (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );
  stf_ig_if ig1 (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );
  stf_eg_if eg0 (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );
  stf_eg_if eg1 (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );
  stf_port_if ports (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );
  stf_apb_if apb (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );

  bit loopback;
  int unsigned lb_corrupt_sop;  // loopback: flip a bit in this frame's first beat (0: none)

  // ------------------------------------------------------------------ the block
  logic [NUM_PIPES-1:0] dut_ig_tready;
  logic [NUM_PIPES-1:0] dut_eg_tvalid;
  logic [NUM_PIPES-1:0][DATA_W-1:0] dut_eg_tdata;
  logic [NUM_PIPES-1:0][KEEP_W-1:0] dut_eg_tkeep;
  logic [NUM_PIPES-1:0] dut_eg_tlast;
  pport_t [NUM_PIPES-1:0] dut_eg_tdest;
  eg_tuser_t [NUM_PIPES-1:0] dut_eg_tuser;

  stf_top u_dut (
      .i_clk(clk),
      .i_rst_n(sys.rst_n),
      .i_ig_tvalid({ig1.tvalid, ig0.tvalid}),
      .o_ig_tready(dut_ig_tready),
      .i_ig_tdata({ig1.tdata, ig0.tdata}),
      .i_ig_tkeep({ig1.tkeep, ig0.tkeep}),
      .i_ig_tlast({ig1.tlast, ig0.tlast}),
      .i_ig_tuser({ig1.tuser, ig0.tuser}),
      .o_eg_tvalid(dut_eg_tvalid),
      .i_eg_tready({eg1.tready, eg0.tready}),
      .o_eg_tdata(dut_eg_tdata),
      .o_eg_tkeep(dut_eg_tkeep),
      .o_eg_tlast(dut_eg_tlast),
      .o_eg_tdest(dut_eg_tdest),
      .o_eg_tuser(dut_eg_tuser),
      .i_eg_credit(ports.eg_credit),
      .o_pfc_xoff(ports.pfc_xoff),
      .i_pfc_pause(ports.pfc_pause),
      .i_psel(apb.psel),
      .i_penable(apb.penable),
      .i_pwrite(apb.pwrite),
      .i_paddr(apb.paddr),
      .i_pwdata(apb.pwdata),
      .i_pstrb(apb.pstrb),
      .i_pprot(apb.pprot),
      .o_prdata(apb.prdata),
      .o_pready(apb.pready),
      .o_pslverr(apb.pslverr),
      .o_init_done(sys.init_done),
      .o_irq(sys.irq)
  );

  // ------------------------------------------------------------------ loopback
  // Environment self-check only: each ingress pipe's beats wait LB_LATENCY cycles in a
  // FIFO, then cross to the egress pipe of the frame's (first) bitmap port. An egress
  // pipe takes one FIFO head at a time and holds it until tready.
  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic last;
    port_t dest;
    eg_tuser_t user;
    longint unsigned taken;  // cycle it entered the loopback
  } lb_beat_t;

  lb_beat_t lb_fifo[NUM_PIPES][LB_DEPTH];
  int lb_rd[NUM_PIPES];
  int lb_wr[NUM_PIPES];
  int lb_count[NUM_PIPES];
  logic [NUM_PIPES-1:0] lb_in_frame;
  port_t lb_dest[NUM_PIPES];
  logic [NUM_PIPES-1:0] lb_ig_tready;
  int lb_sel[NUM_PIPES];  // FIFO feeding each egress pipe, -1: none
  int lb_rr[NUM_PIPES];
  int unsigned lb_sops;
  lb_beat_t lb_in[NUM_PIPES];
  logic [NUM_PIPES-1:0] lb_in_valid;
  logic [NUM_PIPES-1:0] lb_out_ready;
  lb_beat_t lb_head[NUM_PIPES];
  logic [NUM_PIPES-1:0] lb_eg_tvalid;

  function automatic port_t first_port(port_map_t bm);
    for (int i = 0; i < NUM_PORTS; i++) if (bm[i]) return port_t'(i);
    return '0;
  endfunction

  always_comb begin
    lb_in_valid = {ig1.tvalid, ig0.tvalid};
    lb_out_ready = {eg1.tready, eg0.tready};
    lb_in[0] = '{
        data: ig0.tdata,
        keep: ig0.tkeep,
        last: ig0.tlast,
        dest: lb_in_frame[0] ? lb_dest[0] : first_port(ig0.tuser.bitmap),
        user: '{err: 1'b0, ecn_ce: 1'b0, tc: ig0.tuser.tc, src: ig0.tuser.src},
        taken: sys.cycle
    };
    lb_in[1] = '{
        data: ig1.tdata,
        keep: ig1.tkeep,
        last: ig1.tlast,
        dest: lb_in_frame[1] ? lb_dest[1] : first_port(ig1.tuser.bitmap),
        user: '{err: 1'b0, ecn_ce: 1'b0, tc: ig1.tuser.tc, src: ig1.tuser.src},
        taken: sys.cycle
    };
    for (int e = 0; e < NUM_PIPES; e++) begin
      lb_eg_tvalid[e] = (lb_sel[e] >= 0);
      lb_head[e] = (lb_sel[e] >= 0) ? lb_fifo[lb_sel[e]][lb_rd[lb_sel[e]]] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!sys.rst_n) begin
      for (int p = 0; p < NUM_PIPES; p++) begin
        lb_rd[p] <= 0;
        lb_wr[p] <= 0;
        lb_count[p] <= 0;
        lb_in_frame[p] <= 1'b0;
        lb_ig_tready[p] <= 1'b0;
        lb_sel[p] <= -1;
        lb_rr[p] <= 0;
      end
      lb_sops <= 0;
    end else begin
      automatic int rd [NUM_PIPES];
      automatic int cnt[NUM_PIPES];
      automatic int sel[NUM_PIPES];
      for (int p = 0; p < NUM_PIPES; p++) begin
        rd[p]  = lb_rd[p];
        cnt[p] = lb_count[p];
      end
      // egress: pop what was taken
      for (int e = 0; e < NUM_PIPES; e++) begin
        sel[e] = lb_sel[e];
        if (lb_sel[e] >= 0 && lb_out_ready[e]) begin
          rd[lb_sel[e]] = (rd[lb_sel[e]] + 1) % LB_DEPTH;
          cnt[lb_sel[e]]--;
          sel[e] = -1;
        end
      end
      // egress: choose the next head for a free egress pipe (old entries only)
      for (int e = 0; e < NUM_PIPES; e++) begin
        if (sel[e] >= 0) continue;
        for (int k = 0; k < NUM_PIPES; k++) begin
          automatic int p = (lb_rr[e] + k) % NUM_PIPES;
          automatic lb_beat_t h = lb_fifo[p][rd[p]];
          if (cnt[p] > 0 && pipe_of(
                  int'(h.dest)
              ) == e && sys.cycle >= h.taken + LB_LATENCY && sel[1-e] != p) begin
            sel[e] = p;
            lb_rr[e] <= (p + 1) % NUM_PIPES;
            break;
          end
        end
      end
      // ingress: push
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (lb_in_valid[p] && lb_ig_tready[p]) begin
          automatic lb_beat_t b = lb_in[p];
          if (!lb_in_frame[p]) begin
            if (p == 0) lb_sops <= lb_sops + 1;
            if (p == 0 && lb_sops + 1 == lb_corrupt_sop) b.data[64] = !b.data[64];
          end
          lb_fifo[p][lb_wr[p]] <= b;
          lb_wr[p] <= (lb_wr[p] + 1) % LB_DEPTH;
          lb_in_frame[p] <= !lb_in[p].last;
          lb_dest[p] <= lb_in[p].dest;
          cnt[p]++;
        end
        lb_rd[p] <= rd[p];
        lb_count[p] <= cnt[p];
        lb_ig_tready[p] <= (cnt[p] < LB_DEPTH - 2);
        lb_sel[p] <= sel[p];
      end
    end
  end

  // ------------------------------------------------------------------ stream muxes
  assign ig0.tready = loopback ? lb_ig_tready[0] : dut_ig_tready[0];
  assign ig1.tready = loopback ? lb_ig_tready[1] : dut_ig_tready[1];
  assign eg0.tvalid = loopback ? lb_eg_tvalid[0] : dut_eg_tvalid[0];
  assign eg0.tdata  = loopback ? lb_head[0].data : dut_eg_tdata[0];
  assign eg0.tkeep  = loopback ? lb_head[0].keep : dut_eg_tkeep[0];
  assign eg0.tlast  = loopback ? lb_head[0].last : dut_eg_tlast[0];
  assign eg0.tdest  = loopback ? pport_t'(lb_head[0].dest % PORTS_PER_PIPE) : dut_eg_tdest[0];
  assign eg0.tuser  = loopback ? lb_head[0].user : dut_eg_tuser[0];
  assign eg1.tvalid = loopback ? lb_eg_tvalid[1] : dut_eg_tvalid[1];
  assign eg1.tdata  = loopback ? lb_head[1].data : dut_eg_tdata[1];
  assign eg1.tkeep  = loopback ? lb_head[1].keep : dut_eg_tkeep[1];
  assign eg1.tlast  = loopback ? lb_head[1].last : dut_eg_tlast[1];
  assign eg1.tdest  = loopback ? pport_t'(lb_head[1].dest % PORTS_PER_PIPE) : dut_eg_tdest[1];
  assign eg1.tuser  = loopback ? lb_head[1].user : dut_eg_tuser[1];

  // ------------------------------------------------------------------ test
  initial begin
    string test;
    int unsigned seed;
    stf_env env;
    stf_tests tests;
    sys.rst_n = 1'b0;
    ig0.tvalid = 1'b0;
    ig1.tvalid = 1'b0;
    eg0.tready = 1'b0;
    eg1.tready = 1'b0;
    ports.eg_credit = '0;
    ports.pfc_pause = '0;
    if (!$value$plusargs("TEST=%s", test)) test = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    loopback = (test.len() > 4 && test.substr(0, 3) == "env_");
    if ($test$plusargs("LOOPBACK") && !loopback) begin
      loopback = 1;
      stf_status::dev_run = 1;
    end
    lb_corrupt_sop = (test == "env_loopback_neg") ? 7 : 0;
    $display("tb_top: test %s seed %0d build PPP %0d NC %0d QPP %0d NB %0d%s", test, seed,
             PORTS_PER_PIPE, NUM_CELLS, QUEUES_PER_PORT, NUM_BANKS, loopback ? " (loopback)" : "");
    env   = new(sys, ig0, ig1, eg0, eg1, ports, apb);
    tests = new(env);
    env.start();
    tests.run(test);
  end
endmodule
// verilator lint_on WIDTHEXPAND
