// Unit test of stf_sch_shp, both pipes: a cycle model of the buckets written from the
// interface specification ("Shapers"), and rate, burst and window-bound checks from b/s.

module tb_stf_sch_shp;
  import stf_pkg::*;

  localparam int PPP = PORTS_PER_PIPE;
  localparam int QPP = QUEUES_PER_PORT;
  localparam int QA = QPP + 2;
  localparam int NB = PPP * (QPP + 3);  // buckets per pipe (specification table)
  localparam int NQB = PPP * QA;
  localparam int K = 1 << $clog2(NB);  // refresh period
  localparam real CLOCK_HZ = 425.0e6;
  localparam longint ONE = 64'd1 << 19;  // a byte in token units
  localparam int UNLIMITED = 0;
  localparam int RATE_MASK = 'h3F_FFFF;
  localparam int BURST_MASK = 'h3_FFFF;
  localparam int OVH_MASK = 'hFF;
  localparam int HOLD = 4;  // a port's dequeues are at least 4 cycles apart, as from stf_sch
  localparam int CHECKPOINT = 256;  // window bound: checkpoint spacing, cycles
  localparam int MAX_WIN_LOG = 11;  // windows up to 256 x 2^11 cycles

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = !clk;

  logic     [NUM_PIPES-1:0]                     deq_valid;
  pport_t   [NUM_PIPES-1:0]                     deq_port;
  logic     [NUM_PIPES-1:0][QSEL_W-1:0]         deq_sel;
  len_t     [NUM_PIPES-1:0]                     deq_len;
  logic     [NUM_PIPES-1:0][   PPP-1:0][QA-1:0] conform;
  csr_req_t                                     csr_req;
  csr_rsp_t [NUM_PIPES-1:0]                     csr_rsp;
  shp_tok_t [NUM_PIPES-1:0][    NB-1:0]         dut_tok;

  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_dut
    stf_sch_shp #(
        .PIPE(p)
    ) u_dut (
        .i_clk      (clk),
        .i_rst_n    (rst_n),
        .i_deq_valid(deq_valid[p]),
        .i_deq_port (deq_port[p]),
        .i_deq_sel  (deq_sel[p]),
        .i_deq_len  (deq_len[p]),
        .o_conform  (conform[p]),
        .i_csr_req  (csr_req),
        .o_csr_rsp  (csr_rsp[p])
    );
    assign dut_tok[p] = u_dut.tok_v;  // full-precision token levels for the model compare
  end

  // ---------------------------------------------------------------------------
  // Model state (specification), stimulus state
  // ---------------------------------------------------------------------------
  longint tok_m[NUM_PIPES][NB];
  int rate_m[NUM_PIPES][NB];
  int burst_m[NUM_PIPES][NB];
  int rate_prev[NUM_PIPES][NB];  // registers as they stood in the previous cycle
  int burst_prev[NUM_PIPES][NB];
  int ovh_m;

  typedef struct {
    bit valid;
    int port;
    int sel;
    int len;
  } deq_rec_t;

  typedef struct {
    bit valid;
    int qb;
    int pb;
    bit q_lim;
    bit p_lim;
    int amt;
  } charge_rec_t;

  deq_rec_t deq_prev[NUM_PIPES];  // dequeue of the previous cycle
  charge_rec_t chg_pend[NUM_PIPES];  // judged last cycle, written at the end of this one

  longint cycle;  // 0 at the first cycle with reset high
  bit backlog[NUM_PIPES][PPP][QA];
  int len_mode[NUM_PIPES][PPP][QA];  // 0: 64 … 9,216 random, 1: 64, 2: 9,216, 3: 64 … 1,518
  longint last_deq[NUM_PIPES][PPP];
  int rr_port[NUM_PIPES];
  longint charged[NUM_PIPES][NB];  // bytes charged to limited buckets, cumulative
  longint deq_count[NUM_PIPES][NB];

  // Window bound bookkeeping: cumulative charges at checkpoints
  bit measuring;
  bit lower_ok[NUM_PIPES][NB];  // bucket is its queue's only limit: the lower bound applies
  longint hist[NUM_PIPES][NB][$];
  longint windows_checked;

  // Charges that meet the refill of their bucket, and those of them at the cap
  longint merges;
  longint merges_at_cap;

  // A dequeue placed so that its charge meets the refill of bucket force_bkt
  bit force_valid;
  int force_pipe;
  int force_port;
  int force_sel;
  int force_bkt;

  // ---------------------------------------------------------------------------
  // Register access: setup cycle, access cycle, then idle or the next setup
  // ---------------------------------------------------------------------------
  typedef struct {
    bit write;
    int addr;
    int wdata;
    logic [3:0] strb;
  } csr_op_t;

  typedef struct {
    bit hit;
    int rdata;
    int expect_rdata;
    bit expect_hit;
  } csr_res_t;

  csr_op_t csr_ops[$];
  csr_res_t csr_results[$];
  int csr_state;
  csr_op_t csr_cur;

  function automatic int pick_strb(input int old, input int wdata, input logic [3:0] strb);
    int merged;
    for (int i = 0; i < 4; i++) begin
      merged[8*i+:8] = strb[i] ? wdata[8*i+:8] : old[8*i+:8];
    end
    return merged;
  endfunction

  // Address decode from the register map: pipe and bucket, register 0 rate, 1 burst,
  // 2 tokens
  function automatic void decode(input int addr, output bit valid, output int pipe, output int bkt,
                                 output int regsel, output bit ovh);
    int q;
    int g;
    int port;
    int k;
    valid = 0;
    pipe = 0;
    bkt = 0;
    regsel = (addr / 4) % 4;
    ovh = (addr == 'h4F00);
    if (addr >= 'h4000 && addr < 'h4C00 && regsel < 3) begin
      q = (addr - 'h4000) / 16;
      if (q < NUM_QUEUES) begin
        if (q < NUM_UC_QUEUES) begin
          port = q / QPP;
          k = q % QPP;
        end else begin
          port = (q - NUM_UC_QUEUES) / 2;
          k = QPP + (q - NUM_UC_QUEUES) % 2;
        end
        valid = 1;
        pipe  = port / PPP;
        bkt   = (port % PPP) * QA + k;
      end
    end else if (addr >= 'h4C00 && addr < 'h4D00 && regsel < 3) begin
      g = (addr - 'h4C00) / 16;
      if (g < NUM_PORTS) begin
        valid = 1;
        pipe  = g / PPP;
        bkt   = NQB + g % PPP;
      end
    end
  endfunction

  function automatic int model_read(input int addr, output bit hit);
    bit valid;
    bit ovh;
    int pipe;
    int bkt;
    int regsel;
    decode(addr, valid, pipe, bkt, regsel, ovh);
    hit = valid || ovh;
    if (ovh) return ovh_m;
    if (!valid) return 0;
    case (regsel)
      0: return rate_m[pipe][bkt];
      1: return burst_m[pipe][bkt];
      default: return int'(tok_m[pipe][bkt] >>> 19);  // floor
    endcase
  endfunction

  function automatic void model_write(input csr_op_t op);
    bit valid;
    bit ovh;
    int pipe;
    int bkt;
    int regsel;
    decode(op.addr, valid, pipe, bkt, regsel, ovh);
    if (ovh) ovh_m = pick_strb(ovh_m, op.wdata, op.strb) & OVH_MASK;
    if (valid && regsel == 0)
      rate_m[pipe][bkt] = pick_strb(rate_m[pipe][bkt], op.wdata, op.strb) & RATE_MASK;
    if (valid && regsel == 1)
      burst_m[pipe][bkt] = pick_strb(burst_m[pipe][bkt], op.wdata, op.strb) & BURST_MASK;
  endfunction

  function automatic int frame_len(input int mode);
    case (mode)
      1: return 64;
      2: return MAX_FRAME_BYTES;
      3: return $urandom_range(1518, 64);
      default: return $urandom_range(MAX_FRAME_BYTES, 64);
    endcase
  endfunction

  function automatic bit model_conform(input int pipe, input int b);
    return rate_m[pipe][b] == UNLIMITED || tok_m[pipe][b] >= 0;
  endfunction

  // ---------------------------------------------------------------------------
  // The cycle: compare, model update in the specification's order, stimulus for the next
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      deq_valid <= '0;
      deq_port <= '0;
      deq_sel <= '0;
      deq_len <= '0;
      csr_req <= '0;
      csr_state = 0;
    end else begin
      // 1. The block's state in this cycle against the model
      for (int p = 0; p < NUM_PIPES; p++) begin
        for (int b = 0; b < NB; b++) begin
          if (dut_tok[p][b] != shp_tok_t'(tok_m[p][b])) begin
            $fatal(1, "cycle %0d pipe %0d bucket %0d: tokens %0d (2^-19 B), model %0d", cycle, p,
                   b, longint'(signed'(dut_tok[p][b])), tok_m[p][b]);
          end
        end
        for (int i = 0; i < PPP; i++) begin
          for (int k = 0; k < QA; k++) begin
            if (conform[p][i][k] !== (model_conform(
                    p, i * QA + k
                ) && model_conform(
                    p, NQB + i
                ))) begin
              $fatal(1, "cycle %0d pipe %0d port %0d queue %0d: conform %0b, model %0b", cycle, p,
                     i, k, conform[p][i][k], !conform[p][i][k]);
            end
          end
        end
      end
      if (csr_req.setup) begin
        csr_res_t res;
        if (csr_rsp[0].hit && csr_rsp[1].hit)
          $fatal(1, "address 0x%04h: both pipes answer", csr_req.addr);
        res.hit = csr_rsp[0].hit || csr_rsp[1].hit;
        res.rdata = csr_rsp[0].rdata | csr_rsp[1].rdata;
        res.expect_rdata = model_read(csr_cur.addr, res.expect_hit);
        if (res.expect_hit) begin
          bit valid;
          bit ovh;
          int pipe;
          int bkt;
          int regsel;
          decode(csr_cur.addr, valid, pipe, bkt, regsel, ovh);
          if (!csr_rsp[ovh?0 : pipe].hit)
            $fatal(1, "address 0x%04h: owner pipe does not answer", csr_cur.addr);
        end
        if (res.hit != res.expect_hit) begin
          $fatal(1, "address 0x%04h: hit %0b, expected %0b", csr_cur.addr, res.hit, res.expect_hit);
        end
        if (!csr_cur.write && res.rdata != res.expect_rdata) begin
          $fatal(1, "read 0x%04h: 0x%08h, expected 0x%08h", csr_cur.addr, res.rdata,
                 res.expect_rdata);
        end
        csr_results.push_back(res);
      end

      for (int p = 0; p < NUM_PIPES; p++) begin
        // 2. Refill written at the end of this cycle: bucket (cycle - 1) mod K, with the
        //    registers of the previous cycle
        if (cycle >= 1 && ((cycle - 1) % K) < NB) begin
          int b;
          longint cap;
          b   = int'((cycle - 1) % K);
          cap = longint'(burst_prev[p][b]) * ONE;
          if (chg_pend[p].valid && ((chg_pend[p].q_lim && chg_pend[p].qb == b) ||
                                    (chg_pend[p].p_lim && chg_pend[p].pb == b))) begin
            merges++;
            if (tok_m[p][b] + longint'(K) * rate_prev[p][b] > cap) merges_at_cap++;
          end
          if (rate_prev[p][b] == UNLIMITED) tok_m[p][b] = cap;
          else begin
            tok_m[p][b] = tok_m[p][b] + longint'(K) * rate_prev[p][b];
            if (tok_m[p][b] > cap) tok_m[p][b] = cap;
          end
        end
        // 3. Charge of the dequeue two cycles back, after the refill
        if (chg_pend[p].valid) begin
          if (chg_pend[p].q_lim) begin
            tok_m[p][chg_pend[p].qb] -= longint'(chg_pend[p].amt) * ONE;
            charged[p][chg_pend[p].qb] += chg_pend[p].amt;
          end
          if (chg_pend[p].p_lim) begin
            tok_m[p][chg_pend[p].pb] -= longint'(chg_pend[p].amt) * ONE;
            charged[p][chg_pend[p].pb] += chg_pend[p].amt;
          end
        end
        // 4. Judge last cycle's dequeue with this cycle's registers
        chg_pend[p].valid = deq_prev[p].valid;
        chg_pend[p].qb = deq_prev[p].port * QA + deq_prev[p].sel;
        chg_pend[p].pb = NQB + deq_prev[p].port;
        chg_pend[p].q_lim = rate_m[p][chg_pend[p].qb] != UNLIMITED;
        chg_pend[p].p_lim = rate_m[p][chg_pend[p].pb] != UNLIMITED;
        chg_pend[p].amt = deq_prev[p].len + ovh_m;
        // 5. This cycle's dequeue
        deq_prev[p].valid = deq_valid[p];
        deq_prev[p].port = int'(deq_port[p]);
        deq_prev[p].sel = int'(deq_sel[p]);
        deq_prev[p].len = int'(deq_len[p]);
        if (deq_valid[p]) begin
          deq_count[p][int'(deq_port[p])*QA+int'(deq_sel[p])]++;
          deq_count[p][NQB+int'(deq_port[p])]++;
        end
      end
      // 6. Register writes of this cycle's access phase
      rate_prev  = rate_m;
      burst_prev = burst_m;
      if (csr_state == 2 && csr_cur.write) model_write(csr_cur);

      // Window bound at each checkpoint
      if (measuring && (cycle % CHECKPOINT) == 0) begin
        for (int p = 0; p < NUM_PIPES; p++) begin
          for (int b = 0; b < NB; b++) begin
            if (rate_m[p][b] == UNLIMITED) continue;
            hist[p][b].push_back(charged[p][b]);
            for (int j = 0; j <= MAX_WIN_LOG; j++) begin
              int  span;
              real n;
              real rb;
              real slack;
              real got;
              span = 1 << j;
              if (hist[p][b].size() <= span) break;
              n = real'(span * CHECKPOINT);
              rb = real'(rate_m[p][b]) / real'(ONE);
              got = real'(charged[p][b] - hist[p][b][hist[p][b].size()-1-span]);
              slack = real'(burst_m[p][b]) + real'(MAX_FRAME_BYTES + ovh_m);
              if (got > rb * (n + K) + slack) begin
                $fatal(1, "pipe %0d bucket %0d: %0.0f bytes in %0.0f cycles, bound %0.1f", p, b,
                       got, n, rb * (n + K) + slack);
              end
              if (lower_ok[p][b] && got < rb * (n - K) - slack) begin
                $fatal(1, "pipe %0d bucket %0d: %0.0f bytes in %0.0f cycles, lower bound %0.1f", p,
                       b, got, n, rb * (n - K) - slack);
              end
              windows_checked++;
            end
          end
        end
      end

      // Register access state; half the transfers follow the last access phase at once
      // (setup phases two cycles apart, as stf_csr can issue them)
      if (csr_state == 2 && csr_ops.size() > 0 && $urandom_range(0, 1) == 1) csr_state = 0;
      unique case (csr_state)
        0: begin
          if (csr_ops.size() > 0) begin
            csr_cur = csr_ops.pop_front();
            csr_req <= '{
                setup: 1'b1,
                write: csr_cur.write,
                wr: 1'b0,
                addr: 16'(csr_cur.addr),
                wdata: csr_cur.wdata,
                strb: csr_cur.strb
            };
            csr_state = 1;
          end else begin
            csr_req <= '0;
          end
        end
        1: begin
          csr_req.setup <= 1'b0;
          csr_req.wr <= csr_cur.write;
          csr_state = 2;
        end
        default: begin
          csr_req <= '0;
          csr_state = 0;
        end
      endcase

      // Stimulus for the next cycle: as stf_sch, a choice on this cycle's conform bits
      for (int p = 0; p < NUM_PIPES; p++) begin
        int port;
        int cand  [$];
        bit found;
        found = 0;
        if (force_valid && force_pipe == p) begin
          // Charge written at the end of d + 2 = refill cycle b + 1 (mod K)
          if (((cycle + 1) % K) == ((force_bkt - 1 + K) % K) &&
              cycle + 1 - last_deq[p][force_port] >= HOLD && conform[p][force_port][force_sel]) begin
            deq_valid[p] <= 1'b1;
            deq_port[p]  <= pport_t'(force_port);
            deq_sel[p]   <= QSEL_W'(force_sel);
            deq_len[p]   <= len_t'(frame_len(0));
            last_deq[p][force_port] = cycle + 1;
            force_valid = 0;
          end
          found = 1;  // nothing else on this pipe meanwhile
        end
        for (int n = 0; n < PPP && !found; n++) begin
          port = (rr_port[p] + n) % PPP;
          if (cycle + 1 - last_deq[p][port] < HOLD) continue;
          cand.delete();
          for (int k = 0; k < QA; k++) begin
            if (backlog[p][port][k] && conform[p][port][k]) cand.push_back(k);
          end
          if (cand.size() > 0) begin
            int k;
            k = cand[$urandom_range(cand.size()-1)];
            found = 1;
            deq_valid[p] <= 1'b1;
            deq_port[p]  <= pport_t'(port);
            deq_sel[p]   <= QSEL_W'(k);
            deq_len[p]   <= len_t'(frame_len(len_mode[p][port][k]));
            last_deq[p][port] = cycle + 1;
            rr_port[p] = (port + 1) % PPP;
          end
        end
        if (!found) begin
          deq_valid[p] <= 1'b0;
          deq_len[p]   <= len_t'($urandom());  // not looked at without valid
          deq_port[p]  <= pport_t'($urandom());
          deq_sel[p]   <= QSEL_W'($urandom_range(QA - 1));
        end
      end
      cycle <= cycle + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  task automatic wait_csr_idle();
    while (csr_ops.size() > 0 || csr_state != 0) @(negedge clk);
    csr_results.delete();
  endtask

  task automatic csr_write(input int addr, input int wdata, input logic [3:0] strb = 4'hF);
    csr_ops.push_back('{write: 1'b1, addr: addr, wdata: wdata, strb: strb});
  endtask

  task automatic csr_read(input int addr);
    csr_ops.push_back('{write: 1'b0, addr: addr, wdata: 0, strb: 4'h0});
  endtask

  function automatic int queue_index(input int pipe, input int port, input int k);
    int g;
    g = pipe * PPP + port;
    return (k < QPP) ? g * QPP + k : NUM_UC_QUEUES + g * 2 + (k - QPP);
  endfunction

  function automatic int bucket_addr(input int pipe, input int b);
    if (b < NQB) return 'h4000 + 16 * queue_index(pipe, b / QA, b % QA);
    return 'h4C00 + 16 * (pipe * PPP + b - NQB);
  endfunction

  // Rate register from b/s, computed here from the clock: round(bps / 8 / f x 2^19)
  function automatic int rate_of_bps(input real bps);
    return int'(bps / 8.0 / CLOCK_HZ * real'(ONE) + 0.5);
  endfunction

  // Reset values, ownership, unmapped addresses, field masks and strobes
  task automatic phase_registers();
    for (int p = 0; p < NUM_PIPES; p++) begin
      for (int b = 0; b < NB; b++) begin
        for (int r = 0; r < 3; r++) csr_read(bucket_addr(p, b) + 4 * r);
        csr_read(bucket_addr(p, b) + 12);  // unmapped slot of the bucket
      end
    end
    csr_read('h4F00);
    csr_read('h4F04);
    csr_read('h4000 + 16 * NUM_QUEUES);  // first queue index beyond the build
    csr_read('h4C00 + 16 * NUM_PORTS);
    csr_read('h4B00);
    csr_read('h4E00);
    wait_csr_idle();
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (rate_m[p][0] != UNLIMITED || burst_m[p][0] != 16384 || tok_m[p][0] != 16384 * ONE) begin
        $fatal(1, "model reset values wrong");
      end
    end
    // Masks and strobes on one queue and one port of each pipe; TOKENS is read-only
    for (int p = 0; p < NUM_PIPES; p++) begin
      int qa;
      int pa;
      qa = bucket_addr(p, $urandom_range(NQB - 1));
      pa = bucket_addr(p, NQB + $urandom_range(PPP - 1));
      csr_write(qa, 'hFFFF_FFFF);
      csr_read(qa);
      csr_write(qa, 'h1234_5678, 4'b0010);
      csr_read(qa);
      csr_write(qa + 4, 'hFFFF_FFFF);
      csr_read(qa + 4);
      csr_write(qa + 4, 'h0000_0100, 4'b0011);
      csr_read(qa + 4);
      csr_write(qa + 8, 'h0000_0000);
      csr_read(qa + 8);
      csr_write(pa, 'h00AB_CDEF, 4'b0101);
      csr_read(pa);
      csr_write(pa, UNLIMITED);
      csr_write(qa, UNLIMITED);
      csr_write(qa + 4, 16384);
    end
    csr_write('h4F00, 'hFFFF_FF33, 4'b0001);
    csr_read('h4F00);
    csr_write('h4F00, 20);
    wait_csr_idle();
    if (ovh_m != 20) $fatal(1, "overhead not restored");
  endtask

  // Everything unlimited: nothing is charged and every queue conforms
  task automatic phase_unlimited(input int cycles);
    for (int p = 0; p < NUM_PIPES; p++) begin
      for (int i = 0; i < PPP; i++) begin
        for (int k = 0; k < QA; k++) begin
          backlog[p][i][k]  = 1;
          len_mode[p][i][k] = $urandom_range(3);
        end
      end
    end
    repeat (cycles) @(negedge clk);
    for (int p = 0; p < NUM_PIPES; p++) begin
      for (int b = 0; b < NB; b++) begin
        if (charged[p][b] != 0 || tok_m[p][b] != 16384 * ONE) $fatal(1, "unlimited bucket charged");
        if (deq_count[p][b] == 0)
          $fatal(1, "pipe %0d bucket %0d: no dequeue while unlimited", p, b);
      end
    end
  endtask

  // Shaped rates from 10 Mb/s to 25 Gb/s; ports limited on half of each pipe
  real bps_of[NUM_PIPES][NB];
  longint snap_charged[NUM_PIPES][NB];
  longint snap_tok[NUM_PIPES][NB];
  longint snap_cycle;

  real worst_err;  // credited refill against the b/s asked, buckets at 100 Mb/s and above

  task automatic phase_rates(input int cycles);
    real fixed_bps[7] = '{10.0e6, 100.0e6, 1.0e9, 2.5e9, 10.0e9, 25.0e9, 100.0e6};
    for (int p = 0; p < NUM_PIPES; p++) begin
      for (int i = 0; i < PPP; i++) begin
        bit port_limited;
        port_limited = (i >= PPP / 2);
        for (int k = 0; k < QA; k++) begin
          int b;
          int burst;
          b = i * QA + k;
          len_mode[p][i][k] = $urandom_range(3);
          backlog[p][i][k] = 1;
          if (!port_limited) begin
            // Queue buckets are the limit
            if (k < 7) bps_of[p][b] = fixed_bps[(k+i)%7];
            else bps_of[p][b] = 10.0e6 * (2.0 ** ($urandom_range(1000) / 1000.0 * 11.3));
            burst = $urandom_range(131072, MAX_FRAME_BYTES + 255 + 1025);
            if (k == 0 && i == 0) begin
              burst = 1000;  // frames longer than the burst still leave at the rate
              len_mode[p][i][k] = 2;
              bps_of[p][b] = 1.0e9;
            end
            if (k == 1 && i == 1) burst = 131072;
            if (k == 2 && i == 1) burst = BURST_MASK;
            lower_ok[p][b] = 1;
          end else begin
            // The port bucket is the limit; some queues unlimited, some at high rates
            bps_of[p][b] = (k % 2 == 0) ? 0.0 : 20.0e9;
            burst = $urandom_range(BURST_MASK);
            lower_ok[p][b] = 0;
          end
          if (bps_of[p][b] >= 5.0e9) len_mode[p][i][k] = 2 * $urandom_range(1);  // few dequeues
          csr_write(bucket_addr(p, b), bps_of[p][b] == 0.0 ? UNLIMITED : rate_of_bps(bps_of[p][b]));
          csr_write(bucket_addr(p, b) + 4, burst);
        end
        bps_of[p][NQB+i]   = port_limited ? ((i % 2 == 0) ? 1.0e9 : 5.0e9) : 0.0;
        lower_ok[p][NQB+i] = port_limited;
        csr_write(bucket_addr(p, NQB + i), port_limited ? rate_of_bps(bps_of[p][NQB+i]
                  ) : UNLIMITED);
        csr_write(bucket_addr(p, NQB + i) + 4, $urandom_range(65536, 20000));
      end
    end
    wait_csr_idle();
    // Let every bucket settle from its reset level, then measure
    repeat (4 * K + 20000) @(negedge clk);
    for (int p = 0; p < NUM_PIPES; p++) begin
      for (int b = 0; b < NB; b++) begin
        hist[p][b].delete();
        snap_charged[p][b] = charged[p][b];
        snap_tok[p][b] = dut_tok[p][b];
      end
    end
    snap_cycle = cycle;
    measuring  = 1;
    repeat (cycles) @(negedge clk);
    measuring = 0;
    // Refill credited in the window against the rate asked for in b/s
    for (int p = 0; p < NUM_PIPES; p++) begin
      for (int b = 0; b < NB; b++) begin
        real n;
        real credited;
        real want;
        real rb;
        if (bps_of[p][b] == 0.0) continue;
        n = real'(cycle - snap_cycle);
        credited = real'(charged[p][b] - snap_charged[p][b]) +
            (real'(longint'(dut_tok[p][b])) - real'(snap_tok[p][b])) / real'(ONE);
        want = bps_of[p][b] / 8.0 / CLOCK_HZ * n;
        rb = real'(rate_m[p][b]) / real'(ONE);
        if (lower_ok[p][b] && (credited - want > 0.001 * want + K * rb + 1.0 ||
                                         want - credited > 0.001 * want + K * rb + 1.0)) begin
          $fatal(1, "pipe %0d bucket %0d at %0.0f b/s: %0.1f bytes credited, %0.1f expected", p, b,
                 bps_of[p][b], credited, want);
        end
        if (lower_ok[p][b] && deq_count[p][b] == 0)
          $fatal(1, "pipe %0d bucket %0d: no dequeue", p, b);
        if (lower_ok[p][b] && bps_of[p][b] >= 100.0e6) begin
          real err;
          err = (credited - want) / want;
          if (err < 0.0) err = -err;
          if (err > worst_err) worst_err = err;
        end
        if (b == 0 && p == 0) begin
          $display(
              "tb_stf_sch_shp: queue 0 (burst 1,000, 9,216 B frames) %0.0f b/s asked, %0.0f b/s credited",
              bps_of[p][b], credited * 8.0 * CLOCK_HZ / n);
        end
      end
    end
  endtask

  // A queue idle long enough fills to BURST exactly, then sends at least BURST at once
  task automatic phase_burst();
    int pipe;
    int port;
    int k;
    int b;
    int burst;
    real rb;
    longint start_charged;
    longint start_cycle;
    int wait_cycles;
    pipe = $urandom_range(NUM_PIPES - 1);
    port = 0;
    k = 3;
    b = port * QA + k;
    burst = $urandom_range(BURST_MASK, 131072);
    // 10 Gb/s, 64-byte frames: the burst drains faster than the refill
    csr_write(bucket_addr(pipe, b), rate_of_bps(10.0e9));
    csr_write(bucket_addr(pipe, b) + 4, burst);
    len_mode[pipe][port][k] = 1;
    backlog[pipe][port][k]  = 0;
    wait_csr_idle();
    rb = 10.0e9 / 8.0 / CLOCK_HZ;
    wait_cycles = int'((burst + MAX_FRAME_BYTES + 300) / rb) + 2 * K;
    repeat (wait_cycles) @(negedge clk);
    csr_read(bucket_addr(pipe, b) + 8);
    wait_csr_idle();
    if (tok_m[pipe][b] != longint'(burst) * ONE)
      $fatal(1, "idle bucket at %0d, not its burst", tok_m[pipe][b] / ONE);
    // Only this queue on the port: nothing else takes the port's dequeues
    for (int j = 0; j < QA; j++) if (j != k) backlog[pipe][port][j] = 0;
    repeat (10) @(negedge clk);
    start_charged = charged[pipe][b];
    start_cycle = cycle;
    backlog[pipe][port][k] = 1;
    @(negedge clk);
    while (conform[pipe][port][k]) @(negedge clk);
    repeat (4) @(negedge clk);  // the last charge lands
    begin
      real got;
      real t;
      got = real'(charged[pipe][b] - start_charged);
      t   = real'(cycle - start_cycle);
      if (got < real'(burst) || got > real'(burst) + 64 + ovh_m + rb * (t + K)) begin
        $fatal(1, "burst %0d: %0.0f bytes sent in %0.0f cycles", burst, got, t);
      end
      $display("tb_stf_sch_shp: burst %0d bytes, %0.0f bytes sent back to back in %0.0f cycles",
               burst, got, t);
    end
    for (int j = 0; j < QA; j++) backlog[pipe][port][j] = 1;
  endtask

  // Register rewrites under traffic: rates to and from unlimited, bursts, overhead
  task automatic phase_random(input int writes);
    for (int n = 0; n < writes; n++) begin
      int p;
      int b;
      p = $urandom_range(NUM_PIPES - 1);
      b = $urandom_range(NB - 1);
      unique case ($urandom_range(
          5
      ))
        0: csr_write(bucket_addr(p, b), UNLIMITED);
        1, 2:
        csr_write(bucket_addr(p, b), rate_of_bps(10.0e6 * (2.0 ** ($urandom_range(1130) / 100.0))));
        3: csr_write(bucket_addr(p, b) + 4, $urandom_range(BURST_MASK));
        4: csr_write('h4F00, $urandom_range(40));
        default: csr_read(bucket_addr(p, b) + 4 * $urandom_range(2));
      endcase
      if ($urandom_range(3) == 0) begin
        backlog[p][$urandom_range(PPP-1)][$urandom_range(QA-1)] = $urandom_range(1);
      end
      wait_csr_idle();
      repeat ($urandom_range(300)) @(negedge clk);
    end
  endtask

  // Full buckets charged in the cycle of their refill: refill and cap first, then the charge
  task automatic phase_collide(input int rounds);
    for (int r = 0; r < rounds; r++) begin
      int p;
      int i;
      int k;
      bit on_port;
      int b;
      p = $urandom_range(NUM_PIPES - 1);
      i = $urandom_range(PPP - 1);
      k = $urandom_range(QA - 1);
      on_port = $urandom_range(1);
      b = on_port ? NQB + i : i * QA + k;
      csr_write(bucket_addr(p, i * QA + k), on_port ? UNLIMITED : rate_of_bps(25.0e9));
      csr_write(bucket_addr(p, NQB + i), on_port ? rate_of_bps(25.0e9) : UNLIMITED);
      csr_write(bucket_addr(p, b) + 4, $urandom_range(40000, 10000));
      wait_csr_idle();
      repeat (3 * K + 20000) @(negedge clk);  // full by now at 25 Gb/s
      force_pipe  = p;
      force_port  = i;
      force_sel   = k;
      force_bkt   = b;
      force_valid = 1;
      while (force_valid) @(negedge clk);
      repeat (4) @(negedge clk);
    end
    if (merges_at_cap == 0) $fatal(1, "no charge met a refill at the cap");
  endtask

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_stf_sch_shp: seed %0d, %0d buckets a pipe, refresh period %0d", seed, NB, K);
    if (NB != SHP_BUCKETS || K != SHP_PERIOD)
      $fatal(1, "bucket count or period differs from the spec");
    for (int p = 0; p < NUM_PIPES; p++) begin
      for (int b = 0; b < NB; b++) begin
        tok_m[p][b] = 16384 * ONE;
        rate_m[p][b] = UNLIMITED;
        burst_m[p][b] = 16384;
        charged[p][b] = 0;
        deq_count[p][b] = 0;
      end
      deq_prev[p] = '{default: 0};
      chg_pend[p] = '{default: 0};
      rr_port[p]  = 0;
      for (int i = 0; i < PPP; i++) last_deq[p][i] = -100;
    end
    rate_prev = rate_m;
    burst_prev = burst_m;
    ovh_m = 20;
    measuring = 0;
    windows_checked = 0;
    merges = 0;
    worst_err = 0.0;
    merges_at_cap = 0;
    force_valid = 0;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    phase_registers();
    phase_unlimited(5000);
    phase_rates(300000);
    $display(
        "tb_stf_sch_shp: %0d window bounds checked; refill credited at 100 Mb/s and above within %0.4f %% of the rate asked",
        windows_checked, 100.0 * worst_err);
    if (windows_checked == 0) $fatal(1, "no window checked");
    phase_burst();
    for (int p = 0; p < NUM_PIPES; p++) begin
      for (int i = 0; i < PPP; i++) for (int k = 0; k < QA; k++) backlog[p][i][k] = 0;
    end
    phase_collide(6);
    for (int p = 0; p < NUM_PIPES; p++) begin
      for (int i = 0; i < PPP; i++) for (int k = 0; k < QA; k++) backlog[p][i][k] = 1;
    end
    phase_random(300);
    $display("tb_stf_sch_shp: %0d charges met their bucket's refill, %0d of them at the cap",
             merges, merges_at_cap);
    if (merges == 0) $fatal(1, "no charge met a refill");
    $display("TEST PASS tb_stf_sch_shp");
    $finish;
  end

endmodule
