// Egress meter: every frame checked by the scoreboard, with its queue and egress cycles,
// so that tests can measure a queue's or a port's bytes over a window of cycles.

class stf_eg_rec;
  int port;
  int queue;
  int tc;
  int bytes;  // frame length
  int beats;
  longint first_taken;  // edge of its first egress beat
  longint last_taken;  // edge of its last egress beat
endclass

class stf_eg_meter;
  stf_eg_rec recs[$];
  stf_eg_rec by_queue[NUM_QUEUES][$];
  stf_eg_rec by_port[NUM_PORTS][$];

  function void record(int port, int queue, int tc, int bytes, int beats, longint first_taken,
                       longint last_taken);
    stf_eg_rec r = new();
    r.port = port;
    r.queue = queue;
    r.tc = tc;
    r.bytes = bytes;
    r.beats = beats;
    r.first_taken = first_taken;
    r.last_taken = last_taken;
    recs.push_back(r);
    by_queue[queue].push_back(r);
    by_port[port].push_back(r);
  endfunction

  // Bytes of the frames of list whose last beat is in [from, to)
  function longint bytes_of(ref stf_eg_rec list[$], input longint from, input longint to);
    longint n = 0;
    foreach (list[i]) if (list[i].last_taken >= from && list[i].last_taken < to) n += list[i].bytes;
    return n;
  endfunction

  function longint queue_bytes(int queue, longint from, longint to);
    return bytes_of(by_queue[queue], from, to);
  endfunction

  function longint port_bytes(int port, longint from, longint to);
    return bytes_of(by_port[port], from, to);
  endfunction

  // Frames of a queue whose last beat is in [from, to)
  function int queue_frames(int queue, longint from, longint to);
    int n = 0;
    foreach (by_queue[queue][i])
    if (by_queue[queue][i].last_taken >= from && by_queue[queue][i].last_taken < to) n++;
    return n;
  endfunction

  // Last egress beat of the queue's latest frame (-1: none yet)
  function longint queue_last(int queue);
    if (by_queue[queue].size() == 0) return -1;
    return by_queue[queue][by_queue[queue].size()-1].last_taken;
  endfunction

  // Gb/s of bytes over cycles at 425 MHz
  static function real gbps(longint bytes, longint cycles);
    if (cycles <= 0) return 0.0;
    return real'(bytes) * 8.0 / (real'(cycles) * 2.353);
  endfunction

  function void reset();
    recs.delete();
    foreach (by_queue[qq]) by_queue[qq].delete();
    foreach (by_port[p]) by_port[p].delete();
  endfunction
endclass
