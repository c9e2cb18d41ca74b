// Top-level tests: WRED and ECN profiles under overload: drop, mark, slopes, MIN = MAX and
// MIN > MAX on unicast queues of both pipes and on multicast queues, a lossless queue, one
// profile shared by a unicast and a multicast queue.

class stf_tests_wred extends stf_test_base;
  localparam int CTL_ECN = 32'h20, CTL_WRED = 32'h10;

  // One profiled queue: what the test sets and what it must see
  typedef struct {
    int qq;
    int pr;  // profile 0 ... 7
    int wmin, wmax;
    bit [31:0] ctl;
    string what;
  } profile_t;

  profile_t profiles[$];

  function new(stf_env env);
    super.new(env);
  endfunction

  virtual task run_case(string test, output bit found);
    found = 1;
    case (test)
      "wred_profile": wred_profile();
      default: found = 0;
    endcase
  endtask

  task set_profile(int qq, int pr, int wmin, int wmax, bit [31:0] ctl, string what);
    profile_t p;
    p.qq = qq;
    p.pr = pr;
    p.wmin = wmin;
    p.wmax = wmax;
    p.ctl = ctl;
    p.what = what;
    profiles.push_back(p);
    env.wred_profile(pr, wmin, wmax, ctl);
    env.wred_queue(qq, pr);
  endtask

  // Lossy overload onto ports A (pipe 0) and B (pipe 1), unicast TC 0 and 7 and copies,
  // copies also to port D; lossless TC 3 from one source of each pipe onto port C. Every
  // frame's fate and mark is the model's (scoreboard, end-of-test counters: DROP[6],
  // Q_DROP, Q_ECN, CPY_DROP, CPY_WRED); here: each profile was exercised, the lossless
  // queue was marked over its MAX and never dropped, LFSR_SEED reads the model's state.
  // Profiles and seeds are written while idle (the copy-check cycle is not visible).
  task wred_profile();
    int port_a = 1, port_b = PORTS_PER_PIPE + 1, port_c = 2, port_d = NUM_PORTS - 1;
    int ll_src[2] = '{0, PORTS_PER_PIPE};
    int mc_dests[$] = '{port_a, port_b, port_d};
    int ll_tc = 3;
    int frames = 150;
    int n_uc = 0, n_mc = 0, n_ll = 0;
    bit [15:0] seed[4];
    void'($value$plusargs("WRED_FRAMES=%d", frames));
    if (!env.model.lossless_tc[ll_tc]) stf_status::fail("TC 3 not lossless at reset");
    // Seeds: full writes on 0 … 2, a byte-1 write merged with the reset value on 3
    for (int k = 0; k < 3; k++) begin
      seed[k] = 16'(urange(1, 65535));
      env.csr_write('h00B0 + 4 * k, seed[k]);
    end
    env.csr_write('h00BC, 32'h0000_5A00, 4'b0010);
    seed[3] = {8'h5A, 8'(16'hACE1 + 3)};
    for (int k = 0; k < 4; k++)
      env.check_reg('h00B0 + 4 * k, seed[k], $sformatf("LFSR_SEED[%0d] written", k), '1);
    // Unicast: slopes, MIN = MAX, MIN > MAX (hit from MIN up), a lossless drop profile
    // Profile 0 stays at its reset value: every other queue is never hit. Profiles 2 and 6
    // are each shared by a unicast and a multicast queue.
    set_profile(env.model.uc_queue(port_a, 0), 1, 16, 160, CTL_WRED | 9, "unicast drop, slope 9");
    set_profile(env.model.uc_queue(port_a, 7), 2, 8, 64, CTL_ECN | 11, "unicast mark, slope 11");
    set_profile(env.model.uc_queue(port_b, 0), 6, 36, 36, CTL_WRED, "unicast drop, MIN = MAX");
    set_profile(env.model.uc_queue(port_b, 7), 3, 60, 20, CTL_ECN | CTL_WRED | 4,
                "unicast mark, MIN > MAX");
    set_profile(env.model.uc_queue(port_c, ll_tc), 4, 8, 24, CTL_WRED | 12,
                "lossless, drop profile");
    // Multicast queues of A and B (TC 0 and 7 map to the two queues of a port)
    set_profile(env.model.mc_queue(port_a, 0), 5, 4, 120, CTL_WRED | 10, "copies drop, slope 10");
    set_profile(env.model.mc_queue(port_a, 7), 2, 8, 64, CTL_ECN | 11,
                "copies mark, slope 11 (profile of a unicast queue)");
    set_profile(env.model.mc_queue(port_b, 0), 6, 36, 36, CTL_WRED,
                "copies drop, MIN = MAX (profile of a unicast queue)");
    set_profile(env.model.mc_queue(port_b, 7), 7, 0, 200, CTL_ECN | CTL_WRED | 8,
                "copies mark, slope 8");
    foreach (profiles[i])
      env.check_reg('h5800 + 4 * profiles[i].qq, profiles[i].pr,
                    $sformatf("WRED_PROF[%0d]", profiles[i].qq), '1);
    // The marking unicast queues at alpha 1/8: their depth stays near SHFREE / 8
    env.csr_write('h1000 + 'h10 * env.model.uc_queue(port_a, 7), 32'hD);
    env.csr_write('h1000 + 'h10 * env.model.uc_queue(port_b, 7), 32'hD);
    env.wait_cycles(20);

    for (int src = 0; src < NUM_PORTS; src++) begin
      if (src == port_a || src == port_b || src == port_c) continue;
      set_load(src, 100);
      for (int n = 0; n < frames; n++) begin
        int len = urange(64, 1500);
        if (src == ll_src[0] || src == ll_src[1]) begin
          env.send(env.new_frame(src, ll_tc, port_map_t'(1) << port_c, len), src);
          n_ll++;
        end else if (urange(0, 9) < 6) begin
          int dest = urange(0, 1) ? port_a : port_b;
          env.send(env.new_frame(src, urange(0, 1) ? 0 : 7, port_map_t'(1) << dest, len), src);
          n_uc++;
        end else begin
          port_map_t bm = '0;
          int ncopies = urange(2, 3);
          while ($countones(bm) < ncopies) begin
            int p = mc_dests[urange(0, mc_dests.size() - 1)];
            if (p != src || ncopies == 3) bm[p] = 1'b1;  // 3 ports from D: D suppressed
          end
          env.send(env.new_frame(src, urange(0, 1) ? 0 : 7, bm, len), src);
          n_mc++;
        end
      end
    end
    run_traffic();
    env.print_drops();
    $display("WRED %0d lossy unicast, %0d multicast, %0d lossless frames; DROP[WRED] %0d, CPY_DROP %0d (WRED %0d); evaluations %0d/%0d/%0d/%0d",
             n_uc, n_mc, n_ll, env.model.drop_cnt[DR_WRED], env.model.cpy_drop,
             env.model.cpy_wred, env.model.wred_evals[0], env.model.wred_evals[1],
             env.model.wred_evals[2], env.model.wred_evals[3]);
    foreach (profiles[i]) begin
      profile_t p = profiles[i];
      int qq = p.qq;
      longint marks = env.model.q_cnt[qq][env.model.QK_ECN_FRAMES];
      bit marking = p.ctl[5] || qq == env.model.uc_queue(port_c, ll_tc);
      $display("WRED queue %0d (%s): MIN %0d MAX %0d CTL 0x%02h, U peak %0d, hits %0d, between MIN and MAX %0d of %0d hit, WRED drops %0d, marks %0d",
               qq, p.what, p.wmin, p.wmax, p.ctl, env.model.u_peak[qq], env.model.wred_hits[qq],
               env.model.wred_slope_hits[qq], env.model.wred_slope_evals[qq],
               env.model.wred_q_drops[qq], marks);
      if (marking && marks == 0) stf_status::soft_error($sformatf("queue %0d (%s): no mark", qq, p.what));
      if (marking && env.model.wred_q_drops[qq] != 0)
        stf_status::soft_error($sformatf("queue %0d (%s): model dropped by WRED", qq, p.what));
      if (!marking && env.model.wred_q_drops[qq] == 0)
        stf_status::soft_error($sformatf("queue %0d (%s): no WRED drop", qq, p.what));
      // lossy queues stay near MIN … MAX; the lossless one passes it once per XOFF cycle
      if (p.ctl[3:0] != 0 && p.wmin < p.wmax && qq != env.model.uc_queue(port_c, ll_tc) &&
          (env.model.wred_slope_hits[qq] == 0 ||
           env.model.wred_slope_hits[qq] == env.model.wred_slope_evals[qq]))
        stf_status::soft_error($sformatf("queue %0d (%s): slope not exercised (%0d of %0d hit)",
                               qq, p.what, env.model.wred_slope_hits[qq],
                               env.model.wred_slope_evals[qq]));
    end
    // The lossless queue: over its MAX, marked, never dropped (read from the block too)
    begin
      int qq = env.model.uc_queue(port_c, ll_tc);
      int got;
      if (env.model.u_peak[qq] < 24)
        stf_status::soft_error($sformatf("lossless queue %0d never reached its MAX (peak %0d)", qq, env.model.u_peak[qq]));
      read_reg('h6000 + 'h40 * qq + 8 * env.model.QK_DROP_FRAMES, got);
      if (got != 0) stf_status::soft_error($sformatf("lossless queue %0d: Q_DROP_FRAMES %0d", qq, got));
    end
    if (env.model.cpy_wred == 0) stf_status::soft_error("no copy refused by WRED");
    env.final_checks();
    // Each LFSR advanced once per evaluation: the block's state is the model's
    for (int k = 0; k < 4; k++) begin
      if (env.model.wred_evals[k] == 0) stf_status::soft_error($sformatf("no evaluation at point %0d", k));
      env.check_reg('h00B0 + 4 * k, env.model.lfsr[k],
                    $sformatf("LFSR_SEED[%0d] after %0d evaluations", k, env.model.wred_evals[k]), '1);
    end
  endtask
endclass
