// Test status (one final line per test) and the scoreboard: every egress frame checked
// against the model's queue heads, byte for byte; pause-bound and credit-view checks;
// throughput, latency and DWRR records.

class stf_status;
  static string test_name = "none";
  static int errors;
  static string first_error;
  static bit expect_errors;  // negative self-checks: count errors instead of stopping
  static bit finished;
  static bit dev_run;  // +LOOPBACK: a test run on the loopback, for test-bench debugging only

  static function void error(string msg);
    if (dev_run) begin
      soft_error(msg);
      return;
    end
    errors++;
    if (errors <= 20) $display("ERROR @%0t: %s", $time, msg);
    if (errors == 1) first_error = msg;
    if (!expect_errors) finish();
  endfunction

  // Record an error and go on; finish() or checkpoint() ends the test
  static function void soft_error(string msg);
    errors++;
    if (errors <= 40) $display("ERROR @%0t: %s", $time, msg);
    if (errors == 1) first_error = msg;
  endfunction

  static function void checkpoint();
    if (errors > 0 && !expect_errors) finish();
  endfunction

  static function void finish();
    if (finished) return;
    finished = 1;
    if (dev_run) begin
      $display("DEV RUN %s on the loopback, not a result: %0d errors, first: %s", test_name,
               errors, first_error);
      $fatal(1);
    end
    if (errors == 0) begin
      $display("TEST PASS %s", test_name);
      $finish;
    end else begin
      $display("TEST FAIL %s: %s", test_name, first_error);
      $fatal(1);
    end
  endfunction

  static function void fail(string msg);
    expect_errors = 0;
    soft_error(msg);
    finish();
  endfunction
endclass

class stf_scoreboard;
  stf_ref_model model;
  int frames_checked;
  int beats_checked;

  // throughput per egress port
  longint end_cycle[NUM_PORTS][$];  // last beat of each frame
  int frame_wire[NUM_PORTS][$];  // its bytes on the wire
  int frames_out[NUM_PORTS];
  int frames_out_tc[NUM_PORTS][NUM_TC];

  // latency records: last ingress beat to first egress beat offered
  bit record_latency;
  int latency[$];

  bit ecn_marks[$];  // expected mark of every frame checked
  bit delivered[int unsigned];  // ids of frames delivered whole

  // Frames the block may cut short (uncorrectable link word): err on the last beat sent,
  // the beats sent the frame's first cells
  int cuts_allowed;
  int cuts_seen;
  int unsigned cut_id;
  int cut_sent;  // beats sent
  int cut_nbeats;  // beats of the whole frame
  // Frames cut by a port disable while being sent (the model drained them at the write)
  int disable_cuts;
  int disable_cut_port[$];

  // DWRR record for one port
  int dwrr_port = -1;
  int dwrr_queues[$];
  int dwrr_len[$];
  int dwrr_queue_of[$];
  bit dwrr_backlogged[$];  // all tracked queues still backlogged after this frame

  stf_eg_meter meter;  // every checked frame by queue and cycle (rate windows)

  function new(stf_ref_model model);
    this.model = model;
    meter = new();
  endfunction

  function void egress_frame(stf_eg_frame ef);
    int unsigned id = ef.data[0][31:0];
    stf_exp e = model.lookup(ef.port, id);
    stf_frame f;
    int n;
    int len;
    if (e == null && model.drained_key.exists(model.key(ef.port, id)) &&
        ef.user[ef.data.size()-1].err === 1'b1) begin
      check_disable_cut(ef, model.drained_key[model.key(ef.port, id)]);
      return;
    end
    // whole after its port's disable: read for sending before the write, ahead of the cut
    if (e == null && model.drained_key.exists(model.key(ef.port, id))) begin
      string why;
      foreach (disable_cut_port[i])
      if (disable_cut_port[i] == ef.port)
        stf_status::error($sformatf("port %0d: frame id %0d whole after the frame the disable cut",
                                    ef.port, id));
      e = model.drain_whole(ef.port, id, ef.first_taken, why);
      if (e == null) begin
        stf_status::error($sformatf(
                          "port %0d: frame id %0d whole after the port's disable, not by the whole-frame rule: %s",
                          ef.port, id, why));
        return;
      end
    end
    if (e == null) begin
      string fate = "";
      if (model.copy_seen.exists(model.key(ef.port, id))) fate = {"; ", model.copy_seen[model.key(ef.port, id)]};
      if (model.dropped.exists(id)) begin
        stf_frame d = model.dropped[id];
        fate = $sformatf(
            "; model dropped it (%s): SOP at %0d saw U %0d Umin %0d SHFREE %0d, MIN-only %0d, %0d cells charged, EOP at %0d",
            d.reason.name(),
            d.sop_cycle,
            d.sop_u,
            d.sop_umin,
            d.sop_shfree,
            d.min_only,
            d.charged,
            d.eop_cycle
        );
      end
      stf_status::error($sformatf(
                        "port %0d: unexpected frame, id %0d, %0d beats, src %0d tc %0d%s",
                        ef.port,
                        id,
                        ef.data.size(),
                        ef.user[0].src,
                        ef.user[0].tc,
                        fate
                        ));
      return;
    end
    f = e.frame;
    model.drain_egress(e);
    // admissions left open by the reclaim excess bounds: those ahead were refused
    if (!model.at_head(e)) void'(model.rc_skip_open(e));
    model.rc_egress(e);
    if (ef.user.size() > 0) model.rc_ecn_seen(e, ef.user[0].ecn_ce);
    if (!model.at_head(e)) begin
      stf_frame h = model.q[e.queue][0].frame;
      stf_status::error($sformatf(
                        "port %0d queue %0d: frame id %0d left before id %0d (order, loss or duplicate); model kept id %0d: SOP at %0d saw U %0d Umin %0d SHFREE %0d, MIN-only %0d, %0d of %0d cells charged",
                        ef.port,
                        e.queue,
                        id,
                        h.id,
                        h.id,
                        h.sop_cycle,
                        h.sop_u,
                        h.sop_umin,
                        h.sop_shfree,
                        h.min_only,
                        h.charged,
                        h.nbeats()
                        ));
    end
    n   = f.nbeats();
    len = f.length();
    if (cuts_allowed > 0 && ef.data.size() <= n && ef.user[ef.data.size()-1].err === 1'b1) begin
      check_cut(ef, e);
      return;
    end
    if (ef.data.size() != n) begin
      stf_status::error($sformatf(
                        "port %0d frame id %0d: %0d beats, expected %0d (%s)",
                        ef.port,
                        id,
                        ef.data.size(),
                        n,
                        f.describe()
                        ));
      return;
    end
    for (int b = 0; b < n; b++) begin
      logic [KEEP_W-1:0] k = (b == n - 1) ? keep_of(len - CELL_BYTES * (n - 1)) : '1;
      logic [DATA_W-1:0] mask;
      eg_tuser_t want;
      want.err = 1'b0;
      want.ecn_ce = e.ecn;
      want.tc = f.sb.tc;
      want.src = f.sb.src;
      if (ef.keep[b] !== k)
        stf_status::error(
            $sformatf(
            "port %0d frame id %0d beat %0d: tkeep %h, expected %h", ef.port, id, b, ef.keep[b], k
            ));
      if (ef.user[b] !== want)
        stf_status::error($sformatf(
                          "port %0d frame id %0d beat %0d: tuser err %0d ecn %0d tc %0d src %0d, expected %0d %0d %0d %0d",
                          ef.port,
                          id,
                          b,
                          ef.user[b].err,
                          ef.user[b].ecn_ce,
                          ef.user[b].tc,
                          ef.user[b].src,
                          want.err,
                          want.ecn_ce,
                          want.tc,
                          want.src
                          ));
      if (b < n - 1) begin
        if (ef.data[b] !== f.data[b])
          stf_status::error($sformatf("port %0d frame id %0d beat %0d: data differs", ef.port, id, b
                            ));
      end else begin
        for (int i = 0; i < KEEP_W; i++) mask[i*8+:8] = {8{k[i]}};
        if ((ef.data[b] & mask) !== (f.data[b] & mask))
          stf_status::error($sformatf(
                            "port %0d frame id %0d last beat %0d: data differs", ef.port, id, b));
      end
    end
    frames_checked++;
    beats_checked += n;
    delivered[id] = 1;
    end_cycle[ef.port].push_back(ef.last_taken);
    frame_wire[ef.port].push_back(len + WIRE_OVERHEAD);
    frames_out[ef.port]++;
    frames_out_tc[ef.port][f.sb.tc]++;
    ecn_marks.push_back(e.ecn);
    if (record_latency) latency.push_back(int'(ef.first_valid - f.eop_cycle));
    meter.record(ef.port, e.queue, f.sb.tc, len, n, ef.first_taken, ef.last_taken);
    model.eg_done(e, ef.last_taken);
    if (ef.port == dwrr_port) begin
      bit all = 1;
      foreach (dwrr_queues[i]) if (model.q[dwrr_queues[i]].size() == 0) all = 0;
      dwrr_len.push_back(len);
      dwrr_queue_of.push_back(e.queue);
      dwrr_backlogged.push_back(all);
    end
  endfunction

  // A frame cut short: each beat sent must be the frame's, err only on the last one sent
  function void check_cut(stf_eg_frame ef, stf_exp e);
    stf_frame f = e.frame;
    int n = f.nbeats();
    int sent = ef.data.size();
    for (int b = 0; b < sent; b++) begin
      logic [KEEP_W-1:0] k = (b == n - 1) ? keep_of(f.length() - CELL_BYTES * (n - 1)) : '1;
      logic [DATA_W-1:0] mask;
      eg_tuser_t want;
      want.err = (b == sent - 1);
      want.ecn_ce = e.ecn;
      want.tc = f.sb.tc;
      want.src = f.sb.src;
      for (int i = 0; i < KEEP_W; i++) mask[i*8+:8] = {8{k[i]}};
      if (ef.keep[b] !== k || ef.user[b] !== want || (ef.data[b] & mask) !== (f.data[b] & mask))
        stf_status::error($sformatf(
                          "port %0d frame id %0d cut at %0d of %0d beats: beat %0d is not the frame's (tkeep, tuser or data)",
                          ef.port,
                          f.id,
                          sent,
                          n,
                          b
                          ));
    end
    cuts_allowed--;
    cuts_seen++;
    cut_id = f.id;
    cut_sent = sent;
    cut_nbeats = n;
    frames_checked++;
    frames_out[ef.port]++;
    frames_out_tc[ef.port][f.sb.tc]++;
    model.eg_done(e, ef.last_taken);
  endfunction

  // A frame in progress when its port was disabled: its beats sent are its first cells,
  // err on the last; one such frame per port and disable; not a TX frame
  function void check_disable_cut(stf_eg_frame ef, stf_exp e);
    stf_frame f = e.frame;
    int n = f.nbeats();
    int sent = ef.data.size();
    if (sent > n)
      stf_status::error($sformatf(
                        "port %0d frame id %0d cut by the disable: %0d beats of %0d",
                        ef.port,
                        f.id,
                        sent,
                        n
                        ));
    for (int b = 0; b < sent && b < n; b++) begin
      logic [KEEP_W-1:0] k = (b == n - 1) ? keep_of(f.length() - CELL_BYTES * (n - 1)) : '1;
      logic [DATA_W-1:0] mask;
      eg_tuser_t want;
      want.err = (b == sent - 1);
      want.ecn_ce = e.ecn;
      want.tc = f.sb.tc;
      want.src = f.sb.src;
      for (int i = 0; i < KEEP_W; i++) mask[i*8+:8] = {8{k[i]}};
      if (ef.keep[b] !== k || ef.user[b] !== want || (ef.data[b] & mask) !== (f.data[b] & mask))
        stf_status::error($sformatf(
                          "port %0d frame id %0d cut by the disable at %0d of %0d beats: beat %0d is not the frame's",
                          ef.port,
                          f.id,
                          sent,
                          n,
                          b
                          ));
    end
    foreach (disable_cut_port[i])
    if (disable_cut_port[i] == ef.port)
      stf_status::error($sformatf("port %0d: a second frame cut by one disable (id %0d)", ef.port,
                                  f.id));
    disable_cut_port.push_back(ef.port);
    model.drained_key.delete(model.key(ef.port, f.id));
    disable_cuts++;
    cut_id = f.id;
    cut_sent = sent;
    cut_nbeats = n;
  endfunction

  function void reset();
    foreach (frames_out[p]) begin
      end_cycle[p].delete();
      frame_wire[p].delete();
      frames_out[p] = 0;
      foreach (frames_out_tc[p][g]) frames_out_tc[p][g] = 0;
    end
  endfunction

  // Delivered rate of each port, against 25 Gb/s
  function void print_throughput(string label);
    real total = 0;
    int  n = 0;
    real lo = 1e9;
    for (int p = 0; p < NUM_PORTS; p++) begin
      real gbps;
      longint bytes = 0;
      int n0;
      // from the end of the first tenth of the frames, so that the MAC FIFO filling at
      // the start (up to the port's credits) does not count
      if (frames_out[p] < 2) continue;
      n0 = frames_out[p] / 10;
      for (int i = n0 + 1; i < frames_out[p]; i++) bytes += frame_wire[p][i];
      gbps = real'(bytes) * 8.0 / (real'(end_cycle[p][frames_out[p]-1] - end_cycle[p][n0]) * 2.353);
      $display("THROUGHPUT %s port %0d: %0d frames, %6.2f Gb/s of 25.00 (%5.1f %%)", label, p,
               frames_out[p], gbps, gbps * 4.0);
      total += gbps;
      if (gbps < lo) lo = gbps;
      n++;
    end
    if (n > 0)
      $display(
          "THROUGHPUT %s: %0d ports, total %7.2f Gb/s, lowest port %6.2f Gb/s (target 25.00)",
          label,
          n,
          total,
          lo
      );
  endfunction
endclass
