// Top-level tests: Memory errors and port disable.

class stf_tests_errors extends stf_test_base;

  function new(stf_env env);
    super.new(env);
  endfunction

  // Runs the named test if it belongs to this area
  virtual task run_case(string test, output bit found);
    found = 1;
    case (test)
      "port_disable_mc": port_disable_mc();
      "disable_busy_pipe": disable_busy_pipe();
      "ecc_inject": ecc_inject();
      default: found = 0;
    endcase
  endtask

  // Port disabled with multicast copies and unicast queued to it (held by a pause): new
  // copies suppressed, new unicast dropped at SOP, queued frames drained, others unaffected
  task port_disable_mc();
    int srcs[4] = '{0, 1, PORTS_PER_PIPE + 1, PORTS_PER_PIPE + 2};
    int port_d = (PORTS_PER_PIPE == 8) ? 5 : 3;  // not a source: its copies count SUP_DIS
    int others_sent = 0;
    int uc_queued, copies_queued, sup_dis_before;
    for (int g = 0; g < NUM_TC; g++) env.pause.set(port_d, g, 1);
    for (int phase = 0; phase < 2; phase++) begin
      foreach (srcs[k]) begin
        set_load(srcs[k], 30);
        for (int n = 0; n < 6; n++) begin
          int other;
          do other = urange(0, NUM_PORTS - 1); while (other == port_d || other == srcs[k]);
          env.send(env.new_frame(
                   srcs[k],
                   lossy_tc(),
                   port_map_t'(1) << port_d | port_map_t'(1) << other,
                   urange(
                       64, 2000)
                   ), srcs[k]);
          env.send(env.new_frame(srcs[k], lossy_tc(), port_map_t'(1) << port_d, urange(64, 2000)),
                   srcs[k]);
          env.send(env.new_frame(srcs[k], lossy_tc(), port_map_t'(1) << other, urange(64, 2000)),
                   srcs[k]);
          others_sent += 2;
        end
      end
      // replication lags EOP by an unobservable time: let it settle before the write
      wait_sent(3000);
      if (phase == 0) begin
        uc_queued = 0;
        copies_queued = 0;
        for (int qq = 0; qq < NUM_QUEUES; qq++)
        foreach (env.model.q[qq][i])
        if (env.model.q[qq][i].port == port_d) begin
          if (env.model.q[qq][i].copy) copies_queued++;
          else uc_queued++;
        end
        if (uc_queued == 0 || copies_queued == 0)
          stf_status::fail("nothing queued to the port before it was disabled");
        sup_dis_before = env.model.sup_dis;
        env.csr_write('h0018, ~(32'h1 << port_d) & ((32'h1 << NUM_PORTS) - 1));
        env.wait_cycles(100);
      end
    end
    if (env.sb.frames_out[port_d] != 0)
      stf_status::soft_error($sformatf(
                             "paused port %0d sent %0d frames", port_d, env.sb.frames_out[port_d]));
    env.pause.reset();
    run_traffic();
    env.print_drops();
    $display(
        "PORT_DISABLE port %0d: %0d unicast and %0d copies queued at the write, drained %0d/%0d; %0d sent after the pause, SUP_DIS %0d, PORT_DISABLED %0d",
        port_d, uc_queued, copies_queued, env.model.frames_drained, env.model.copies_drained,
        env.sb.frames_out[port_d], env.model.sup_dis, env.model.drop_cnt[DR_PORT_DISABLED]);
    if (env.model.frames_drained != uc_queued || env.model.copies_drained != copies_queued)
      stf_status::soft_error("model drained a different number of frames than were queued");
    if (env.model.sup_dis - sup_dis_before != 6 * $size(srcs))
      stf_status::soft_error(
          $sformatf(
          "%0d copies suppressed, expected %0d", env.model.sup_dis - sup_dis_before, 6 * $size(srcs)
          ));
    if (env.model.drop_cnt[DR_PORT_DISABLED] != 6 * $size(srcs))
      stf_status::soft_error("unicast to the disabled port not all dropped at SOP");
    if (env.sb.frames_out[port_d] != 0)
      stf_status::soft_error(
          $sformatf("disabled port %0d sent %0d frames", port_d, env.sb.frames_out[port_d]));
    begin
      int others_out = 0;
      for (int i = 0; i < NUM_PORTS; i++) if (i != port_d) others_out += env.sb.frames_out[i];
      if (others_out != others_sent)
        stf_status::soft_error(
            $sformatf("other ports delivered %0d frames, sent %0d", others_out, others_sent));
    end
    env.final_checks();
  endtask

  // Half the ports of pipe 0 disabled at once, each in the middle of a jumbo, while the
  // other half keep sending: read returns come nearly every cycle, so a port's switch to
  // drain often meets a return of its own. Each time: the frames in progress cut, the
  // queued ones drained whole and counted DRAIN_DISABLED, the ports send again after
  task disable_busy_pipe();
    int rounds = 16;
    int half = PORTS_PER_PIPE / 2;
    int v;
    for (int r = 0; r < rounds; r++) begin
      int dis[$], keep[$];
      bit [31:0] mask = (32'h1 << NUM_PORTS) - 1;
      int found = 0;
      int clear = 0;
      int cuts_before;
      for (int k = 0; k < PORTS_PER_PIPE; k++)
      if ((k % 2) == (r % 2)) dis.push_back(k);
      else keep.push_back(k);
      wait_sent(0);
      // three jumbo frames to each port to disable, from three sources; the other
      // sources keep the other ports at line rate
      for (int src = 0; src < NUM_PORTS; src++) begin
        longint budget = (longint'(3000) * LINE_TOKENS) / BYTE_COST;
        longint bytes = 0;
        int dest;
        set_load(src, 100);
        if (src < 3 * half) begin
          dest = dis[src%half];
          if (dest == src) dest = dis[(src+1)%half];
          env.send(env.new_frame(src, lossy_tc(), port_map_t'(1) << dest, 9216), src);
          continue;
        end
        dest = keep[src%half];
        if (dest == src) dest = keep[(src+1)%half];
        while (bytes < budget) begin
          stf_frame f = env.new_frame(src, lossy_tc(), port_map_t'(1) << dest, urange(200, 3000));
          env.send(f, src);
          bytes += f.length() + WIRE_OVERHEAD;
        end
      end
      // write when every frame to those ports has been charged (last ingress beat 20
      // cycles back) and each is sending a frame with more cells to go than it has
      // credits (so none of it can be read ahead): each is cut
      for (int c = 0; c < 40000 && !found; c++) begin
        bit all_mid = 1;
        bit left = 0;
        env.wait_cycles(1);
        foreach (dis[k]) begin
          stf_eg_frame cur = env.egmon[0].cur[dis[k]];
          stf_exp e = (cur == null) ? null : env.model.lookup(dis[k], cur.data[0][31:0]);
          left |= frame_to_port_left(dis[k]);
          if (e == null || cur.data.size() < 4 ||
              e.frame.nbeats() - cur.data.size() < env.model.credit_init[dis[k]] + 4)
            all_mid = 0;
        end
        clear = left ? 0 : clear + 1;
        found = all_mid && clear >= 20;
      end
      if (!found) stf_status::fail($sformatf("round %0d: the ports were never all mid-jumbo", r));
      cuts_before = env.sb.disable_cuts;
      foreach (dis[k]) mask[dis[k]] = 1'b0;
      env.csr_write('h0018, mask);
      // each drain ends with its last cell freed: about 6 cycles a cell
      v = -1;
      for (int c = 0; c < 100 && v != env.model.drop_cnt[DR_DRAIN_DISABLED]; c++) begin
        env.wait_cycles(200);
        read_reg('h3200 + 4 * DR_DRAIN_DISABLED, v);
      end
      if (v != env.model.drop_cnt[DR_DRAIN_DISABLED])
        stf_status::fail($sformatf("round %0d: DROP[DRAIN_DISABLED] %0d, model %0d, 20000 cycles after the disable",
                                   r, v, env.model.drop_cnt[DR_DRAIN_DISABLED]));
      if (env.sb.disable_cuts != cuts_before + half)
        stf_status::soft_error($sformatf("round %0d: %0d frames cut, %0d ports disabled mid-frame", r,
                                         env.sb.disable_cuts - cuts_before, half));
      env.csr_write('h0018, (32'h1 << NUM_PORTS) - 1);
      env.sb.disable_cut_port.delete();
      env.wait_cycles(100);  // SOP decisions see the ports enabled again
    end
    // every port of the pipe sends again
    for (int k = 0; k < PORTS_PER_PIPE; k++)
    env.send(env.new_frame(PORTS_PER_PIPE + k, lossy_tc(), port_map_t'(1) << k, 1500),
             PORTS_PER_PIPE + k);
    run_traffic();
    env.print_drops();
    $display("DISABLE_BUSY_PIPE %0d writes, %0d frames cut, DRAIN_DISABLED %0d, %0d frames delivered",
             rounds, env.sb.disable_cuts, env.model.drop_cnt[DR_DRAIN_DISABLED], env.sb.frames_checked);
    for (int c = 0; c < 50; c++) begin
      read_reg('h0094, v);
      if (v == NUM_CELLS) break;
      env.wait_cycles(100);
    end
    if (v != NUM_CELLS) stf_status::soft_error($sformatf("FREE_CELLS %0d after the drain", v));
    env.final_checks();
  endtask

  // INJ_CTRL: a single-bit flip in each memory under traffic (corrected, counted, logged,
  // IRQ bit 0), then a double-bit flip in the link memory: one frame cut with err on its
  // last beat, ECC_UNCORR[0], IRQ bit 1, the rest of its chain leaked
  task ecc_inject();
    string mem_name[4] = '{"link", "NEXT", "INFO", "free list"};
    bit [31:0] v;
    bit err;
    env.csr_write('h0014, 32'h3);  // IRQ_ENABLE: corrected, uncorrectable
    for (int m = 0; m < 4; m++) begin
      int rounds = 0;
      v = 0;
      // A flipped word that is rewritten before it is read is never seen: arm while port 0
      // has frames queued, and arm again (every other round) until a correction is counted.
      // The free list may need many allocations before the word comes round.
      while (v == 0 && rounds < 8) begin
        ecc_traffic((rounds == 0) ? 30 : 100);
        for (int c = 0; c < 3000 && env.model.q[env.model.uc_queue(0, 0)].size() < 3; c += 10)
        env.wait_cycles(10);
        if (rounds % 2 == 0) env.csr_write('h00A0, 32'h8000_0100 | m);  // flip code word bit 0
        run_traffic();
        env.csr_read('h3300 + 8 * m, v, err);
        rounds++;
      end
      begin
        bit [31:0] irq;
        env.csr_read('h0010, irq, err);
        $display("ECC %s: single-bit flip, ECC_CORR %0d after %0d rounds, IRQ_STATUS 0x%02h",
                 mem_name[m], v, rounds, irq);
      end
      if (v == 0)
        stf_status::soft_error($sformatf("ECC_CORR[%0d] (%s) still 0 after the flip", m, mem_name[m]
                               ));
      env.csr_read('h3320 + 4 * m, v, err);
      if (!v[31])
        stf_status::soft_error($sformatf("ECC_ADDR[%0d] (%s) not valid: 0x%08h", m, mem_name[m], v
                               ));
      env.csr_read('h0010, v, err);
      if (!v[0] || v[1])
        stf_status::soft_error($sformatf(
                               "IRQ_STATUS 0x%02h after a corrected %s error", v, mem_name[m]));
      if (env.sys.irq !== 1'b1) stf_status::soft_error("o_irq low with IRQ_STATUS[0] enabled");
      env.csr_write('h0010, 32'hFF);
      env.wait_cycles(2);
      if (env.sys.irq !== 1'b0) stf_status::soft_error("o_irq high after W1C");
      env.check_counters();
      stf_status::checkpoint();
    end
    // Double-bit flip in the link memory: exactly one frame comes out cut. It is matched
    // by its frame id (bytes 0..3 of the first beat) at the head of its queue; every beat
    // sent must equal the frame's own, with err on the last one only. Armed with the block
    // idle, so the flipped word is the first cell's link of the one frame sent next (a
    // last cell's link is never followed and would cut nothing).
    env.sb.cuts_allowed = 1;
    ecc_traffic(30);
    run_traffic();
    env.csr_write('h00A0, 32'h8000_0300);
    env.send(env.new_frame(0, lossy_tc(), port_map_t'(1) << 1, urange(8 * 128 + 1, 20 * 128)),
             0);
    run_traffic();
    env.print_drops();
    if (env.sb.cuts_seen != 1) begin
      stf_status::fail($sformatf(
                       "double-bit link flip: %0d frames cut, expected 1", env.sb.cuts_seen));
    end
    $display("ECC link double-bit flip: frame id %0d cut after %0d of %0d beats", env.sb.cut_id,
             env.sb.cut_sent, env.sb.cut_nbeats);
    env.csr_read('h0010, v, err);
    if (!v[1])
      stf_status::soft_error($sformatf("IRQ_STATUS 0x%02h after an uncorrectable error", v));
    if (env.sys.irq !== 1'b1) stf_status::soft_error("o_irq low with IRQ_STATUS[1] enabled");
    env.csr_read('h334C, v, err);
    $display("ECC AUDIT_ERR %0d", v);
    env.expect_leak = env.sb.cut_nbeats - env.sb.cut_sent;
    env.model.leaked = env.expect_leak;  // the frame's unread cells, taken from the pool
    env.expect_uncorr[0] = 1;
    env.audit_unchecked = 1;
    env.final_checks();
  endtask
endclass
