// PFC watchdog part of the reference model (interface specification, "PFC watchdog"):
// the tick, a storm timer per unicast queue, entry and exit cycles, the SOP storm test.
// Cycles are the environment's edge numbers: a value "in cycle c" is sampled at edge c.

class stf_wd_model;
  // A frame enqueued into an empty queue is at its head from z + 7, z its last ingress
  // beat (Watch condition). Both lanes take that cycle, so they agree; where they still
  // disagree on a frame's fate the model reports it.
  localparam int HEAD_EARLY = 7;
  localparam int HEAD_LATE = 7;
  localparam int LANES = 2;

  bit enable;
  int tick_cycles;  // WD_TICK, 0 acts as 1
  int detect;  // WD_DETECT, 0 acts as 1
  int restore;  // WD_RESTORE, 0 acts as 1
  longint enable_cycle;  // access phase of the enabling write
  longint disable_at;  // cycle from which no queue is in storm (ENABLE cleared)
  longint restart_at;  // the same for a change of the lossless queues

  int timer[NUM_UC_QUEUES][LANES];
  bit storm[NUM_UC_QUEUES][LANES];  // state from the next cycle on
  int storm_tc[NUM_UC_QUEUES][LANES];
  bit w_prev[NUM_UC_QUEUES][LANES];  // W of the last cycle evaluated
  int head_tc_prev[NUM_UC_QUEUES][LANES];
  bit r_prev[NUM_UC_QUEUES];  // R of the last cycle (pause of the storm TC low)
  longint entry_at[NUM_UC_QUEUES][LANES];  // E of the latest entry (-1: none)
  longint exit_at[NUM_UC_QUEUES][LANES];  // X of the latest exit (-1: none)
  longint w_since[NUM_UC_QUEUES][LANES];  // first cycle of the current W run (-1: none)
  int entries[LANES];
  int exits[LANES];
  bit started[longint];  // frames (port, id) whose first egress beat was offered

  function new();
    reset();
  endfunction

  function void reset();
    enable = 0;
    tick_cycles = 42500;
    detect = 2000;
    restore = 2000;
    enable_cycle = -1;
    disable_at = -1;
    restart_at = -1;
    foreach (timer[qq, l]) begin
      timer[qq][l] = 0;
      storm[qq][l] = 0;
      storm_tc[qq][l] = 0;
      w_prev[qq][l] = 0;
      head_tc_prev[qq][l] = 0;
      entry_at[qq][l] = -1;
      exit_at[qq][l] = -1;
      w_since[qq][l] = -1;
    end
    foreach (r_prev[qq]) r_prev[qq] = 0;
    foreach (entries[l]) begin
      entries[l] = 0;
      exits[l] = 0;
    end
    started.delete();
  endfunction

  // Register kinds of the WD window (as stf_ref_model::reg_info)
  function int reg_info(int addr, output bit [31:0] mask, output bit [31:0] rst);
    mask = '0;
    rst  = '0;
    case (addr)
      'h0400: begin
        mask = 32'h1;
        return 1;
      end
      'h0404: begin
        mask = 32'hFFFF;
        rst  = 42500;
        return 1;
      end
      'h0408, 'h040C: begin
        mask = 32'hFFFF;
        rst  = 2000;
        return 1;
      end
      'h0410, 'h0414, 'h0418, 'h041C, 'h0420, 'h0424: return 2;
      default: return 4;
    endcase
  endfunction

  // Register values as written; ctrl_cycle is the access phase of a WD_CTRL write
  function void apply(bit [31:0] ctrl, bit [31:0] tick_reg, bit [31:0] detect_reg,
                      bit [31:0] restore_reg, bit ctrl_written, longint ctrl_cycle);
    tick_cycles = tick_reg[15:0];
    detect = detect_reg[15:0];
    restore = restore_reg[15:0];
    if (!ctrl_written) return;
    if (ctrl[0] && !enable) enable_cycle = ctrl_cycle;
    if (!ctrl[0] && enable) disable_at = ctrl_cycle + 2;
    enable = ctrl[0];
  endfunction

  // A LOSSLESS_TC or TC_QMAP write (access phase a) that changes the queue of the first
  // or second lossless TC (in TC order): no storm from a + 2, timers 0, exits not counted
  function void lossless_changed(longint a);
    restart_at = a + 2;
  endfunction

  function bit is_tick(longint c);
    longint n = (tick_cycles == 0) ? 1 : tick_cycles;
    if (!enable || enable_cycle < 0 || c <= enable_cycle + 1) return 0;
    return ((c - enable_cycle - 1) % n) == 0;
  endfunction

  // Timers of cycle c (W and R of c - 1 taken from the last evaluate). Returns, per queue,
  // whether lane 0 entered storm at this tick (the model drains the queue then).
  function void advance(longint c, ref bit entered[NUM_UC_QUEUES]);
    bit tick = is_tick(c);
    int det = (detect == 0) ? 1 : detect;
    int res = (restore == 0) ? 1 : restore;
    foreach (entered[qq]) entered[qq] = 0;
    if (disable_at >= 0 && c + 1 >= disable_at) begin
      // ENABLE cleared: no storm from disable_at, timers 0, exits not counted
      foreach (timer[qq, l]) begin
        timer[qq][l] = 0;
        if (storm[qq][l]) exit_at[qq][l] = disable_at;
        storm[qq][l] = 0;
      end
      disable_at = -1;
    end
    if (restart_at >= 0 && c + 1 >= restart_at) begin
      foreach (timer[qq, l]) begin
        timer[qq][l] = 0;
        if (storm[qq][l]) exit_at[qq][l] = restart_at;
        storm[qq][l] = 0;
      end
      restart_at = -1;
      return;
    end
    for (int qq = 0; qq < NUM_UC_QUEUES; qq++) begin
      for (int l = 0; l < LANES; l++) begin
        if (!storm[qq][l]) begin
          if (!w_prev[qq][l]) timer[qq][l] = 0;
          else if (tick) begin
            timer[qq][l]++;
            if (timer[qq][l] >= det) begin
              storm[qq][l] = 1;
              timer[qq][l] = 0;
              storm_tc[qq][l] = head_tc_prev[qq][l];
              entry_at[qq][l] = c + 1;
              entries[l]++;
              if (l == 0) entered[qq] = 1;
            end
          end
        end else begin
          if (!r_prev[qq]) timer[qq][l] = 0;
          else if (tick) begin
            timer[qq][l]++;
            if (timer[qq][l] >= res) begin
              storm[qq][l] = 0;
              timer[qq][l] = 0;
              exit_at[qq][l] = c + 1;
              exits[l]++;
            end
          end
        end
      end
    end
  endfunction

  // W and R of cycle c, from the model's queues and the pause state of that cycle
  function void evaluate(longint c, ref stf_exp q[NUM_QUEUES][$], input bit [NUM_PORTS-1:0] port_en,
                         input logic [NUM_PORTS-1:0][NUM_TC-1:0] pause);
    for (int qq = 0; qq < NUM_UC_QUEUES; qq++) begin
      int port = qq / QUEUES_PER_PORT;
      stf_exp head = null;
      foreach (q[qq][i]) begin
        if (!started.exists(key(q[qq][i].port, q[qq][i].frame.id))) begin
          head = q[qq][i];
          break;
        end
      end
      for (int l = 0; l < LANES; l++) begin
        bit w = 0;
        if (enable && port_en[port] && head != null &&
            head.frame.eop_cycle + (l ? HEAD_LATE : HEAD_EARLY) <= c)
          w = head.frame.lossless && pause[port][head.frame.sb.tc] === 1'b1;
        if (w && !w_prev[qq][l]) w_since[qq][l] = c;
        if (!w) w_since[qq][l] = -1;
        w_prev[qq][l] = w;
        if (head != null) head_tc_prev[qq][l] = head.frame.sb.tc;
      end
      r_prev[qq] = pause[port][storm_tc[qq][0]] !== 1'b1;
      if (storm[qq][0] != storm[qq][1] && storm_tc[qq][0] != storm_tc[qq][1])
        r_prev[qq] = 0;  // lanes apart on the storm TC: keep both in storm (not predicted)
    end
  endfunction

  // Transition cycle (E or X) for a condition holding from cycle s on, n ticks needed
  function longint predict(longint s, int n);
    longint t = (tick_cycles == 0) ? 1 : tick_cycles;
    longint k;
    if (n == 0) n = 1;
    // first tick tau = enable_cycle + 1 + k t, k >= 1, with tau >= s + 1
    k = (s - enable_cycle + t - 1) / t;
    if (k < 1) k = 1;
    return enable_cycle + 1 + (k + n - 1) * t + 1;
  endfunction

  function longint key(int port, int unsigned id);
    return (longint'(port) << 32) | longint'(id);
  endfunction

  // Storm state of queue qq in the next cycle, per lane
  function bit storm_next(int qq, int lane);
    return storm[qq][lane];
  endfunction

  function bit lanes_agree(int qq);
    return storm[qq][0] == storm[qq][1];
  endfunction

  // WD_STORM word k as the model has it (lane 0)
  function bit [31:0] storm_word(int k);
    bit [31:0] v = '0;
    for (int j = 0; j < 32; j++) if (32 * k + j < NUM_UC_QUEUES) v[j] = storm[32*k+j][0];
    return v;
  endfunction
endclass
