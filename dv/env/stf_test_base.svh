// Base of the top-level tests: the environment handle and the helpers that tests of
// every area share.

class stf_test_base;
  stf_env env;
  string  name;

  function new(stf_env env);
    this.env = env;
  endfunction

  // Runs the named test if it belongs to this class; found says whether it did
  virtual task run_case(string test, output bit found);
    found = 0;
  endtask

  // ------------------------------------------------------------------ helpers

  function void shuffle(ref int a[NUM_PORTS]);
    for (int i = NUM_PORTS - 1; i > 0; i--) begin
      int j = urange(0, i);
      int t = a[i];
      a[i] = a[j];
      a[j] = t;
    end
  endfunction

  function bit has_text(string s, string sub);
    for (int i = 0; i + sub.len() <= s.len(); i++)
    if (s.substr(i, i + sub.len() - 1) == sub) return 1;
    return 0;
  endfunction

  function void set_load(int port, int pct);
    env.igdrv[pipe_of(port)].rate_tokens[port%PORTS_PER_PIPE] = (LINE_TOKENS * pct) / 100;
  endfunction

  function int lossy_tc();
    int tc;
    do tc = urange(0, NUM_TC - 1); while (env.model.lossless_tc[tc]);
    return tc;
  endfunction

  function frame_kind_e bad_kind();
    case (urange(
        0, 3
    ))
      0: return FK_ERR;
      1: return FK_TRUNC;
      2: return FK_RUNT;
      default: return FK_GIANT;
    endcase
  endfunction

  // Unicast from every port to a permutation of the ports (no egress port oversubscribed),
  // enough frames for `cycles` of line time at load_pct. size 0: uniform 64..9,216.
  function void unicast_traffic(int size, int cycles, int load_pct, int bad_pct = 0,
                                int first_port = 0, int nports = NUM_PORTS);
    int perm[NUM_PORTS];
    foreach (perm[i]) perm[i] = i;
    shuffle(perm);
    for (int src = first_port; src < first_port + nports; src++) begin
      longint budget = (longint'(cycles) * LINE_TOKENS * load_pct) / (100 * BYTE_COST);
      longint bytes = 0;
      set_load(src, load_pct);
      while (bytes < budget) begin
        int len = (size > 0) ? size : urange(MIN_FRAME_BYTES, MAX_FRAME_BYTES);
        frame_kind_e kind = (urange(0, 99) < bad_pct) ? bad_kind() : FK_GOOD;
        stf_frame f = env.new_frame(
            src, urange(0, NUM_TC - 1), port_map_t'(1) << perm[src], len, kind
        );
        env.send(f, src);
        bytes += f.length() + WIRE_OVERHEAD;
      end
    end
  endfunction

  // A frame to port x is still to be taken at ingress (pending, on a peer wire, or on the bus)
  function bit frame_to_port_left(int x);
    foreach (env.igdrv[p]) begin
      stf_ig_driver d = env.igdrv[p];
      if (d.cur != null && d.cur.sb.bitmap[x]) return 1;
      foreach (d.pending[i]) foreach (d.pending[i][k]) if (d.pending[i][k].sb.bitmap[x]) return 1;
    end
    return 0;
  endfunction

  task run_traffic(int timeout = 300000);
    env.drain(timeout);
  endtask

  task expect_reg(int addr, bit [31:0] want, bit [31:0] mask, string what);
    env.check_reg(addr, want, $sformatf("%s", what), mask);
  endtask

  // Wait until the drivers have sent everything queued, then n more cycles
  task wait_sent(int n);
    for (int c = 0; c < 100000 && env.drivers_busy(); c++) env.wait_cycles(1);
    env.wait_cycles(n);
  endtask

  function int drops_other_than(drop_e r);
    int n = 0;
    for (int k = 1; k < NUM_DROP_REASONS; k++) if (k != r) n += env.model.drop_cnt[k];
    return n;
  endfunction

  // A burst from four ports into port 0, so that its queue holds several frames (node
  // links written and read), then permutation unicast
  function void ecc_traffic(int load_pct);
    int srcs[4] = '{1, 2, PORTS_PER_PIPE, PORTS_PER_PIPE + 1};
    foreach (srcs[k])
    for (int n = 0; n < 8; n++)
    env.send(env.new_frame(srcs[k], k % 2, port_map_t'(1), urange(64, 1500)), srcs[k]);
    unicast_traffic(0, 2000, load_pct);
    foreach (srcs[k]) set_load(srcs[k], 100);
  endfunction
  // Self-check of the reference model against figures worked by hand from the
  // specification: SHFREE from reset, the SOP lag of charges, the XOFF bucket lag and
  // the headroom-first release.
  // Feed frames to a model as the ingress monitor would: one beat a cycle from each
  // frame's first cycle, all events in time order
  function void feed_frames(stf_ref_model m, stf_frame f[$], longint first[$]);
    longint last = 0;
    foreach (f[i]) if (first[i] + f[i].nbeats() > last) last = first[i] + f[i].nbeats();
    for (longint c = 0; c < last; c++) begin
      foreach (f[i]) begin
        longint b = c - first[i];
        if (b < 0 || b >= f[i].nbeats()) continue;
        if (b == 0) m.ig_sop(f[i], c);
        m.ig_beat(f[i], int'(b), c);
        if (b == f[i].nbeats() - 1) m.ig_eop(f[i], c);
      end
    end
  endfunction
  // ------------------------------------------------------------------ accounting cases

  function void pause_tc_on(int port, int tc);
    env.pause.set(port, tc, 1);
  endfunction

  // Cells of frames the model holds in queues (all unicast here): what the buffer holds
  // once nothing is in progress
  function int cells_held();
    int n = 0;
    for (int qq = 0; qq < NUM_QUEUES; qq++) foreach (env.model.q[qq][i]) n += env.model.q[qq][i].frame.charged;
    return n;
  endfunction

  task read_reg(int addr, output int value);
    bit [31:0] v;
    bit err;
    env.csr_read(addr, v, err);
    value = v[15:0];
  endtask

  // Lossy cells never take the lossless pools: the free cells cover both pools' unused
  // space plus what SKID holds beyond the frames in progress (RECLAIM_ALLOW)
  task check_margin(string when);
    int free_cells;
    int need;
    read_reg('h0094, free_cells);
    need = env.model.ll_pool + env.model.hr_pool - env.model.ll_used - env.model.hr_used +
        env.model.RECLAIM_ALLOW;
    if (free_cells < need)
      stf_status::soft_error($sformatf(
                             "%s: FREE_CELLS %0d below the lossless pools' unused space + RECLAIM_ALLOW %0d",
                             when,
                             free_cells,
                             need
                             ));
  endtask

  // Fill the shared pool: jumbo lossy frames from srcs[k] to (ports[k], tc), egress paused,
  // alpha 8, until each queue refuses; with to_zero, then one jumbo at a time to fresh
  // queues until SHFREE reads 0. Checks NO_CELL and the physical margin on the way.
  task fill_shared(int ports[$], int srcs[$], int tc, bit to_zero, output int fresh_used);
    int rounds = 0;
    int shfree_reg;
    int no_cell;
    fresh_used = 0;
    foreach (ports[k]) begin
      env.csr_write('h1000 + 'h10 * env.model.uc_queue(ports[k], tc), 32'h3);  // alpha 8
      pause_tc_on(ports[k], tc);
    end
    forever begin
      int dt_before = env.model.drop_cnt[DR_DT_LIMIT];
      foreach (ports[k]) begin
        set_load(srcs[k], 400);
        for (int n = 0; n < 4; n++)
        env.send(env.new_frame(srcs[k], tc, port_map_t'(1) << ports[k], 9216), srcs[k]);
      end
      while (env.drivers_busy()) begin
        read_reg('h3200 + 4 * DR_NO_CELL, no_cell);
        if (no_cell != 0) stf_status::fail("NO_CELL drop while filling the shared pool");
        check_margin("shared fill");
        env.wait_cycles(10);
      end
      env.wait_cycles(100);
      rounds++;
      // every frame of the round refused: each queue at its DT limit
      if (env.model.drop_cnt[DR_DT_LIMIT] - dt_before == 4 * ports.size() || rounds > 60) break;
    end
    read_reg('h0080, shfree_reg);
    $display("FILL %0d rounds to %0d queues: SHARED_USED model %0d, SHFREE model %0d register %0d",
             rounds, ports.size(), env.model.shared_used, env.model.shfree(), shfree_reg);
    if (rounds > 60) stf_status::fail("shared pool never reached its DT limit");
    if (!to_zero) return;
    // SHFREE left above 0 only when each queue's limit (8 x SHFREE) is below its depth: a
    // fresh queue at alpha 8 still takes a jumbo
    for (int p = 0; p < NUM_PORTS && env.model.shfree() > 0; p++) begin
      bit used = 0;
      foreach (ports[k]) if (ports[k] == p) used = 1;
      if (used) continue;
      env.csr_write('h1000 + 'h10 * env.model.uc_queue(p, tc), 32'h3);
      pause_tc_on(p, tc);
      env.send(env.new_frame(srcs[0], tc, port_map_t'(1) << p, 9216), srcs[0]);
      wait_sent(100);
      fresh_used++;
    end
    read_reg('h0080, shfree_reg);
    if (shfree_reg != 0 || env.model.shfree() != 0)
      stf_status::fail($sformatf(
                       "SHFREE register %0d, model %0d after the fill: not 0",
                       shfree_reg,
                       env.model.shfree()
                       ));
  endtask

  // Quiet buffer: SHFREE, SHARED_USED and FREE_CELLS against the model and the cells it
  // holds in queues
  task check_quiet_pool(string when);
    int shfree_reg, shared_reg, free_reg;
    env.wait_cycles(200);
    read_reg('h0080, shfree_reg);
    read_reg('h0084, shared_reg);
    read_reg('h0094, free_reg);
    $display("%s: SHFREE %0d (model %0d), SHARED_USED %0d (model %0d), FREE_CELLS %0d (cells %0d - held %0d - leaked %0d)",
             when, shfree_reg, env.model.shfree(), shared_reg, env.model.shared_used, free_reg,
             NUM_CELLS, cells_held(), env.expect_leak);
    if (shfree_reg != env.model.shfree())
      stf_status::soft_error($sformatf("%s: SHFREE %0d, model %0d", when, shfree_reg, env.model.shfree()));
    if (shared_reg != env.model.shared_used)
      stf_status::soft_error($sformatf("%s: SHARED_USED %0d, model %0d", when, shared_reg,
                                       env.model.shared_used));
    if (free_reg != NUM_CELLS - cells_held() - env.expect_leak)
      stf_status::soft_error($sformatf("%s: FREE_CELLS %0d, expected %0d", when, free_reg,
                                       NUM_CELLS - cells_held() - env.expect_leak));
  endtask

  // Lossless incast on TC 3 to target from every other port, 200 cells each, while the
  // lossy pool stays full: no NO_CELL, no lossless drop, headroom used. The target drains.
  task lossless_burst(int target, string when);
    int ll_sent = 0;
    int no_cell;
    int peak = 0;
    int out_before = env.sb.frames_out_tc[target][3];
    env.mac.rate_tokens[target] = 3 * LINE_TOKENS;
    for (int src = 0; src < NUM_PORTS; src++) begin
      int cells = 0;
      if (src == target) continue;
      set_load(src, 100);
      while (cells < 200) begin
        stf_frame f = env.new_frame(src, 3, port_map_t'(1) << target, urange(1000, 9216));
        env.send(f, src);
        cells += f.nbeats();
        ll_sent++;
      end
    end
    for (int c = 0; c < 300000 && env.sb.frames_out_tc[target][3] - out_before < ll_sent &&
         env.model.drop_cnt[DR_HEADROOM] == 0; c += 20) begin
      read_reg('h3200 + 4 * DR_NO_CELL, no_cell);
      if (no_cell != 0) stf_status::fail($sformatf("%s: NO_CELL drop in the lossless burst", when));
      check_margin(when);
      env.wait_cycles(20);
    end
    for (int i = 0; i < NUM_PORTS; i++) if (env.model.peak_hr[i][3] > peak) peak = env.model.peak_hr[i][3];
    $display("%s: lossless burst %0d frames, %0d delivered, peak headroom %0d cells, HEADROOM drops %0d",
             when, ll_sent, env.sb.frames_out_tc[target][3] - out_before, peak,
             env.model.drop_cnt[DR_HEADROOM]);
    if (env.model.drop_cnt[DR_HEADROOM] != 0 || env.sb.frames_out_tc[target][3] - out_before != ll_sent)
      stf_status::soft_error($sformatf("%s: lossless frames lost (%0d sent, %0d delivered)", when,
                                       ll_sent, env.sb.frames_out_tc[target][3] - out_before));
    if (peak == 0) stf_status::soft_error($sformatf("%s: the burst never used headroom", when));
    env.mac.rate_tokens[target] = LINE_TOKENS;
  endtask

  function void release_pauses();
    env.pause.reset();
    for (int i = 0; i < NUM_PORTS; i++) env.mac.rate_tokens[i] = 4 * LINE_TOKENS;
  endfunction
endclass
