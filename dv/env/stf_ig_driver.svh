// Ingress driver for one pipe: per-port frame queues, per-port 25 Gb/s token buckets
// (frame bytes + 20 of preamble and gap), random idle beats, PFC peer stop per TC, and
// per port a store-and-forward peer (whole frame on its wire first, then delivered).

// Line rate in integer units: one byte costs 34, a cycle earns 250 (7.353 B/cycle = 25 Gb/s)
localparam int BYTE_COST = 34;
localparam int LINE_TOKENS = 250;
localparam int WIRE_OVERHEAD = 20;

class stf_pfc_peer;
  // Upstream peer of each ingress port: stops a TC PEER_DELAY cycles after our XOFF rises
  // and resumes PEER_DELAY cycles after it falls. The driver finishes a frame in progress.
  int delay = 850;
  bit enabled = 1;
  bit stopped[NUM_PORTS][NUM_TC];
  bit seen[NUM_PORTS][NUM_TC];
  longint change_cycle[NUM_PORTS][NUM_TC][$];
  int xoff_rises;

  function void sample (longint cycle, logic [NUM_PORTS-1:0][NUM_TC-1:0] xoff);
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int g = 0; g < NUM_TC; g++) begin
        if (xoff[p][g] !== seen[p][g]) begin
          seen[p][g] = xoff[p][g];
          if (xoff[p][g]) xoff_rises++;
          change_cycle[p][g].push_back(cycle + delay);
        end
        while (change_cycle[p][g].size() > 0 && change_cycle[p][g][0] <= cycle) begin
          void'(change_cycle[p][g].pop_front());
          stopped[p][g] = !stopped[p][g];
        end
      end
    end
  endfunction

  function bit blocked(int port, int tc);
    return enabled && stopped[port][tc];
  endfunction

  function void reset();
    foreach (stopped[p, g]) begin
      stopped[p][g] = 0;
      seen[p][g] = 0;
      change_cycle[p][g].delete();
    end
  endfunction
endclass

class stf_ig_driver;
  virtual stf_ig_if vif;
  int pipe;
  stf_pfc_peer peer;

  stf_frame pending[PORTS_PER_PIPE][$];
  int tokens[PORTS_PER_PIPE];
  int token_cap = 20000;  // about 590 bytes of burst slack after bus contention
  int rate_tokens[PORTS_PER_PIPE];  // per-cycle earn; LINE_TOKENS = 25 Gb/s
  int idle_pct = 0;  // chance of an idle beat each cycle
  int last_port;
  longint now;  // the clock edge this drive phase leads to (set by the environment)

  // Store-and-forward peer per port: a frame takes the peer's wire for its wire time
  // (bytes + 20 at the port's rate), chosen at its start (the PFC peer stops only frames
  // not yet started), and only then is offered to the block at one beat a cycle
  bit store_fwd[PORTS_PER_PIPE];
  stf_frame wire_frame[PORTS_PER_PIPE];  // on the peer's wire
  int wire_due[PORTS_PER_PIPE];  // tokens of wire time still to pass
  stf_frame wired[PORTS_PER_PIPE][$];  // wire time done, waiting to be offered

  stf_frame cur;
  int cur_port;
  int beat;
  bit presented;  // a beat is on the bus this cycle
  bit taken;  // and it is taken at the coming edge_cycle
  int frames_sent;
  longint bytes_offered[PORTS_PER_PIPE];
  stf_rng rng;  // idle beats

  function new(virtual stf_ig_if vif, int pipe, stf_pfc_peer peer);
    this.vif  = vif;
    this.pipe = pipe;
    this.peer = peer;
    rng = new(pipe);
    foreach (rate_tokens[i]) rate_tokens[i] = LINE_TOKENS;
    last_port = PORTS_PER_PIPE - 1;
  endfunction

  // Queue a frame on local port lport of this pipe (the sideband src may differ)
  function void send(stf_frame f, int lport);
    f.pipe = pipe;
    pending[lport].push_back(f);
  endfunction

  function bit busy();
    if (cur != null) return 1;
    foreach (pending[i])
    if (pending[i].size() > 0 || wire_frame[i] != null || wired[i].size() > 0) return 1;
    return 0;
  endfunction

  function int backlog();
    int n = (cur != null);
    foreach (pending[i]) n += pending[i].size() + wired[i].size() + (wire_frame[i] != null);
    return n;
  endfunction

  // Cycle at which the frame on port lport's peer wire finishes its wire time (now if idle)
  function longint wire_end(int lport);
    if (wire_frame[lport] == null) return now;
    return now + (wire_due[lport] + rate_tokens[lport] - 1) / rate_tokens[lport];
  endfunction

  // Store-and-forward ports: wire time passes; a frame whose wire time is over waits to
  // be offered and the next one (if the peer allows it) starts on the wire
  function void advance_wires();
    for (int i = 0; i < PORTS_PER_PIPE; i++) begin
      int carry = 0;
      if (!store_fwd[i]) continue;
      if (wire_frame[i] != null) begin
        wire_due[i] -= rate_tokens[i];
        if (wire_due[i] > 0) continue;
        carry = -wire_due[i];
        wired[i].push_back(wire_frame[i]);
        wire_frame[i] = null;
      end
      if (pending[i].size() > 0) begin
        int idx = pick_frame(i);
        if (idx < 0) continue;
        wire_frame[i] = pending[i][idx];
        pending[i].delete(idx);
        wire_frame[i].wire_start = now;
        wire_due[i] = (wire_frame[i].length() + WIRE_OVERHEAD) * BYTE_COST - carry;
        bytes_offered[i] += wire_frame[i].length() + WIRE_OVERHEAD;
      end
    end
  endfunction

  // First frame of a port whose TC the peer has not stopped
  function int pick_frame(int lport);
    int gport = pipe * PORTS_PER_PIPE + lport;
    for (int i = 0; i < pending[lport].size(); i++)
    if (!peer.blocked(gport, pending[lport][i].sb.tc)) return i;
    return -1;
  endfunction

  // Drive phase: retire the beat taken at the last edge_cycle, then put up this cycle's beat
  function void drive();
    bit hold = presented && !taken;  // offered last cycle and not taken: keep it up
    for (int i = 0; i < PORTS_PER_PIPE; i++) begin
      tokens[i] += rate_tokens[i];
      if (tokens[i] > token_cap) tokens[i] = token_cap;
    end
    if (taken) begin
      beat++;
      if (beat == cur.nbeats()) begin
        cur = null;
        frames_sent++;
      end
    end
    taken = 0;
    advance_wires();
    if (cur == null) begin
      for (int k = 1; k <= PORTS_PER_PIPE; k++) begin
        int lport = (last_port + k) % PORTS_PER_PIPE;
        int idx;
        if (store_fwd[lport]) begin
          if (wired[lport].size() == 0) continue;
          cur = wired[lport].pop_front();
          cur_port = lport;
          last_port = lport;
          beat = 0;
          break;
        end
        if (pending[lport].size() == 0 || tokens[lport] < 0) continue;
        idx = pick_frame(lport);
        if (idx < 0) continue;
        cur = pending[lport][idx];
        pending[lport].delete(idx);
        cur_port = lport;
        last_port = lport;
        beat = 0;
        tokens[lport] -= (cur.length() + WIRE_OVERHEAD) * BYTE_COST;
        bytes_offered[lport] += cur.length() + WIRE_OVERHEAD;
        break;
      end
    end
    // Idle beats only between beats: an offered beat stays until taken
    if (hold) presented = 1;
    else if (cur != null && idle_pct > 0 && rng.range(0, 99) < idle_pct) presented = 0;
    else presented = (cur != null);
    vif.tvalid = presented;
    if (presented) begin
      vif.tdata = cur.data[beat];
      vif.tkeep = cur.keep[beat];
      vif.tlast = (beat == cur.nbeats() - 1);
      vif.tuser = cur.sb;
      vif.tuser.err = (beat == cur.nbeats() - 1) ? cur.err : 1'b0;
    end
  endfunction

  // Sample phase: is the beat taken at the coming edge_cycle
  function void sample ();
    taken = presented && vif.tready;
  endfunction

  // Reset: the frame in progress is lost; the next one starts at a frame boundary
  function void abort();
    cur = null;
    taken = 0;
    presented = 0;
    vif.tvalid = 0;
  endfunction

  function void flush();
    abort();
    foreach (pending[i]) begin
      pending[i].delete();
      wired[i].delete();
      wire_frame[i] = null;
    end
  endfunction
endclass
