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

  function void record(int port, int qq, int tc, int bytes, int beats, longint first_taken,
                       longint last_taken);
    stf_eg_rec r = new();
    r.port = port;
    r.queue = qq;
    r.tc = tc;
    r.bytes = bytes;
    r.beats = beats;
    r.first_taken = first_taken;
    r.last_taken = last_taken;
    recs.push_back(r);
    by_queue[qq].push_back(r);
    by_port[port].push_back(r);
  endfunction

  // Bytes of the frames of list whose last beat is in [from, to)
  function longint bytes_of(ref stf_eg_rec list[$], input longint from, input longint to);
    longint n = 0;
    foreach (list[i]) if (list[i].last_taken >= from && list[i].last_taken < to) n += list[i].bytes;
    return n;
  endfunction

  // Bytes charged to a shaper (length + overhead) of the frames of list whose first
  // beat is in [from, to): the first beat follows the dequeue by the read latency only
  function longint charged_of(ref stf_eg_rec list[$], input longint from, input longint to,
                              input int overhead);
    longint n = 0;
    foreach (list[i])
    if (list[i].first_taken >= from && list[i].first_taken < to) n += list[i].bytes + overhead;
    return n;
  endfunction

  function longint queue_charged(int qq, longint from, longint to, int overhead);
    return charged_of(by_queue[qq], from, to, overhead);
  endfunction

  function longint port_charged(int port, longint from, longint to, int overhead);
    return charged_of(by_port[port], from, to, overhead);
  endfunction

  // First beat of the queue's first frame at or after from (-1: none)
  function longint queue_first(int qq, longint from);
    foreach (by_queue[qq][i]) if (by_queue[qq][i].first_taken >= from) return by_queue[qq][i].first_taken;
    return -1;
  endfunction

  function longint queue_bytes(int qq, longint from, longint to);
    return bytes_of(by_queue[qq], from, to);
  endfunction

  function longint port_bytes(int port, longint from, longint to);
    return bytes_of(by_port[port], from, to);
  endfunction

  // Frames of a queue whose last beat is in [from, to)
  function int queue_frames(int qq, longint from, longint to);
    int n = 0;
    foreach (by_queue[qq][i])
    if (by_queue[qq][i].last_taken >= from && by_queue[qq][i].last_taken < to) n++;
    return n;
  endfunction

  // Last egress beat of the queue's latest frame (-1: none yet)
  function longint queue_last(int qq);
    if (by_queue[qq].size() == 0) return -1;
    return by_queue[qq][by_queue[qq].size()-1].last_taken;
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
