// Environment checks on every cycle and every egress frame: work conservation, egress lag
// and line rate per port (off unless a test switches them on), DWRR shares and free plus
// in-use cells (on in every test), XOFF/XON cycles per PG.

typedef class stf_env;

class stf_env_checks;
  // Proposed in the specification (Latency, work conservation): the pause bound's path
  // from the choice to the egress register, counted as the pause bound counts
  localparam int WORK_GAP = 50;
  localparam int SCHED_VISIBLE = 7;  // ingress 5 + queue 2: a frame reaches the scheduler
  localparam int LATENCY_BOUND = 40;  // interface specification, Latency: idle block
  localparam int MAX_FRAME_TIME = ((MAX_FRAME_BYTES + WIRE_OVERHEAD) * BYTE_COST + LINE_TOKENS - 1) /
      LINE_TOKENS;  // 1,257 cycles
  localparam int FREE_POLL = 97;  // cycles between FREE_CELLS reads
  localparam int DISABLE_HOLD = 5000;  // a disabled port's drain is not visible: no free check

  stf_env env;

  bit work_on;  // work conservation (per cycle)
  bit lag_on;  // egress lag against a line-rate port (per frame)
  bit dwrr_on = 1;
  bit free_on = 1;

  // work conservation and line rate
  int gap_run[NUM_PORTS];
  int worst_gap[NUM_PORTS];
  longint worst_gap_cycle[NUM_PORTS];
  int backlog_run[NUM_PORTS];
  // A re-enable while the port's drain still runs: the drain finishes the frame it has
  // taken (interface specification, Latency, Work gap). The bench does not see which held
  // frame that is, so the gap is not counted until the port's next beat, until each held
  // frame the drain may have taken is released or sent (model), or until the no-wait Port
  // drain release of the largest of them, whichever comes first.
  longint reen_keys[NUM_PORTS][$];
  longint reen_until[NUM_PORTS];
  longint reen_from[NUM_PORTS];
  int reen_count;  // re-enables with a drain possibly running
  longint reen_cycles;  // counted cycles left out of the gap
  longint reen_longest;  // longest exempt stretch, cycles from the write
  longint wire_busy[NUM_PORTS];
  longint starved[NUM_PORTS];  // wire idle although a frame waits past the latency target
  // lag
  longint ideal_end[NUM_PORTS];
  longint worst_lag[NUM_PORTS];
  int lag_frames[NUM_PORTS];
  // ingress offered, per source: first-beat cycle and wire bytes of each frame
  longint ig_start[NUM_PORTS][$];
  int ig_wire[NUM_PORTS][$];
  // DWRR: per port the set of backlogged DWRR queues (local index) and the running
  // deviation of each from its quantum share since the set last changed
  bit [QUEUES_PER_PORT_ALL-1:0] dwrr_set[NUM_PORTS];
  longint dwrr_total[NUM_PORTS];
  longint dwrr_bytes[NUM_PORTS][QUEUES_PER_PORT_ALL];
  real dwrr_hi[NUM_PORTS][QUEUES_PER_PORT_ALL];
  real dwrr_lo[NUM_PORTS][QUEUES_PER_PORT_ALL];
  real dwrr_worst;
  int dwrr_worst_bound;
  int dwrr_frames;
  // free plus in use
  int free_polls;
  int free_worst_over;  // in use above accounted, cells (bound SKID)
  int free_worst_under;  // in use below accounted, cells (bound: cells read ahead)
  int free_drain_polls;  // polls with cells held by a watchdog drain
  int free_drain_worst;  // most cells a drain held at a poll
  int free_raced;  // polls dropped: a storm drain began during the reads
  longint free_hold_until;
  bit free_stopped;
  bit [NUM_PORTS-1:0] port_en_seen;
  // XOFF/XON cycles per PG from o_pfc_xoff
  logic [NUM_PORTS-1:0][NUM_TC-1:0] xoff_seen;
  int xoff_rises[NUM_PORTS][NUM_TC];
  int xoff_falls[NUM_PORTS][NUM_TC];
  int jumbo_at_xoff;  // frames of 8,000 B or more of the PG in progress at ingress at XOFF

  function new(stf_env env);
    this.env = env;
    reset();
  endfunction

  function void reset();
    foreach (gap_run[p]) begin
      gap_run[p] = 0;
      reen_keys[p].delete();
      backlog_run[p] = 0;
      ideal_end[p] = 0;
      dwrr_set[p] = '0;
      dwrr_total[p] = 0;
      foreach (dwrr_bytes[p][k]) begin
        dwrr_bytes[p][k] = 0;
        dwrr_hi[p][k] = 0;
        dwrr_lo[p][k] = 0;
      end
    end
    xoff_seen = '0;
    port_en_seen = '1;
  endfunction

  // Work conservation, lag and line-rate figures on (mesh, permutation, incast tests)
  function void line_rate_on();
    work_on = 1;
    lag_on  = 1;
  endfunction

  // ------------------------------------------------------------------ per cycle

  // The port has a unicast frame the scheduler can see: in progress at egress, or at the
  // head of a queue, past SCHED_VISIBLE, its TC not paused. Multicast copies are left out:
  // replication time is not visible at the ports.
  function bit has_frame(int port, longint cycle);
    int pipe = pipe_of(port);
    int lport = port % PORTS_PER_PIPE;
    if (env.egmon[pipe].cur[lport] != null || env.egmon[pipe].offered[lport]) return 1;
    for (int k = 0; k < QUEUES_PER_PORT; k++) begin
      int qq = port * QUEUES_PER_PORT + k;
      stf_frame h;
      int i = 0;
      // an admission the reclaim bounds left open may have been refused: the next one
      while (i < env.model.q[qq].size() && env.model.rc_is_open(env.model.q[qq][i])) i++;
      if (i >= env.model.q[qq].size()) continue;
      h = env.model.q[qq][i].frame;
      if (env.model.drain_reenabled.exists(env.model.key(port, h.id))) continue;  // may be drained
      if (cycle >= h.eop_cycle + SCHED_VISIBLE && !env.pause.level[port][h.sb.tc]) return 1;
    end
    return 0;
  endfunction

  function int queue_of(int port, int k);
    return (k < QUEUES_PER_PORT) ? port * QUEUES_PER_PORT + k :
        NUM_UC_QUEUES + port * MC_QUEUES_PER_PORT + (k - QUEUES_PER_PORT);
  endfunction

  function int local_of(int qq);
    return (qq < NUM_UC_QUEUES) ? qq % QUEUES_PER_PORT :
        QUEUES_PER_PORT + (qq - NUM_UC_QUEUES) % MC_QUEUES_PER_PORT;
  endfunction

  function void sample (longint cycle);
    for (int p = 0; p < NUM_PIPES; p++) sample_ingress(p, cycle);
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (env.model.port_en[i] && !port_en_seen[i]) reenable_drain(i);
      if (!env.model.port_en[i]) reen_keys[i].delete();
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (work_on) sample_work(i, cycle);
      if (dwrr_on) sample_dwrr(i);
    end
    sample_xoff();
    // a port disabled: its queued frames drain at a time the ports do not show
    if ((port_en_seen & ~env.model.port_en) != '0) free_hold_until = cycle + DISABLE_HOLD;
    port_en_seen = env.model.port_en;
    // a double-bit flip armed, or a queue cut: the leak is known only later
    if ($countones(env.model.reg_value('h00A0) & 32'hFF00) >= 2 || env.model.frames_cut > 0)
      free_stopped = 1;
  endfunction

  // Port enabled again (write's access phase w): the held frames the drain may have taken
  // by the time the write reaches the read context (w + 2), each releasing by w + 2 + 7n + 3
  // with no wait (Port drain: first grant d + 2, 7 cycles a cell, release r + 2; a copy a
  // cycle sooner). One whose earliest release is later was not yet taken.
  function void reenable_drain(int port);
    longint w = env.model.port_en_w;
    reen_keys[port].delete();
    reen_until[port] = w;
    for (int k = 0; k < QUEUES_PER_PORT_ALL; k++) begin
      int qq = queue_of(port, k);
      foreach (env.model.q[qq][i]) begin
        stf_exp e = env.model.q[qq][i];
        longint kk = env.model.key(port, e.frame.id);
        int n = env.model.drain_cells(e);
        longint release_by = w + 2 + 7 * ((n > 0) ? n : 1) + 3;
        if (!env.model.drain_reenabled.exists(kk)) continue;
        if (e.dr_known && e.dr_min > release_by) continue;
        reen_keys[port].push_back(kk);
        if (release_by > reen_until[port]) reen_until[port] = release_by;
      end
    end
    if (reen_keys[port].size() == 0) return;
    reen_from[port] = w;
    reen_count++;
    if (env.model.tracing())
      $display("MT %0d work gap of port %0d not counted: %0d held frames the drain may run, until %0d at most",
               env.model.adm_cycle, port, reen_keys[port].size(), reen_until[port]);
  endfunction

  // The port's drain may still run a frame taken before a re-enable
  function bit reen_running(int port, longint cycle, bit beat);
    bit left = 0;
    if (reen_keys[port].size() == 0) return 0;
    foreach (reen_keys[port][i]) if (env.model.drain_reenabled.exists(reen_keys[port][i])) left = 1;
    if (beat || !left || cycle > reen_until[port]) begin
      string why = beat ? "beat" : (!left ? "held frames released or sent" : "drain bound");
      if (cycle - reen_from[port] > reen_longest) reen_longest = cycle - reen_from[port];
      if (env.model.tracing())
        $display("MT %0d work gap of port %0d counted again (%s)", env.model.adm_cycle, port, why);
      reen_keys[port].delete();
      return 0;
    end
    return 1;
  endfunction

  function void sample_ingress(int pipe, longint cycle);
    stf_ig_driver d = env.igdrv[pipe];
    if (d.taken && d.cur != null && d.beat == 0) begin
      int src = pipe * PORTS_PER_PIPE + d.cur_port;
      ig_start[src].push_back(cycle);
      ig_wire[src].push_back(d.cur.length() + WIRE_OVERHEAD);
    end
  endfunction

  function void sample_work(int port, longint cycle);
    int pipe = pipe_of(port);
    int lport = port % PORTS_PER_PIPE;
    bit work = has_frame(port, cycle) && env.model.port_en[port];
    bit beat = env.eg_vif[pipe].tvalid === 1'b1 && int'(env.eg_vif[pipe].tdest) == lport;
    bit fifo_full = env.mac.fifo_cost[port].size() >= env.mac.depth[port];
    bit credit = env.credit_view[port] >= 2;  // one is kept for ending a frame
    // line rate: the wire idle while the port has had work for longer than a frame's first
    // beat may take (LATENCY_BOUND after its last ingress beat; the wire starts a cycle later)
    backlog_run[port] = work ? backlog_run[port] + 1 : 0;
    if (env.mac.busy[port] > 0) wire_busy[port]++;
    else if (backlog_run[port] > LATENCY_BOUND - SCHED_VISIBLE + 1) starved[port]++;
    // gap: counted only in cycles with the pipe's tready high, as the pause bound counts
    if (env.eg_vif[pipe].tready !== 1'b1) return;
    if (reen_running(port, cycle, beat)) begin
      if (work && credit && !fifo_full) reen_cycles++;
      gap_run[port] = 0;
      return;
    end
    if (work && credit && !beat && !fifo_full) gap_run[port]++;
    else gap_run[port] = 0;
    if (gap_run[port] > worst_gap[port]) begin
      worst_gap[port] = gap_run[port];
      worst_gap_cycle[port] = cycle;
    end
    if (gap_run[port] == WORK_GAP + 1)
      stf_status::error($sformatf(
                        "port %0d: a frame queued, not paused, with %0d credits and no beat for %0d counted cycles (work gap bound %0d)",
                        port,
                        env.credit_view[port],
                        gap_run[port],
                        WORK_GAP
                        ));
  endfunction

  // Backlogged DWRR queues of a port: nonempty, head TC not paused, not SP
  function void sample_dwrr(int port);
    bit [QUEUES_PER_PORT_ALL-1:0] s = '0;
    if (env.model.port_en[port])
      for (int k = 0; k < QUEUES_PER_PORT_ALL; k++) begin
        int qq = queue_of(port, k);
        if (env.model.q[qq].size() == 0 || env.model.sp[qq]) continue;
        if (env.model.drain_reenabled.exists(env.model.key(port, env.model.q[qq][0].frame.id)))
          continue;  // may have been drained
        if (env.pause.level[port][env.model.q[qq][0].frame.sb.tc]) continue;
        s[k] = 1'b1;
      end
    if (s != dwrr_set[port]) begin
      dwrr_set[port] = s;
      dwrr_total[port] = 0;
      for (int k = 0; k < QUEUES_PER_PORT_ALL; k++) begin
        dwrr_bytes[port][k] = 0;
        dwrr_hi[port][k] = 0;
        dwrr_lo[port][k] = 0;
      end
    end
  endfunction

  function void sample_xoff();
    for (int i = 0; i < NUM_PORTS; i++)
    for (int g = 0; g < NUM_TC; g++) begin
      logic x = env.port_vif.pfc_xoff[i][g];
      if (x === 1'b1 && xoff_seen[i][g] !== 1'b1) begin
        stf_ig_driver d = env.igdrv[pipe_of(i)];
        xoff_rises[i][g]++;
        if (d.cur != null && d.cur_port == i % PORTS_PER_PIPE && int'(d.cur.sb.tc) == g &&
            d.cur.length() >= 8000)
          jumbo_at_xoff++;
      end
      if (x === 1'b0 && xoff_seen[i][g] === 1'b1) xoff_falls[i][g]++;
      xoff_seen[i][g] = x;
    end
  endfunction

  // ------------------------------------------------------------------ per egress frame

  // Called with each completed egress frame before the scoreboard releases it
  function void frame_out(stf_eg_frame ef);
    stf_exp e = env.model.lookup(ef.port, ef.data[0][31:0]);
    if (e == null) return;
    if (lag_on && !e.copy) check_lag(ef, e);
    if (dwrr_on) check_dwrr(ef, e);
  endfunction

  // The frame's first beat against a line-rate port fed the same frames in the order this
  // port sent them, each ready LATENCY_BOUND after its last ingress beat
  function void check_lag(stf_eg_frame ef, stf_exp e);
    int p = ef.port;
    longint ready = e.frame.eop_cycle + LATENCY_BOUND;
    longint start = (ready > ideal_end[p]) ? ready : ideal_end[p];
    longint lag = ef.first_valid - start;
    ideal_end[p] = start + ((e.frame.length() + WIRE_OVERHEAD) * BYTE_COST + LINE_TOKENS - 1) /
        LINE_TOKENS;
    lag_frames[p]++;
    if (lag_frames[p] == 1 || lag > worst_lag[p]) worst_lag[p] = lag;
    if (lag > MAX_FRAME_TIME)
      stf_status::error($sformatf(
                        "port %0d frame id %0d: first beat %0d cycles after a line-rate port would start it (bound %0d)",
                        p,
                        e.frame.id,
                        lag,
                        MAX_FRAME_TIME
                        ));
  endfunction

  // Bytes of each backlogged DWRR queue against its quantum share of the port's DWRR bytes,
  // over every window inside a stretch with the same backlogged set. Windows are not whole
  // rounds here, so the bound adds a quantum and a frame to the specification's 9,216.
  function void check_dwrr(stf_eg_frame ef, stf_exp e);
    int p = ef.port;
    int k = local_of(e.queue);
    bit [QUEUES_PER_PORT_ALL-1:0] s = dwrr_set[p];
    real qsum = 0;
    int qmax = 0;
    int bound;
    if (!s[k] || $countones(s) < 2) return;
    dwrr_total[p] += e.frame.length();
    dwrr_bytes[p][k] += e.frame.length();
    for (int j = 0; j < QUEUES_PER_PORT_ALL; j++)
    if (s[j]) begin
      int qj = env.model.quantum[queue_of(p, j)];
      qsum += qj;
      if (qj > qmax) qmax = qj;
    end
    bound = 2 * (MAX_FRAME_BYTES + qmax);
    dwrr_frames++;
    for (int j = 0; j < QUEUES_PER_PORT_ALL; j++)
    if (s[j]) begin
      real d = real'(dwrr_bytes[p][j]) -
          real'(dwrr_total[p]) * env.model.quantum[queue_of(p, j)] / qsum;
      if (d > dwrr_hi[p][j]) dwrr_hi[p][j] = d;
      if (d < dwrr_lo[p][j]) dwrr_lo[p][j] = d;
      if (dwrr_hi[p][j] - dwrr_lo[p][j] > dwrr_worst) begin
        dwrr_worst = dwrr_hi[p][j] - dwrr_lo[p][j];
        dwrr_worst_bound = bound;
      end
      if (dwrr_hi[p][j] - dwrr_lo[p][j] > bound)
        stf_status::error($sformatf(
                          "port %0d queue %0d: DWRR bytes %0.0f off its quantum share over a backlogged window (bound %0d)",
                          p,
                          queue_of(
                              p, j
                          ),
                          dwrr_hi[p][j] - dwrr_lo[p][j],
                          bound
                          ));
    end
  endfunction

  // ------------------------------------------------------------------ free plus in use

  // Every FREE_POLL cycles, when the APB is idle: cells in use (NC - FREE_CELLS - leaked)
  // never above the accounted cells plus SKID (the contract's margin for cells not yet or
  // no longer accounted), nor below them minus what egress reads may have freed early.
  // A watchdog drain: the model releases a stormed queue at its entry, the block as its
  // drain frees the cells (PFC watchdog), so the cells the drain still holds, QDEPTH of the
  // queue above the model's U, are added to the accounted ones until QDEPTH reaches it.
  task free_poll();
    forever begin
      env.wait_cycles(FREE_POLL);
      if (free_on && !free_stopped && env.sys.cycle >= free_hold_until && !env.in_reset &&
          env.reset_left == 0 && !env.loopback && !stf_status::dev_run &&
          env.sys.init_done === 1'b1 && !env.apb_busy && env.sys.cycle - env.apb_last >= 16)
        free_check();
    end
  endtask

  task free_check();
    bit [31:0] v;
    bit err, ok;
    int in_use, charged, ahead, leak, over, under;
    int drain_q[$], depth[$];
    int drain_seq = env.model.wd_drain_seq;
    int held = 0;
    bit [NUM_PIPES-1:0] pipe_draining = '0;
    foreach (env.model.wd_drain_q[qq]) if (env.model.wd_drain_q[qq]) drain_q.push_back(qq);
    env.apb_busy = 1;
    // QDEPTH before FREE_CELLS: the drain only lowers it meanwhile, so the sum never
    // counts a cell twice
    foreach (drain_q[k]) begin
      bit [31:0] d;
      env.apb.transfer(0, 16'('h2000 + 4 * drain_q[k]), 0, 0, d, err, ok);
      depth.push_back((ok && !err) ? int'(d[15:0]) : -1);
    end
    env.apb.transfer(0, 16'h0094, 0, 0, v, err, ok);
    env.apb_busy = 0;
    env.apb_last = env.sys.cycle;
    if (env.in_reset || env.reset_left > 0) return;
    if (!ok || err) begin
      stf_status::error("free-cell check: FREE_CELLS read failed (PSLVERR or no PREADY)");
      return;
    end
    foreach (depth[k])
    if (depth[k] < 0) begin
      stf_status::error($sformatf("free-cell check: QDEPTH[%0d] read failed (PSLVERR or no PREADY)",
                                  drain_q[k]));
      return;
    end
    // a storm drain the model made during the reads: its queue's depth was not read
    if (env.model.wd_drain_seq != drain_seq) begin
      free_raced++;
      return;
    end
    foreach (drain_q[k]) begin
      int qq = drain_q[k];
      int extra = depth[k] - env.model.u[qq];
      if (extra > 0) begin
        held += extra;
        pipe_draining[pipe_of(qq / QUEUES_PER_PORT)] = 1'b1;
      end else begin
        env.model.wd_drain_q[qq] = 0;  // drained: the next polls check without it
      end
    end
    leak = (env.expect_leak > env.model.leaked) ? env.expect_leak : env.model.leaked;
    in_use = NUM_CELLS - int'(v[15:0]) - leak;
    charged = held;
    foreach (env.model.pcnt[i, g]) charged += env.model.pcnt[i][g];
    // cells of frames being sent that reads may have freed before their release, and the
    // rollback rings' cells of frames dropped at EOP
    ahead = 2 * 78;
    for (int i = 0; i < NUM_PORTS; i++) begin
      stf_eg_frame c = env.egmon[pipe_of(i)].cur[i%PORTS_PER_PIPE];
      ahead += env.model.credit_init[i] + ((c != null) ? c.data.size() : 0);
    end
    // per pipe one drained frame at a time: its cells freed so far still in QDEPTH
    ahead += $countones(pipe_draining) * MAX_FRAME_CELLS;
    over  = in_use - charged;
    under = charged - in_use;
    free_polls++;
    if (held > 0) begin
      free_drain_polls++;
      if (held > free_drain_worst) free_drain_worst = held;
    end
    if (over > free_worst_over) free_worst_over = over;
    if (under > free_worst_under) free_worst_under = under;
    if (over > env.model.SKID || under > ahead)
      stf_status::error($sformatf(
                        "free-cell check: FREE_CELLS %0d, %0d leaked: %0d cells in use, model accounts %0d with %0d held by a watchdog drain (allowed %0d over, %0d under)",
                        v[15:0],
                        leak,
                        in_use,
                        charged,
                        held,
                        env.model.SKID,
                        ahead
                        ));
  endtask

  // ------------------------------------------------------------------ reports

  function real port_gbps(int port);
    if (wire_busy[port] + starved[port] == 0) return 0;
    return 25.0 * real'(wire_busy[port]) / real'(wire_busy[port] + starved[port]);
  endfunction

  // Fixed-format figures of the line-rate checks, one line a port and a summary
  function void report(string label);
    int gap_port = 0, lag_port = 0, low_port = 0;
    real total = 0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      $display("LINE %s port %0d: worst gap %0d cycles (bound %0d), worst lag %0d cycles (bound %0d), %6.2f Gb/s backlogged (wire busy %0d, starved %0d cycles), %0d frames",
               label, i, worst_gap[i], WORK_GAP, worst_lag[i], MAX_FRAME_TIME, port_gbps(i),
               wire_busy[i], starved[i], lag_frames[i]);
      if (worst_gap[i] > worst_gap[gap_port]) gap_port = i;
      if (lag_frames[i] > 0 && (lag_frames[lag_port] == 0 || worst_lag[i] > worst_lag[lag_port]))
        lag_port = i;
      if (wire_busy[i] > 0 && (wire_busy[low_port] == 0 || port_gbps(i) < port_gbps(low_port)))
        low_port = i;
      total += port_gbps(i);
    end
    $display("LINE %s: worst gap %0d cycles (port %0d, bound %0d), worst lag %0d cycles (port %0d, bound %0d), lowest port %6.2f Gb/s backlogged (port %0d), total %7.2f Gb/s",
             label, worst_gap[gap_port], gap_port, WORK_GAP, worst_lag[lag_port], lag_port,
             MAX_FRAME_TIME, port_gbps(low_port), low_port, total);
    $display("LINE %s: work gap not counted in %0d cycles after %0d re-enables with a drain running (longest %0d cycles from the write)",
             label, reen_cycles, reen_count, reen_longest);
  endfunction

  // Offered ingress rate per source from the first tenth of its frames on: the driver
  // pays a frame's wire time after offering it, so frame k's bytes span first beat k to
  // first beat k + 1
  function void print_ingress(string label);
    real lo = 1e9;
    for (int i = 0; i < NUM_PORTS; i++) begin
      int n = ig_start[i].size();
      int n0;
      longint bytes = 0;
      real gbps;
      if (n < 2) continue;
      n0 = n / 10;
      for (int k = n0; k < n - 1; k++) bytes += ig_wire[i][k];
      gbps = real'(bytes) * 8.0 / (real'(ig_start[i][n-1] - ig_start[i][n0]) * 2.353);
      if (gbps < lo) lo = gbps;
      $display("INGRESS %s port %0d: %0d frames, %6.2f Gb/s offered", label, i, n, gbps);
    end
    $display("INGRESS %s: lowest source %6.2f Gb/s offered", label, lo);
  endfunction

  function void report_env();
    $display("ENV CHECKS DWRR %0d frames in backlogged windows, worst deviation %0.0f bytes (bound %0d); free cells %0d reads, worst %0d over / %0d under the accounted cells; %0d reads during a watchdog drain (up to %0d cells held), %0d dropped (drain began during the reads)",
             dwrr_frames, dwrr_worst, dwrr_worst_bound, free_polls, free_worst_over,
             free_worst_under, free_drain_polls, free_drain_worst, free_raced);
  endfunction
endclass
