// Ingress monitor (frames as the block takes them, cycle-stamped) and egress monitor
// (frames per port rebuilt from interleaved beats, with the tready pattern of the pipe).

typedef class stf_ref_model;

class stf_ig_monitor;
  virtual stf_ig_if vif;
  int pipe;
  stf_ref_model model;
  stf_frame cur;
  int frames_seen;
  int beats_seen;

  function new(virtual stf_ig_if vif, int pipe, stf_ref_model model);
    this.vif   = vif;
    this.pipe  = pipe;
    this.model = model;
  endfunction

  // Called in the sample phase; edge_cycle is the number of the coming clock edge
  function void sample (longint edge_cycle);
    if (!(vif.tvalid && vif.tready)) return;
    if (cur == null) begin
      cur = new();
      cur.pipe = pipe;
      cur.sb = vif.tuser;
      cur.sop_cycle = edge_cycle;
      cur.queue = -1;
      cur.id = vif.tdata[31:0];
      model.ig_sop(cur, edge_cycle);
    end
    cur.data.push_back(vif.tdata);
    cur.keep.push_back(vif.tkeep);
    beats_seen++;
    model.ig_beat(cur, cur.data.size() - 1, edge_cycle);
    if (vif.tlast) begin
      cur.err = vif.tuser.err;
      cur.eop_cycle = edge_cycle;
      model.ig_eop(cur, edge_cycle);
      frames_seen++;
      cur = null;
    end
  endfunction

  function void reset();
    cur = null;
  endfunction
endclass

// One frame as seen at egress
class stf_eg_frame;
  int pipe;
  int port;  // global
  logic [DATA_W-1:0] data[$];
  logic [KEEP_W-1:0] keep[$];
  eg_tuser_t user[$];
  longint first_valid;  // first cycle its first beat was offered
  longint first_taken;
  longint last_taken;
endclass

typedef enum int {
  TR_ALWAYS,  // tready always high
  TR_RANDOM,  // high with probability ready_pct
  TR_STALLS   // random, plus long stalls
} tready_mode_e;

class stf_eg_monitor;
  virtual stf_eg_if vif;
  int pipe;
  tready_mode_e mode = TR_ALWAYS;
  int ready_pct = 70;
  int stall_min = 200;
  int stall_max = 2000;
  int stall_per_mille = 1;  // chance per cycle of starting a long stall
  int stall_left;
  bit ready;
  stf_eg_frame cur[PORTS_PER_PIPE];
  bit offered[PORTS_PER_PIPE];  // first beat of the next frame seen offered
  longint offered_cycle[PORTS_PER_PIPE];
  stf_eg_frame done[$];  // completed frames for the scoreboard
  int beats_taken;
  longint ready_cycles;
  stf_rng rng;  // tready

  function new(virtual stf_eg_if vif, int pipe);
    this.vif  = vif;
    this.pipe = pipe;
    rng = new(NUM_PIPES + pipe);
  endfunction

  function void drive();
    case (mode)
      TR_ALWAYS: ready = 1;
      TR_RANDOM: ready = (rng.range(0, 99) < ready_pct);
      TR_STALLS: begin
        if (stall_left > 0) begin
          stall_left--;
          ready = 0;
        end else if (rng.range(0, 999) < stall_per_mille) begin
          stall_left = rng.range(stall_min, stall_max);
          ready = 0;
        end else begin
          ready = (rng.range(0, 99) < ready_pct);
        end
      end
      default:   ready = 1;
    endcase
    vif.tready = ready;
  endfunction

  // Returns 1 and the port, cell bytes and last flag when a beat is taken at the coming edge_cycle
  function bit sample (longint edge_cycle, output int gport, output int cell_bytes,
                       output bit last);
    int lport;
    if (ready) ready_cycles++;
    if (!vif.tvalid) return 0;
    lport = int'(vif.tdest);
    gport = pipe * PORTS_PER_PIPE + lport;
    if (cur[lport] == null && !offered[lport]) begin
      offered[lport] = 1;
      offered_cycle[lport] = edge_cycle;
    end
    if (!ready) return 0;
    if (cur[lport] == null) begin
      cur[lport] = new();
      cur[lport].pipe = pipe;
      cur[lport].port = gport;
      cur[lport].first_valid = offered_cycle[lport];
      cur[lport].first_taken = edge_cycle;
      offered[lport] = 0;
    end
    cur[lport].data.push_back(vif.tdata);
    cur[lport].keep.push_back(vif.tkeep);
    cur[lport].user.push_back(vif.tuser);
    cell_bytes = $countones(vif.tkeep);
    last = vif.tlast;
    beats_taken++;
    if (vif.tlast) begin
      cur[lport].last_taken = edge_cycle;
      done.push_back(cur[lport]);
      cur[lport] = null;
    end
    return 1;
  endfunction

  function void reset();
    foreach (cur[i]) begin
      cur[i] = null;
      offered[i] = 0;
    end
    done.delete();
    stall_left = 0;
  endfunction
endclass
