// Frame record: what the generator builds, what the ingress monitor observes, and the
// fate the reference model predicts for it.

typedef enum int {
  FK_GOOD,
  FK_ERR,       // err on the last beat
  FK_TRUNC,     // cut short by the upstream MAC, err on the last beat
  FK_RUNT,      // < 64 bytes
  FK_GIANT,     // > 9,216 bytes
  FK_BAD_KEEP,  // malformed tkeep
  FK_BAD_SRC,   // src of the other pipe
  FK_NO_DEST    // empty bitmap
} frame_kind_e;

class stf_frame;
  int unsigned id;
  int pipe;
  frame_kind_e kind;
  ig_tuser_t sb;  // first-beat sideband (err field unused here)
  bit err;  // last-beat err
  logic [DATA_W-1:0] data[$];
  logic [KEEP_W-1:0] keep[$];

  // Ingress observation (cycle of the accepting clock edge_cycle)
  longint sop_cycle;
  longint eop_cycle;

  // Model results
  bit sop_done;
  bit sop_admit;  // passed the SOP checks
  bit eop_done;
  drop_e reason;  // DR_NONE while kept
  int queue;  // unicast queue, -1 for multicast
  bit lossless;
  bit mc;
  bit ecn;
  int charged;  // cells charged so far
  int cnt_a;  // MIN cells (lossy) or HEADROOM cells (lossless)
  bit hr_bucket;  // lossless: PG in XOFF at the SOP decision, every cell to HEADROOM
  bit min_only;  // lossy unicast admitted by its MIN alone
  bit dt_cut;  // MIN-only frame reached SHARED: nothing more stored, DT_LIMIT at EOP
  int copies_left;  // multicast copies not yet sent
  // multicast replication (model): earliest adm cycle of its first pair, adm cycle of its
  // last pair (-1 while replicating), adm cycle its last copy's U[q] was released (-1: none)
  longint rep_at = -1;
  longint rep_end = -1;
  longint copies_done_at = -1;
  int beats_charged;  // beats whose charge time has passed
  longint eop_adm;  // model cycle of its EOP decision
  longint wire_start;
  bit rc_late;  // a copy went through a port drain: the packet's release is seen late
  bit rc_ecn_open;  // its ECN mark turns on open admissions' cells in U[q]: either is taken
  int rc_bound;  // an open SHFREE test at SOP: most RECLAIM an admission shows (-1: none)
  longint rc_at;  // adm cycle of the SHFREE it sampled
  bit dr_open;  // SOP test a port drain's release leaves open: taken as admitted, probed
  // a held lossless frame: HR of its PG at the start of each cycle its drain release may
  // have taken (the HEADROOM share of that release lies between), another held frame of the PG
  int dr_hr_min = -1;
  int dr_hr_max = -1;
  bit dr_hr_multi;
  int sop_u, sop_umin, sop_shfree;  // what its SOP decision saw (lossy unicast)  // store-and-forward peer: cycle its wire time started (-1: none)

  function int nbeats();
    return data.size();
  endfunction

  // Length as the block counts it: 128 x (beats - 1) + popcount(last tkeep)
  function int length();
    if (keep.size() == 0) return 0;
    return CELL_BYTES * (keep.size() - 1) + $countones(keep[keep.size()-1]);
  endfunction

  function int cells_stored();
    return (data.size() > MAX_FRAME_CELLS) ? MAX_FRAME_CELLS : data.size();
  endfunction

  function bit malformed_keep();
    for (int b = 0; b < keep.size(); b++) begin
      if (b < keep.size() - 1) begin
        if (keep[b] != '1) return 1;
      end else begin
        if (keep[b] == '0) return 1;
        // contiguous from byte 0: keep + 1 is a power of two
        if (((keep[b] + 1'b1) & keep[b]) != '0) return 1;
      end
    end
    return 0;
  endfunction

  function string describe();
    return $sformatf(
        "id %0d pipe %0d src %0d tc %0d bitmap %h len %0d beats %0d err %0d",
        id,
        pipe,
        sb.src,
        sb.tc,
        sb.bitmap,
        length(),
        nbeats(),
        err
    );
  endfunction
endclass

// Expected egress frame: a unicast frame or one multicast copy in one queue
class stf_exp;
  stf_frame frame;
  int port;  // global egress port
  int queue;
  bit copy;
  bit ecn;
  // held by a port drain: earliest cycles by the Port drain table (no wait); dr_known 0
  // for a frame whose drain may have begun before the last disable
  bit dr_known;
  longint dr_avail;  // its own earliest dequeue
  longint dr_grant_last, dr_ret, dr_min;  // last read grant, its return, the release
  int rc_bound;  // an open copy test: as stf_frame's
  bit dr_open;  // copy test a port drain's release leaves open: taken as admitted, probed
  bit rc_ecn_open;
  longint rc_at;
endclass

// Contiguous keep of n bytes from byte 0
function automatic logic [KEEP_W-1:0] keep_of(int n);
  logic [KEEP_W-1:0] k;
  k = '0;
  for (int i = 0; i < KEEP_W; i++) if (i < n) k[i] = 1'b1;
  return k;
endfunction

// Generator of its own for a bus model that draws every cycle: its values depend on +SEED
// and the stream id only, not on the order in which processes draw from $urandom
class stf_rng;
  bit [63:0] state;

  function new(int stream);
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    state = 64'h9E37_79B9_7F4A_7C15 ^ {32'(seed), 32'(stream + 1)};
    void'(next());
  endfunction

  // xorshift64*
  function bit [31:0] next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return 32'((state * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  function int range(int lo, int hi);
    return lo + int'(next() % 32'(hi - lo + 1));
  endfunction
endclass

// The tests' stream, from +SEED alone: on $urandom, the coverage bench drew other frames
// than the plain bench from the same seed
stf_rng stim_rng;

function automatic bit [31:0] stim_next();
  if (stim_rng == null) stim_rng = new(-1);
  return stim_rng.next();
endfunction

function automatic logic [DATA_W-1:0] random_beat();
  logic [DATA_W-1:0] d;
  for (int w = 0; w < DATA_W / 32; w++) d[w*32+:32] = stim_next();
  return d;
endfunction

function automatic int urange(int lo, int hi);
  return lo + int'(stim_next() % 32'(hi - lo + 1));
endfunction

function automatic int pipe_of(int port);
  return port / PORTS_PER_PIPE;
endfunction

// Build a frame of len bytes; the kind decides how it is made bad. The frame id goes in
// bytes 0..3 so the scoreboard can find the frame at egress.
function automatic stf_frame make_frame(int unsigned id, int src, int tc, port_map_t bitmap,
                                        int len, frame_kind_e kind = FK_GOOD);
  stf_frame f = new();
  int beats;
  int last_bytes;
  f.id = id;
  f.kind = kind;
  f.pipe = pipe_of(src);
  f.sb.src = port_t'(src);
  f.sb.tc = tc_t'(tc);
  f.sb.bitmap = bitmap;
  f.sb.err = 1'b0;
  f.wire_start = -1;
  case (kind)
    FK_RUNT: len = urange(1, MIN_FRAME_BYTES - 1);
    FK_GIANT: if (len <= MAX_FRAME_BYTES) len = urange(MAX_FRAME_BYTES + 1, MAX_FRAME_BYTES + 1024);
    FK_TRUNC: len = (len > 1) ? urange(len / 2 + 1, len - 1) : 1;
    FK_BAD_SRC: f.sb.src = port_t'((src + PORTS_PER_PIPE) % NUM_PORTS);
    FK_NO_DEST: f.sb.bitmap = '0;
    default: ;
  endcase
  beats = (len + CELL_BYTES - 1) / CELL_BYTES;
  last_bytes = len - CELL_BYTES * (beats - 1);
  for (int b = 0; b < beats; b++) begin
    logic [DATA_W-1:0] d = random_beat();
    if (b == 0) d[31:0] = id;
    f.data.push_back(d);
    f.keep.push_back((b == beats - 1) ? keep_of(last_bytes) : '1);
  end
  f.err = (kind == FK_ERR || kind == FK_TRUNC);
  if (kind == FK_BAD_KEEP) begin
    int b = urange(0, beats - 1);
    if (b < beats - 1) f.keep[b][urange(0, KEEP_W-1)] = 1'b0;  // hole in a middle beat
    else if (last_bytes < KEEP_W - 1) f.keep[b][KEEP_W-1] = 1'b1;  // gap in the last beat
    else f.keep[b] = '0;  // empty last beat
  end
  return f;
endfunction
