// Unit test of stf_cng_wred against a model written from the interface specification
// ("WRED and ECN"): verdicts from R < (U - MIN) x 2^SLOPE in wide integers, its own LFSR.

module tb_stf_cng_wred;
  import stf_pkg::*;

  localparam int CYCLES = 20000;
  localparam int HOT_QUEUES = 6;  // queues the random phase uses, so profiles get reused
  localparam int PROFILES = 8;
  localparam int TH_MAX = (1 << CNT_W) - 1;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = !clk;

  logic     [CNG_POINTS-1:0] valid;
  queue_t   [CNG_POINTS-1:0] queue;
  cnt_t     [CNG_POINTS-1:0] depth;
  logic     [CNG_POINTS-1:0] mark;
  logic     [CNG_POINTS-1:0] drop;
  csr_req_t                  csr_req;
  csr_rsp_t                  csr_rsp;

  stf_cng_wred u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (valid),
      .i_queue  (queue),
      .i_depth  (depth),
      .o_mark   (mark),
      .o_drop   (drop),
      .i_csr_req(csr_req),
      .o_csr_rsp(csr_rsp)
  );

  // Model state
  int unsigned m_min[PROFILES];
  int unsigned m_max[PROFILES];
  int unsigned m_ctl[PROFILES];  // {ECN_EN, WRED_EN, SLOPE[4]}
  int unsigned m_pidx[NUM_QUEUES];  // profile of each queue
  int unsigned m_lfsr[CNG_POINTS];

  int fails;
  int n_mark, n_drop, n_rand_hit, n_rand_miss, n_eval;

  function automatic int unsigned lfsr_next(int unsigned s);
    int unsigned fb = $countones(s & 32'hB400) & 1;  // taps 16, 14, 13, 11
    return ((s << 1) & 32'hFFFF) | fb;
  endfunction

  // Verdict of the specification's tables: 0 nothing, 1 mark, 2 drop
  function automatic int verdict(int unsigned qq, int unsigned u, int unsigned r,
                                 output bit in_rand, output bit rand_hit);
    longint unsigned span;
    bit hit;
    int unsigned q = m_pidx[qq];
    int unsigned slope = m_ctl[q] & 32'hF;
    bit wred_en = m_ctl[q][4];
    bit ecn_en = m_ctl[q][5];
    in_rand = 0;
    rand_hit = 0;
    if (u < m_min[q]) hit = 0;
    else if (u >= m_max[q]) hit = 1;
    else begin
      span = longint'(u - m_min[q]) * (longint'(1) << slope);
      hit = longint'(r) < span;
      in_rand = 1;
      rand_hit = hit;
    end
    // one exit, so the output arguments are always copied out
    return !hit ? 0 : ecn_en ? 1 : wred_en ? 2 : 0;
  endfunction

  function automatic void fail(string what);
    fails++;
    if (fails <= 20) $display("FAIL %s", what);
  endfunction

  // One register access in two cycles (setup, access), checked against the model
  task automatic csr(bit write, int unsigned addr, int unsigned wdata, bit [3:0] strb,
                     output int unsigned rdata, output bit hit);
    @(negedge clk);
    csr_req = '0;
    csr_req.setup = 1'b1;
    csr_req.write = write;
    csr_req.addr = 16'(addr);
    csr_req.wdata = wdata;
    csr_req.strb = strb;
    @(negedge clk);  // nothing else changes the registers here: sample at the phase's end
    hit   = csr_rsp.hit;
    rdata = csr_rsp.rdata;
    csr_req.setup = 1'b0;
    csr_req.wr = write;
    @(negedge clk);
    csr_req = '0;
  endtask

  function automatic int unsigned model_read(int unsigned addr, output bit hit);
    int unsigned q = (addr - 32'h5000) >> 4;
    hit = 1;
    if (addr >= 32'h00B0 && addr <= 32'h00BC) return m_lfsr[(addr-32'h00B0)>>2];
    if (addr >= 32'h5800 && addr < 32'h5800 + 4 * NUM_QUEUES) return m_pidx[(addr-32'h5800)>>2];
    if (addr >= 32'h5000 && addr <= 32'h5FFF && q < PROFILES) begin
      case (addr[3:2])
        0: return m_min[q];
        1: return m_max[q];
        2: return m_ctl[q];
        default: ;
      endcase
    end
    hit = 0;
    return 0;
  endfunction

  function automatic void model_write(int unsigned addr, int unsigned wdata, bit [3:0] strb);
    bit hit;
    int unsigned old = model_read(addr, hit);
    int unsigned v = 0;
    int unsigned q = (addr - 32'h5000) >> 4;
    if (!hit) return;
    for (int b = 0; b < 4; b++) v[8*b+:8] = strb[b] ? wdata[8*b+:8] : old[8*b+:8];
    if (addr < 32'h5000) begin
      v = v & 32'hFFFF;
      m_lfsr[(addr-32'h00B0)>>2] = (v == 0) ? 1 : v;
    end else if (addr >= 32'h5800) begin
      m_pidx[(addr-32'h5800)>>2] = v & (PROFILES - 1);
    end else begin
      case (addr[3:2])
        0: m_min[q] = v & TH_MAX;
        1: m_max[q] = v & TH_MAX;
        default: m_ctl[q] = v & 32'h3F;
      endcase
    end
  endfunction

  task automatic check_read(int unsigned addr);
    int unsigned got, want;
    bit hit, want_hit;
    csr(0, addr, 0, 4'h0, got, hit);
    want = model_read(addr, want_hit);
    if (hit != want_hit || got != want)
      fail($sformatf("read 0x%04h: hit %0d data 0x%0h, expected %0d 0x%0h", addr, hit, got,
                     want_hit, want));
  endtask

  task automatic do_write(int unsigned addr, int unsigned wdata, bit [3:0] strb = 4'hF);
    int unsigned rdata;
    bit hit;
    csr(1, addr, wdata, strb, rdata, hit);
    model_write(addr, wdata, strb);
  endtask

  // A random profile: spans from one cell to past the depths driven, some degenerate
  function automatic void random_profile(output int unsigned min_v,
                                         output int unsigned max_v, output int unsigned ctl);
    min_v = $urandom_range(0, 300);
    case ($urandom_range(0, 3))
      0: max_v = min_v;  // ECN_TH style: a step at MIN
      1: max_v = (min_v > 20) ? min_v - $urandom_range(1, 20) : 0;  // MAX below MIN
      default: max_v = min_v + $urandom_range(1, 400);
    endcase
    ctl = $urandom_range(0, 63);
  endfunction

  int unsigned hot[HOT_QUEUES];

  initial begin
    int seed;
    int unsigned rdata;
    bit hit;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_stf_cng_wred: seed %0d, %0d queues", seed, NUM_QUEUES);
    for (int p = 0; p < PROFILES; p++) begin
      m_min[p] = TH_MAX;
      m_max[p] = TH_MAX;
      m_ctl[p] = 0;
    end
    for (int q = 0; q < NUM_QUEUES; q++) m_pidx[q] = 0;
    for (int k = 0; k < CNG_POINTS; k++) m_lfsr[k] = 32'hACE1 + k;
    valid = '0;
    queue = '0;
    depth = '0;
    csr_req = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Reset values and the window's unmapped words
    for (int k = 0; k < CNG_POINTS; k++) check_read(32'h00B0 + 4 * k);
    check_read(32'h5000);
    check_read(32'h5004);
    check_read(32'h5008);
    check_read(32'h500C);
    check_read(32'h5000 + 16 * (PROFILES - 1) + 8);
    check_read(32'h5000 + 16 * PROFILES);
    check_read(32'h5800);
    check_read(32'h5800 + 4 * (NUM_QUEUES - 1));
    check_read(32'h5800 + 4 * NUM_QUEUES);
    check_read(32'h57FC);
    check_read(32'h00C0);
    check_read(32'h1000);

    // Seed writes: 0 loads 1; strobes merge with the state
    do_write(32'h00B0, 0);
    check_read(32'h00B0);
    do_write(32'h00B4, 32'h0000_1234, 4'b0001);
    check_read(32'h00B4);
    do_write(32'h5010, 32'hFFFF_FFFF);  // bits above the field are not stored
    check_read(32'h5010);
    do_write(32'h5018, 32'hFFFF_FFFF);
    check_read(32'h5018);
    do_write(32'h5800 + 4 * (NUM_QUEUES - 1), 32'hFFFF_FFFF);
    check_read(32'h5800 + 4 * (NUM_QUEUES - 1));
    do_write(32'h5804, 32'h0000_0105, 4'b0010);  // strobe off the field: nothing written
    check_read(32'h5804);

    for (int i = 0; i < HOT_QUEUES; i++) hot[i] = $urandom_range(0, NUM_QUEUES - 1);
    hot[0] = NUM_QUEUES - 1;
    for (int p = 0; p < PROFILES; p++) begin
      int unsigned a, b, c;
      random_profile(a, b, c);
      do_write(32'h5000 + 16 * p, a);
      do_write(32'h5004 + 16 * p, b);
      do_write(32'h5008 + 16 * p, c);
    end
    for (int i = 0; i < HOT_QUEUES; i++) do_write(32'h5800 + 4 * hot[i], $urandom_range(0, 7));

    // Random evaluations on all points, with register writes landing among them
    begin
      int csr_step = 0;  // 0 idle, 1 setup, 2 access
      int unsigned csr_addr, csr_data;
      bit [3:0] csr_strb;
      int exp_v[CNG_POINTS];
      bit exp_valid = 0;
      for (int n = 0; n < CYCLES; n++) begin
        @(negedge clk);
        // Check the verdicts of the previous cycle's evaluations
        if (exp_valid) begin
          for (int k = 0; k < CNG_POINTS; k++) begin
            if (mark[k] != (exp_v[k] == 1) || drop[k] != (exp_v[k] == 2))
              fail($sformatf("cycle %0d point %0d: mark %0d drop %0d, expected verdict %0d", n,
                             k, mark[k], drop[k], exp_v[k]));
            n_mark += (exp_v[k] == 1);
            n_drop += (exp_v[k] == 2);
          end
        end
        // Register access in flight
        csr_req = '0;
        if (csr_step == 1) begin
          csr_req.write = 1'b1;
          csr_req.wr = 1'b1;
          csr_req.addr = 16'(csr_addr);
          csr_req.wdata = csr_data;
          csr_req.strb = csr_strb;
          csr_step = 2;
        end else if ($urandom_range(0, 15) == 0) begin
          int unsigned q, pr, a, b, c;
          q  = hot[$urandom_range(0, HOT_QUEUES - 1)];
          pr = $urandom_range(0, PROFILES - 1);
          random_profile(a, b, c);
          csr_strb = 4'hF;
          case ($urandom_range(0, 4))
            0: begin
              csr_addr = 32'h00B0 + 4 * $urandom_range(0, CNG_POINTS - 1);
              csr_data = ($urandom_range(0, 7) == 0) ? 0 : $urandom_range(0, 65535);
            end
            1: begin
              csr_addr = 32'h5000 + 16 * pr;
              csr_data = a;
            end
            2: begin
              csr_addr = 32'h5004 + 16 * pr;
              csr_data = b;
            end
            3: begin
              csr_addr = 32'h5008 + 16 * pr;
              csr_data = c;
            end
            default: begin
              csr_addr = 32'h5800 + 4 * q;  // the queue moves to another profile
              csr_data = $urandom_range(0, 15);
            end
          endcase
          csr_req.setup = 1'b1;
          csr_req.write = 1'b1;
          csr_req.addr = 16'(csr_addr);
          csr_req.wdata = csr_data;
          csr_req.strb = csr_strb;
          csr_step = 1;
        end else begin
          csr_step = 0;
        end
        // Evaluations of this cycle, against the state before this cycle's edge
        for (int k = 0; k < CNG_POINTS; k++) begin
          int unsigned q, lo, u;
          bit in_rand, rand_hit;
          q = hot[$urandom_range(0, HOT_QUEUES - 1)];
          lo = (m_min[m_pidx[q]] < m_max[m_pidx[q]]) ? m_min[m_pidx[q]] : m_max[m_pidx[q]];
          u = lo + $urandom_range(0, 450);
          if ($urandom_range(0, 9) == 0) u = $urandom_range(0, TH_MAX);
          if (u > TH_MAX) u = TH_MAX;
          valid[k] = ($urandom_range(0, 3) != 0);
          queue[k] = queue_t'(q);
          depth[k] = cnt_t'(u);
          exp_v[k] = 0;
          if (valid[k]) begin
            exp_v[k] = verdict(q, u, m_lfsr[k], in_rand, rand_hit);
            n_eval++;
            n_rand_hit += in_rand && rand_hit;
            n_rand_miss += in_rand && !rand_hit;
          end
        end
        exp_valid = 1;
        // The edge: advances, then a write of the access phase (a seed write wins)
        for (int k = 0; k < CNG_POINTS; k++) if (valid[k]) m_lfsr[k] = lfsr_next(m_lfsr[k]);
        if (csr_step == 2) model_write(csr_addr, csr_data, csr_strb);
      end
      @(negedge clk);
      for (int k = 0; k < CNG_POINTS; k++) begin
        if (mark[k] != (exp_v[k] == 1) || drop[k] != (exp_v[k] == 2))
          fail($sformatf("last cycle point %0d: mark %0d drop %0d, expected %0d", k, mark[k],
                         drop[k], exp_v[k]));
      end
      valid   = '0;
      csr_req = '0;
    end
    for (int k = 0; k < CNG_POINTS; k++) check_read(32'h00B0 + 4 * k);
    for (int p = 0; p < PROFILES; p++) begin
      check_read(32'h5000 + 16 * p);
      check_read(32'h5004 + 16 * p);
      check_read(32'h5008 + 16 * p);
    end
    for (int i = 0; i < HOT_QUEUES; i++) check_read(32'h5800 + 4 * hot[i]);

    $display("evaluations %0d: marks %0d, drops %0d, between MIN and MAX hit %0d missed %0d",
             n_eval, n_mark, n_drop, n_rand_hit, n_rand_miss);
    if (n_mark == 0 || n_drop == 0 || n_rand_hit == 0 || n_rand_miss == 0)
      fail("random phase did not reach every kind of verdict");
    if (fails == 0) $display("TEST PASS tb_stf_cng_wred");
    else $display("TEST FAIL tb_stf_cng_wred: %0d failures", fails);
    $finish;
  end

endmodule
