// Reference model of stf_top, from the interface specification: configuration mirror,
// buffer accounting with the specified lags, admission and drop reasons, queue contents
// (order, multicast copies, ECN marks) and the counters software reads.
//
// Time base: "adm cycle" a. A beat taken at edge x is charged at a = x + 5; an egress
// release (last beat at edge y) applies at y + 2; an EOP rollback (edge z) at z + 7. The
// SOP decision of a frame whose first beat was taken at t is made at a = t + 1 and sees
// everything applied up to then; SHFREE is the value at the end of a = t - 1. A multicast
// packet whose last copy's last egress beat is at y is released at y + 7; one with no copy
// enqueued, last ingress beat at z, at z + MC_NOCOPY_LAG + 1. Multicast jobs are replicated
// after their EOP decision in job order, two bitmap ports a cycle (see "multicast
// replication" below). WRED and ECN: profiles per queue, four LFSRs, evaluated at every
// unicast SOP decision past the sideband check and every copy past its node and entry tests.

class stf_event;
  stf_frame frame;
  stf_exp exp_entry;
  int beat;
  longint at;
endclass

class stf_ref_model;
  // Per the accounting contract: frames in progress, pre-allocated cells, rollback rings,
  // and the reclaim allowance RECLAIM_ALLOW = NC / 32
  localparam int RECLAIM_ALLOW = NUM_CELLS / 32;
  localparam int SKID = 2 * (72 + 4 + 2) + 4 + 2 * 78 + RECLAIM_ALLOW;
  // A packet with no copy enqueued: its release is seen by SOP decisions MC_NOCOPY_LAG
  // cycles after its last ingress beat, 15 + ceil(n / 2) for a bitmap of n ports
  localparam int MC_NOCOPY_BASE = 15;
  // Multicast job FIFO and replication ("Lags"), z the frame's last ingress beat: the
  // EOP decision at z + 6 (modelled at adm z + 1), an idle replicator's job start at
  // z + 7, the first pair selected at start + 1 and its copy tests a cycle later, which is
  // the model's replicate() step: adm z + 9, MC_REP_START after the modelled decision
  localparam int MC_EOP_DECISION = 6;
  localparam int MC_JOB_START = 7;
  localparam int MC_PAIR_STEP = 2;  // replicate() step of a job's first pair after its start
  localparam int MC_NODE_RET_LAG = 4;  // a copy's node seen back by tests from its last beat + 4
  localparam int MC_ENTRY_RET_LAG = 3;  // a released packet's entry seen free by copy tests
  localparam int MC_REP_START = MC_JOB_START + MC_PAIR_STEP - 1;
  localparam int MC_JOB_FIFO = 8;  // jobs, the one being replicated not counted
  localparam int PKT_REL_LAG = 5;  // a packet's release after its last copy's (stated)
  // Copy checks on SHFREE MC_SH_LAG cycles old, a kept copy's U[q] MC_U_LAG cycles after
  localparam int MC_SH_LAG = 2;
  localparam int MC_U_LAG = 4;
  localparam int HIST = 4;

  // --- configuration mirror (register values as written) ---
  bit [31:0] regs[int];

  bit [NUM_PIPES-1:0] ig_en;
  bit [NUM_PORTS-1:0] port_en;
  // PORT_EN as replication sees it: a write in cycle w from the copy tests at w + 2
  bit [NUM_PORTS-1:0] port_en_rep_old;
  longint port_en_w;
  // tests at the edge of the last PORT_EN write, of a port it changed: copy tests at w + 1
  // (old value) and w + 2 (new), unicast SOP decisions of first beats at w - 1 and w
  int pe_copy_old, pe_copy_new, pe_sop_old, pe_sop_new;
  longint uc_sop_first[NUM_PORTS];  // first beat of the last unicast SOP decision to a port
  bit [NUM_TC-1:0] lossless_tc;
  int tc_qmap[NUM_TC];
  bit tc_mcqmap[NUM_TC];
  int alpha_mc;
  int hr_limit, ll_pool, hr_pool, ll_floor;
  int xoff_th[NUM_TC], xon_th[NUM_TC];
  int qmin[NUM_QUEUES], alpha[NUM_QUEUES], quantum[NUM_QUEUES];
  bit sp[NUM_QUEUES];
  int credit_init[NUM_PORTS];

  // --- accounting ---
  int u[NUM_QUEUES];
  int umin[NUM_QUEUES];
  int min_rsv;  // sum over unicast queues of max(QMIN, Umin)
  int leaked;  // LEAKED: cells lost to memory errors, told to the model by the test
  int shared_used, mc_used, ll_used, hr_used;
  int pcnt[NUM_PORTS][NUM_TC];
  int hr[NUM_PORTS][NUM_TC];
  bit xoff[NUM_PORTS][NUM_TC];
  longint xoff_changed[NUM_PORTS][NUM_TC];
  int shfree_hist[HIST];
  // LOSSLESS_TC rule state (write_refused): lossless SOP requests and LL_USED/HR_USED by
  // cycle, and the LOSSLESS_TC/TC_QMAP writes waiting for their decision cycle
  localparam int LL_HIST = 8;
  localparam int LL_REQ_WINDOW = 6;
  bit ll_req_hist[LL_HIST];  // a lossless SOP request in the cycle
  bit ll_busy_hist[LL_HIST];  // LL_USED or HR_USED not 0 after the cycle
  typedef struct {
    int addr;
    bit [31:0] data;
    bit [3:0] strb;
    longint at;  // the write's first access cycle
  } ll_wr_t;
  ll_wr_t ll_wr_q[$];
  bit ll_wr_refused;  // the answer of the last write decided
  int ll_wr_decided;
  longint ll_wr_last_at;  // its cycle
  longint sop_last_at;  // request cycle of the last SOP
  int mc_packets;  // multicast packets admitted, not yet released
  bit dirty;
  bit cfg_dirty;
  int peak_hr[NUM_PORTS][NUM_TC];
  // MIN-only frames past their EOP decision with cells still to be charged: a SHARED
  // charge among those cuts the frame after all
  stf_frame cut_watch[$];
  // Admission sensitivity to packet releases: lossy unicast SOP decisions taken within 8
  // cycles of a packet release, with a DT margin no larger than that packet's cells
  longint last_pkt_at;
  int last_pkt_cells;
  int release_close_calls;

  // --- queues of expected egress frames ---
  stf_exp q[NUM_QUEUES][$];
  stf_exp by_key[longint];
  stf_exp drained_key[longint];  // frames drained by a port disable (one may leave cut)
  stf_frame dropped[int unsigned];  // frames the model dropped, by id (diagnostics)
  int queued_frames;

  // --- event queues, each in time order ---
  stf_event sop_q[$], beat_q[$], eop_q[$], rel_q[$], rb_q[$], pkt_q[$];
  longint adm_cycle;
  int hr_new[NUM_PORTS][NUM_TC];  // HEADROOM cells charged in the current adm cycle

  // --- counters as software reads them ---
  int rx_frames[NUM_PORTS], tx_frames[NUM_PORTS], drop_frames[NUM_PORTS];
  int drop_cnt[NUM_DROP_REASONS];
  int sup_src, sup_dis, cpy_drop;
  int frames_kept, copies_planned;
  int frames_drained, copies_drained;
  int frames_cut;  // queue cuts told to the model

  // --- multicast replication ---
  // Jobs wait in EOP order; the replicator takes one job's bitmap two ports a cycle in port
  // order, each copy checked as replication reaches it. +MC_REP_START=, +MC_SH_LAG= and
  // +MC_U_LAG= override the copy-check timing for probes.
  int mc_rep_start;  // adm cycles from the EOP decision to an idle replicator's first pair
  int mc_end_lag;  // a packet completed by its replication's end: released this many
                   // adm cycles after its last pair (MC_NOCOPY_LAG = 15 + pairs)
  int mc_sh_lag;  // a copy check sees SHFREE as at the end of adm cycle a - mc_sh_lag
  int mc_u_lag;  // a kept copy's U[q] charge applies this many adm cycles after its check
  stf_event cpy_q[$];  // copy charges to U[q] not yet applied
  stf_frame mc_jobs[$];  // mc_jobs[0] may be replicating
  int mc_next_port;  // next bitmap port of mc_jobs[0]
  int mc_nodes_held;  // copy nodes held by queued copies
  // Copy nodes, C[q] and packet entries as the copy tests see them (interface
  // specification, Lags: multicast job FIFO, copy tests): a node change by cycle
  stf_event mc_view_q[$];  // .at: first test that sees it, .beat: queue, .frame unused
  int mc_view_delta[$];  // +1 taken, -1 returned, one per mc_view_q entry
  int mc_nodes_seen;
  int mc_node_take_lag, mc_node_ret_lag;  // 2 and 4; +MC_NODE_TAKE_LAG=, +MC_NODE_RET_LAG= for probes
  int mc_cq_seen[int];
  longint mc_entry_ret_q[$];  // cycle each released packet's entry is seen free
  // --- reclaim excess (interface specification, Accounting: SHFREE, and Lags: the reclaim
  // walker). RECLAIM as the SHFREE of an adm cycle sees it lies between rc_lo and rc_hi;
  // the part above RECLAIM_ALLOW comes out of SHFREE (block "reclaim excess" below) ---
  // walk start 3 after the release, RECLAIM 2 after a free; 2 cycles less for a release
  // the model has a cycle or two late (a replication stall ahead of its last copy)
  localparam int RC_FREE_LAG = 3;
  localparam int RC_FREE_RATE = 2;  // walker frees a cycle at most
  localparam int RC_HIST = 256;
  int rc_lo, rc_hi;
  int rc_fast;  // RECLAIM with the fastest walker
  longint rc_fast_at[$];  // released packets: first cycle their frees can show, cells left
  int rc_fast_cells[$];
  longint rc_rel_cum;  // cells released to the walker since reset
  longint rc_rel_at[RC_HIST];  // rc_rel_cum after each adm cycle
  longint rc_rel_exact_cum;  // of those, released at a known cycle (not by a port drain)
  longint rc_rel_exact_at[RC_HIST];
  int rc_hi_drain;  // cells of packets a port drain may have released already
  int rc_obs_v;  // last RECLAIM read (-1: none), taken somewhere in adm cycles obs_from .. obs_to
  longint rc_obs_from, rc_obs_to;
  int rc_leaked_seen;
  int rc_hi_peak, rc_lo_peak;
  int shfree_lo_hist[HIST];  // SHFREE with the largest excess; shfree_hist has the smallest
  int rc_lo_hist[HIST];
  // admission tests the bounds left open: tentatively admitted, resolved by the block's
  // outcome (its egress, or a later frame of its queue leaving first)
  stf_frame rc_open_uc[$];
  stf_exp rc_open_cpy[$];
  bit rc_open_mcf[int unsigned];  // multicast frames whose open SOP test was taken as admitted
  int rc_tests_ex, rc_decided_ex, rc_open, rc_open_admit, rc_open_refuse, rc_open_mc, rc_polls;
  int mc_node_refused;  // copies refused by the node test (C[q] at alpha x free nodes)
  longint mc_node_refused_first, mc_node_refused_last;
  int mc_dt_drops;  // multicast frames dropped at SOP by DT_LIMIT
  int mc_full_job, mc_full_pkt;  // MC_FULL by the job FIFO, by the packet table
  int ecn_marks_uc, ecn_marks_mc;  // frames and copies enqueued with the CE request
  string copy_seen[longint];  // what each refused copy's check saw, by key (diagnostics)
  int copy_close_calls;  // copy checks within the packet's cells of the U[q] limit, or
                         // with C[q] one below a node or entry limit

  // --- errors found by the model itself ---
  string errors[$];

  // +MODEL_TRACE=<from>:<to> prints the model's events of those adm cycles (debug)
  longint trace_from = -1, trace_to = -1;

  // --- PFC watchdog (stf_wd_model; methods in the block "PFC watchdog" below) ---
  stf_wd_model wd;
  logic [NUM_PORTS-1:0][NUM_TC-1:0] wd_pause;  // i_pfc_pause of the cycle, set by the env
  longint wd_xoff_hold;  // XOFF not checked before this cycle: drain release time unknown
  longint wd_pg_hold[NUM_PORTS][NUM_TC];  // the same per PG of a drained frame
  int wd_ll_held;  // lossless cells drained within the hold: LL_USED of the block above ours
  int wd_drained_cells;
  // Queues drained at a storm entry whose cells the block may still hold (the free-cell
  // check reads their QDEPTH), and a count of drains to detect one between its reads
  bit wd_drain_q[NUM_UC_QUEUES];
  int wd_drain_seq;
  stf_exp wd_drained_key[longint];  // frames drained at a storm entry (a cut may take them)

  // --- port drain (interface specification, Egress and Lags) ---
  // A disabled port's frames wait in dq, per queue in queue order, their charges held until
  // the block's drain releases them. The ports do not show the drain: the environment reads
  // QDEPTH of each queue held (drain_observe), and as the drain takes a queue's frames in
  // order, the frames released are the queue's first ones whose cells QDEPTH no longer
  // holds. A frame read for sending before the write may still leave whole (drain_whole).
  // Frames still held when the port is enabled again go back to their queue, flagged in
  // drain_reenabled: each is sent or was drained, told apart by egress order and QDEPTH.
  // XOFF while charges are held lies between two relays: the model's (every held charge
  // still in) and xoff_lo (every held charge out); drain_check says how a PG is checked.
  // QDEPTH of a held queue is read from its first frame's earliest release, and from
  // DRAIN_SETTLE cycles after the write in any case; +DRAIN_POLL_LATE=1 reads only from
  // then (a probe: more SHFREE tests left open)
  localparam int DRAIN_SETTLE = 300;
  bit drain_poll_late;
  localparam byte DC_EXACT = 0, DC_BOUNDS = 1, DC_ANY = 2;
  stf_exp dq[NUM_QUEUES][$];
  int dq_frames;
  longint dq_from[NUM_PORTS];  // first QDEPTH read of the port's drain
  longint dq_write[NUM_PORTS];  // cycle of the port's last disable
  int whole_cells[NUM_PORTS];  // cells of frames sent whole since the port's disable
  bit whole_any[NUM_PORTS];  // a frame sent whole since the port's disable
  bit drain_reenabled[longint];
  bit xoff_lo[NUM_PORTS][NUM_TC];
  longint xoff_lo_changed[NUM_PORTS][NUM_TC];
  // upper relay with the open buckets' cells in LOSSLESS (their PGs are not checked)
  bit xoff_hi2[NUM_PORTS][NUM_TC];
  longint xoff_hi2_changed[NUM_PORTS][NUM_TC];
  byte drain_check[NUM_PORTS][NUM_TC];
  bit drain_active;  // held charges, re-enabled frames or relays apart
  // lossless frames whose bucket the held charges leave open (XOFF differs between the
  // relays at their SOP decision): PG by frame id, until their release
  int drain_ambig_pg[int unsigned];
  int drain_ambig_cells[int unsigned];
  stf_frame drain_ambig_f[int unsigned];
  int dr_bucket_resolved, dr_bucket_flipped;
  // figures for the report
  longint drain_bound_cycles, drain_any_cycles;  // PG-cycles checked between bounds / not at all
  int drain_polls, drain_unresolved, drain_released, drain_whole_frames, drain_resent;
  int drain_ambig_buckets, drain_sop_close;
  int drain_early_ok;  // releases seen by QDEPTH, each checked against its earliest cycle
  longint drain_worst;  // most cycles from a disable write to a release seen
  // SHFREE tests a held drain leaves open (Lags: between its earliest release and the
  // QDEPTH read that shows it). Each test is decided again with every held charge that may
  // have left taken out, and the cells of the open admissions below too; one that admits
  // only then is taken as admitted and resolved by a QDEPTH read of its queue (dr_probe_*),
  // a later frame of its queue leaving first, or its egress. A refusal is undone.
  int shfree_dhi_hist[HIST];  // SHFREE with those charges out, rc_lo's excess
  // SHFREE with the open buckets' cells in both pools (a lossless frame whose bucket the
  // drain left open may be in the other one): a test it refuses and the model admits is open too
  int shfree_dlo_hist[HIST];
  int dr_q_out[NUM_QUEUES];  // U[q] - Umin[q] cells those charges hold
  int dr_mc_out;  // MC_USED cells of packets whose copies left are all held, may have left
  int u_end[NUM_QUEUES];  // U[q] at the end of the last adm cycle
  int u_dec_seq[NUM_QUEUES];  // adm cycles in which U[q] fell
  int dr_open_tests, dr_open_admit, dr_open_refuse, dr_open_egress, dr_open_order;
  int dr_open_mc, dr_open_minonly, dr_open_reason, dr_open_lost, dr_probes, dr_probe_miss;
  stf_frame dr_reason_q[$];  // open drain admissions dropped at EOP, fate not yet read
  longint dt_changed_at;  // last adm cycle DROP[DT_LIMIT] moved in the model
  int dt_cnt_end;
  int dr_reason_reads, dr_reason_sop, dr_reason_eop, dr_reason_miss;
  // A drained lossless frame's release takes min(HR, cells) from HEADROOM as HR stood in its
  // cycle, which QDEPTH does not show: while the HEADROOM share is open (its PG's HR moved
  // in the window) the model applies the share at the QDEPTH read, and PG_CELLS of the PG
  // (dr_split_*) gives the block's; per PG: shares applied, least and most the block took
  bit dr_split[NUM_PORTS][NUM_TC];
  int dr_split_applied[NUM_PORTS][NUM_TC], dr_split_lo[NUM_PORTS][NUM_TC], dr_split_hi[NUM_PORTS][NUM_TC];
  int hr_end[NUM_PORTS][NUM_TC];
  int hr_dec_seq[NUM_PORTS][NUM_TC];
  int dr_splits, dr_split_exact, dr_split_fixed, dr_split_probes, dr_split_miss;

  function new();
    string arg;
    mc_rep_start = MC_REP_START;
    mc_sh_lag = MC_SH_LAG;
    void'($value$plusargs("MC_REP_START=%d", mc_rep_start));
    void'($value$plusargs("MC_SH_LAG=%d", mc_sh_lag));
    mc_node_take_lag = 2;
    mc_node_ret_lag = MC_NODE_RET_LAG;
    void'($value$plusargs("MC_NODE_TAKE_LAG=%d", mc_node_take_lag));
    void'($value$plusargs("MC_NODE_RET_LAG=%d", mc_node_ret_lag));
    mc_u_lag = MC_U_LAG;
    void'($value$plusargs("MC_U_LAG=%d", mc_u_lag));
    void'($value$plusargs("DRAIN_POLL_LATE=%d", drain_poll_late));
    mc_end_lag = MC_NOCOPY_BASE + 1 - mc_rep_start;
    reset();
    if ($value$plusargs("MODEL_TRACE=%s", arg)) begin
      int colon = -1;
      for (int i = 0; i < arg.len(); i++) if (arg[i] == ":") colon = i;
      if (colon > 0) begin
        trace_from = arg.substr(0, colon - 1).atoi();
        trace_to = arg.substr(colon + 1, arg.len() - 1).atoi();
      end
    end
  endfunction

  function bit tracing();
    return adm_cycle >= trace_from && adm_cycle <= trace_to;
  endfunction

  // ===================================================================== registers

  // Kind of register at an address: 0 unmapped, 1 RW, 2 RO, 3 W1C, 4 reserved (reads 0).
  // mask: bits that read back what was written; rst: reset value.
  // Pool, threshold and depth fields are log2(NC) + 1 bits; bits above read 0, not stored
  localparam bit [31:0] CELL_FIELD_MASK = 2 * NUM_CELLS - 1;

  function int reg_info(int addr, output bit [31:0] mask, output bit [31:0] rst);
    addr = addr & 'hFFFC;
    mask = '0;
    rst  = '0;
    case (addr)
      'h0000: begin
        rst = 32'h5354_4D01;
        return 2;
      end
      'h0004: begin
        rst = build_id();
        return 2;
      end
      'h0008: begin
        mask = 32'h3;
        rst  = 32'h3;
        return 1;
      end
      'h000C: return 2;
      'h0010: return 3;
      'h0014: begin
        mask = 32'hFF;
        return 1;
      end
      'h0018: begin
        mask = {NUM_PORTS{1'b1}};
        rst  = mask;
        return 1;
      end
      'h001C: begin
        mask = 32'hFF;
        rst  = DEF_LOSSLESS_TC;
        return 1;
      end
      'h0020: begin
        for (int k = 0; k < NUM_TC; k++) begin
          mask |= ((1 << QPP_W) - 1) << (3 * k);
          rst |= ((k * QUEUES_PER_PORT) / NUM_TC) << (3 * k);
        end
        return 1;
      end
      'h0024: begin
        mask = 32'hFF;
        rst  = 32'hF0;
        return 1;
      end
      'h0028: begin
        mask = 32'hF;
        return 1;
      end
      'h002C: begin
        mask = 32'h1FF;
        rst  = 193;
        return 1;
      end
      'h0030: begin
        mask = CELL_FIELD_MASK;
        rst  = NUM_CELLS / 8;
        return 1;
      end
      'h0034: begin
        mask = CELL_FIELD_MASK;
        rst  = def_hr_pool();
        return 1;
      end
      'h0038: begin
        mask = CELL_FIELD_MASK;
        rst  = NUM_CELLS / 64;
        return 1;
      end
      'h0080: begin
        rst = reset_shfree();
        return 2;
      end
      'h0084, 'h0088, 'h008C, 'h0090, 'h0094, 'h0098, 'h009C: return 2;
      'h00A0: begin
        mask = 32'h0000_FF07;
        return 1;
      end
      'h00B0, 'h00B4, 'h00B8, 'h00BC: begin
        mask = 32'hFFFF;
        rst  = LFSR_RESET + (addr - 'h00B0) / 4;
        return 1;
      end
      'h3340, 'h3344, 'h3348, 'h334C, 'h3350, 'h3354, 'h3358, 'h335C, 'h3360, 'h3364: return 2;
      default: ;
    endcase
    if (addr >= 'h0040 && addr < 'h0060) begin
      mask = CELL_FIELD_MASK;
      rst  = NUM_CELLS / 128;
      return 1;
    end
    if (addr >= 'h0060 && addr < 'h0080) begin
      mask = CELL_FIELD_MASK;
      rst  = NUM_CELLS / 256;
      return 1;
    end
    if (addr >= 'h0100 && addr < 'h0180) begin
      int p = (addr - 'h0100) / 'h40;
      int s = ((addr - 'h0100) % 'h40) / 4;
      if (p < NUM_PIPES && s < 2 * PORTS_PER_PIPE) begin
        mask = (1 << PPORT_W) - 1;
        rst  = s % PORTS_PER_PIPE;
        return 1;
      end
      return 0;
    end
    if (addr >= 'h0200 && addr < 'h0200 + 4 * NUM_PORTS) begin
      mask = 32'hFF;
      rst  = DEF_CREDIT;
      return 1;
    end
    if (addr >= 'h0400 && addr < 'h0500) return wd.reg_info(addr, mask, rst);
    if (addr >= 'h4000 && addr < 'h5000) return shp_reg_info(addr, mask, rst);
    if (addr >= 'h1000 && addr < 'h1000 + 'h10 * NUM_QUEUES) begin
      int qq = (addr - 'h1000) / 'h10;
      case (addr % 'h10)
        0: mask = 32'h1F;  // bit 5 (ECN enable) removed with ECN_TH
        4: begin
          mask = (qq < NUM_UC_QUEUES) ? CELL_FIELD_MASK : 32'h0;
          rst  = reset_qmin(qq);
        end
        8: begin
          mask = 32'hFFFF;
          rst  = MAX_FRAME_BYTES;
        end
        default: return 0;  // ECN_TH removed: outside the map
      endcase
      return 1;
    end
    if (addr >= 'h5000 && addr < 'h6000) return wred_reg_info(addr, mask, rst);
    if (addr >= 'h2000 && addr < 'h2000 + 4 * NUM_QUEUES) return 2;
    if (addr >= 'h2800 && addr < 'h2800 + 'h10 * NUM_QUEUES) return 4;
    if (addr >= 'h3000 && addr < 'h3000 + 'h10 * NUM_PORTS && (addr % 'h10) < 'hC) return 2;
    if (addr >= 'h3200 && addr < 'h3200 + 4 * NUM_DROP_REASONS) return 2;
    if (addr >= 'h3300 && addr < 'h3320) return 2;
    if (addr >= 'h3320 && addr < 'h3330) return 2;
    return stat_reg_info(addr);
  endfunction

  function bit [31:0] build_id();
    return 32'($clog2(PORTS_PER_PIPE)) | (32'(QUEUES_PER_PORT) << 4) | (32'(NUM_BANKS) << 8) |
        (32'($clog2(NUM_CELLS)) << 12) | (32'(NUM_PIPES) << 17);
  endfunction

  // min(NPORT x 2 x 193, 2 x NC / 5, room): room leaves SHFREE two 72-cell frames a port
  function int def_hr_pool();
    int full = NUM_PORTS * 2 * 193;
    int cap = (2 * NUM_CELLS) / 5;
    int rsv = 0;
    int room;
    for (int qq = 0; qq < NUM_UC_QUEUES; qq++) rsv += reset_qmin(qq);
    room = NUM_CELLS - NUM_CELLS / 8 - rsv - SKID - NUM_PORTS * 2 * 72;
    if (cap < full) full = cap;
    return (room < full) ? room : full;
  endfunction

  // MIN_RSV rule: QMIN resets to 0 for a unicast queue the reset TC_QMAP feeds only from
  // TCs of the reset LOSSLESS_TC, 8 for the others
  function int reset_qmin(int qq);
    bit fed = 0, lossy = 0;
    if (qq >= NUM_UC_QUEUES) return 0;
    for (int tc = 0; tc < NUM_TC; tc++)
    if ((tc * QUEUES_PER_PORT) / NUM_TC == qq % QUEUES_PER_PORT) begin
      fed = 1;
      if (!DEF_LOSSLESS_TC[tc]) lossy = 1;
    end
    return (fed && !lossy) ? 0 : 8;
  endfunction

  function int reset_shfree();
    int rsv = 0;
    for (int qq = 0; qq < NUM_UC_QUEUES; qq++) rsv += reset_qmin(qq);
    return NUM_CELLS - NUM_CELLS / 8 - def_hr_pool() - rsv - SKID;
  endfunction

  function bit [31:0] reg_value(int addr);
    bit [31:0] mask, rst;
    addr = addr & 'hFFFC;
    if (addr >= 'h00B0 && addr <= 'h00BC) return 32'(lfsr[(addr-'h00B0)/4]);  // live state
    if (regs.exists(addr)) return regs[addr];
    void'(reg_info(addr, mask, rst));
    return rst;
  endfunction

  // A register write as the block sees it; updates the configuration the model uses
  function void reg_write(int addr, bit [31:0] data, bit [3:0] strb);
    bit [31:0] mask, rst, old, bytes;
    int kind;
    int ll_was[QM_LL_SLOTS];
    int ll_now[QM_LL_SLOTS];
    addr = addr & 'hFFFC;
    kind = reg_info(addr, mask, rst);
    if (kind == 5) stat_wm_write(addr);
    if (kind == 2) stat_cnt_write(addr, data);
    if (kind != 1) return;
    old = reg_value(addr);
    for (int b = 0; b < 4; b++) bytes[b*8+:8] = strb[b] ? 8'hFF : 8'h00;
    if (write_refused(addr, ((old & ~bytes) | (data & bytes)) & mask)) return;
    if (addr >= 'h00B0 && addr <= 'h00BC) begin
      lfsr_write((addr - 'h00B0) / 4, 16'(((old & ~bytes) | (data & bytes)) & mask));
      return;
    end
    if (addr == 'h001C || addr == 'h0020) ll_slots(ll_was);
    regs[addr] = ((old & ~bytes) | (data & bytes)) & mask;
    apply_regs();
    if (addr >= 'h0400 && addr < 'h0410) wd_reg_written(addr);
    if (addr == 'h001C || addr == 'h0020) begin
      ll_slots(ll_now);
      if (ll_now != ll_was) wd.lossless_changed(adm_cycle);
    end
    if (addr == 'h0018) begin
      port_en_rep_old = old[NUM_PORTS-1:0];
      port_en_w = adm_cycle;  // the access phase's edge: the last step was at w
      foreach (uc_sop_first[i])
        if (old[i] != port_en[i] && uc_sop_first[i] == port_en_w - 1) pe_sop_old++;
      if (tracing()) $display("MT %0d PORT_EN 0x%0h (was 0x%0h)", adm_cycle, port_en, old[NUM_PORTS-1:0]);
      drain_disabled(old[NUM_PORTS-1:0] & ~port_en);
      drain_reenable(~old[NUM_PORTS-1:0] & port_en);
    end
  endfunction

  // Frames queued to a port that is disabled are drained, not sent; a unicast frame counts
  // as DRAIN_DISABLED, a multicast copy is not a frame drop. Counted at the write (undone
  // for a frame that is sent after all), released when the block's drain releases it.
  function void drain_disabled(bit [NUM_PORTS-1:0] ports);
    for (int p = 0; p < NUM_PORTS; p++) begin
      int qs[$];
      if (!ports[p]) continue;
      if (dq_frames == 0 && !drain_active) begin
        xoff_lo  = xoff;
        xoff_hi2 = xoff;
      end
      dq_from[p] = adm_cycle + DRAIN_SETTLE;
      dq_write[p] = adm_cycle;
      whole_cells[p] = 0;
      whole_any[p] = 0;
      for (int k = 0; k < QUEUES_PER_PORT; k++) qs.push_back(p * QUEUES_PER_PORT + k);
      for (int k = 0; k < MC_QUEUES_PER_PORT; k++)
      qs.push_back(NUM_UC_QUEUES + p * MC_QUEUES_PER_PORT + k);
      foreach (qs[k]) begin
        int qq = qs[k];
        while (q[qq].size() > 0) drain_take(q[qq].pop_front());
      end
    end
  endfunction

  // A held frame taken by a port's drain
  function void drain_take(stf_exp e);
    longint kk = key(e.port, e.frame.id);
    stf_exp prev = (dq[e.queue].size() > 0) ? dq[e.queue][$] : null;
    by_key.delete(kk);
    drained_key[kk] = e;
    queued_frames--;
    if (e.copy) e.frame.rc_late = 1;  // its packet's release: seen by QDEPTH, after the block's
    // at the write from w + 2; enqueued after it, not before its enqueue
    e.dr_avail = max2l(dq_write[e.port] + 2, adm_cycle);
    e.dr_known = !drain_reenabled.exists(kk);
    drain_earliest(e, prev);
    if (tracing())
      $display("MT %0d drain holds id %0d port %0d queue %0d cells %0d PG %0d/%0d%s, earliest release %0d",
               adm_cycle, e.frame.id, e.port, e.queue, drain_cells(e), e.frame.sb.src, e.frame.sb.tc,
               e.copy ? " copy" : (!e.frame.lossless ? "" : (e.frame.hr_bucket ? " HEADROOM" : " LOSSLESS")),
               e.dr_min);
    dq[e.queue].push_back(e);
    dq_frames++;
    drain_active = 1;
    // held since an earlier disable: counted as drained then
    if (drain_reenabled.exists(kk)) begin
      drain_reenabled.delete(kk);
      return;
    end
    drain_count(e, 1);
  endfunction

  function longint max2l(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  // Earliest drain cycles of held frame e behind prev in its queue (interface specification,
  // Port drain, no wait). A queue drains in order, whatever the port's order across its
  // queues, so the chain of its own queue is a lower bound. A queue's first held frame may
  // be the port's frame in progress at the write: one cell left, read from w + 2. Behind it:
  // dequeue after the last read grant of the frame before, a first grant a cycle later (at
  // the least), 7 cycles a cell, the last grant after the frame before's last return,
  // return 6 after the grant, release r + 2 (copy r + 1), releases in order.
  function void drain_earliest(stf_exp e, stf_exp prev);
    int n = (drain_cells(e) > 0) ? drain_cells(e) : 1;
    longint grant;
    if (prev == null || !prev.dr_known) begin
      e.dr_grant_last = e.dr_avail;
      e.dr_ret = e.dr_grant_last + 6;
      e.dr_min = e.dr_ret + (e.copy ? 1 : 2);
    end else begin
      grant = max2l(e.dr_avail, prev.dr_grant_last + 1) + 1;
      e.dr_grant_last = max2l(grant + 7 * (n - 1), prev.dr_ret + 1);
      e.dr_ret = e.dr_grant_last + 6;
      e.dr_min = max2l(e.dr_ret + (e.copy ? 1 : 2), prev.dr_min);
    end
    if (!e.dr_known) e.dr_min = 0;  // its drain may have run since an earlier disable
  endfunction

  // Earliest cycles of queue qq's held frames again (a frame left it other than by the drain)
  function void drain_rechain(int qq);
    foreach (dq[qq][i]) drain_earliest(dq[qq][i], (i > 0) ? dq[qq][i-1] : null);
  endfunction

  // A held frame the drain may have released by now: its earliest release has come
  function bit drain_may_release(stf_exp e);
    return !e.dr_known || adm_cycle >= e.dr_min;
  endfunction

  function void drain_count(stf_exp e, int n);
    int len = stat_len(e.frame);
    if (e.copy) begin
      copies_drained += n;
    end else begin
      drop_cnt[DR_DRAIN_DISABLED] += n;
      drop_frames[e.frame.sb.src] += n;
      frames_drained += n;
      p_cnt[e.frame.sb.src][PK_DROP_FRAMES] += n;
      p_cnt[e.frame.sb.src][PK_DROP_BYTES] += n * len;
    end
    stat_q(e.queue, QK_DROP_FRAMES, n);
    stat_q(e.queue, QK_DROP_BYTES, n * len);
  endfunction

  // Cells a held frame keeps in U[q]
  function int drain_cells(stf_exp e);
    return e.copy ? e.frame.cells_stored() : e.frame.charged;
  endfunction

  // The block's drain released e: its charge leaves two adm cycles later
  function void drain_release(stf_exp e);
    stf_event ev = new();
    longint kk = key(e.port, e.frame.id);
    drained_key.delete(kk);
    ev.exp_entry = e;
    ev.at = adm_cycle;
    insert_event(rel_q, ev);
    drain_released++;
    if (adm_cycle - dq_write[e.port] > drain_worst) drain_worst = adm_cycle - dq_write[e.port];
    if (tracing()) $display("MT %0d drain release id %0d port %0d queue %0d", adm_cycle, e.frame.id, e.port, e.queue);
  endfunction

  // Port enabled again: frames still held go back to the head of their queue; each was
  // drained or is sent normally (a frame the drain had taken drains to its end)
  function void drain_reenable(bit [NUM_PORTS-1:0] ports);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!ports[p]) continue;
      for (int qq = 0; qq < NUM_QUEUES; qq++) begin
        if (dq[qq].size() == 0 || dq[qq][0].port != p) continue;
        for (int i = dq[qq].size() - 1; i >= 0; i--) begin
          stf_exp e = dq[qq][i];
          longint kk = key(e.port, e.frame.id);
          if (tracing())
            $display("MT %0d re-enable id %0d port %0d queue %0d cells %0d, earliest release %0d (known %0d)",
                     adm_cycle, e.frame.id, e.port, qq, drain_cells(e), e.dr_min, e.dr_known);
          q[qq].push_front(e);
          by_key[kk] = e;
          drained_key.delete(kk);
          drain_reenabled[kk] = 1;
          queued_frames++;
          dq_frames--;
        end
        dq[qq].delete();
      end
    end
  endfunction

  // The frames QDEPTH may still count: the held ones of a disabled port, or the re-enabled
  // ones at the head of the queue
  function void drain_held(int qq, output stf_exp held[$]);
    held.delete();
    if (dq[qq].size() > 0) begin
      held = dq[qq];
      return;
    end
    foreach (q[qq][i]) begin
      if (!drain_reenabled.exists(key(q[qq][i].port, q[qq][i].frame.id))) break;
      held.push_back(q[qq][i]);
    end
  endfunction

  // A queue whose QDEPTH the environment should read now
  function bit drain_poll_due(int qq);
    stf_exp held[$];
    int sum = 0;
    if (dq[qq].size() > 0)
      return adm_cycle >= dq_from[dq[qq][0].port] || (!drain_poll_late && drain_may_release(dq[qq][0]));
    if (q[qq].size() == 0 || !drain_reenabled.exists(key(q[qq][0].port, q[qq][0].frame.id)))
      return 0;
    drain_held(qq, held);
    foreach (held[i]) sum += drain_cells(held[i]);
    return sum == u[qq];
  endfunction

  // QDEPTH[qq] read as depth: the first k held frames whose release leaves the model's
  // U[qq] at depth are released (none when no k matches: counted, read again). A queue of
  // a port enabled again is read only while it holds nothing else (egress order resolves
  // the rest); u_before: U[qq] when the read began, which must not have moved.
  function void drain_observe(int qq, int depth, int u_before);
    stf_exp held[$];
    int rem = u[qq];
    int k = 0;
    int sum = 0;
    drain_held(qq, held);
    foreach (held[i]) sum += drain_cells(held[i]);
    if (u[qq] != u_before || (dq[qq].size() == 0 && sum != u[qq])) return;
    drain_polls++;
    while (k < held.size() && rem > depth) rem -= drain_cells(held[k++]);
    if (rem != depth) begin
      drain_unresolved++;
      if (tracing()) $display("MT %0d drain poll queue %0d QDEPTH %0d, model U %0d: no match", adm_cycle, qq, depth, u[qq]);
      return;
    end
    for (int i = 0; i < k; i++) begin
      stf_exp e = held[i];
      longint kk = key(e.port, e.frame.id);
      if (dq[qq].size() > 0) begin
        if (!drain_may_release(e))
          errors.push_back($sformatf(
                           "QDEPTH[%0d] read at %0d shows frame id %0d (port %0d, %0d cells) released by the port drain, earliest %0d (disable at %0d)",
                           qq, adm_cycle, e.frame.id, e.port, drain_cells(e), e.dr_min, dq_write[e.port]));
        drain_early_ok++;
        void'(dq[qq].pop_front());
        dq_frames--;
      end else begin
        void'(q[qq].pop_front());
        by_key.delete(kk);
        drain_reenabled.delete(kk);
        queued_frames--;
      end
      drain_release(e);
    end
  endfunction

  // A held frame left whole at egress: the whole-frame rule (read for sending before the
  // write: first held frame of its queue, at most the port's credits in cells since the
  // disable). Returns it, put back for egress, or null with the reason.
  function stf_exp drain_whole(int port, int unsigned id, longint first_taken, output string why);
    stf_exp e = drained_key[key(port, id)];
    why = "";
    if (dq[e.queue].size() == 0 || dq[e.queue][0] != e) begin
      int idx[$];
      idx = dq[e.queue].find_first_index(x) with (x == e);
      if (idx.size() == 0) why = "released by the drain already (QDEPTH)";
      else why = $sformatf("frame id %0d is ahead of it in queue %0d", dq[e.queue][0].frame.id, e.queue);
      return null;
    end
    // the frame in progress at the write (first beat before it) may be sent whole; the
    // ones after it were read ahead, within the port's credits
    if (first_taken <= dq_write[port]) begin
      if (whole_any[port]) begin
        why = $sformatf("first beat at %0d, before the write at %0d, after another whole frame",
                        first_taken, dq_write[port]);
        return null;
      end
    end else if (whole_cells[port] + e.frame.nbeats() > credit_init[port]) begin
      why = $sformatf("%0d cells sent whole since the disable, %0d more, credits %0d", whole_cells[port],
                      e.frame.nbeats(), credit_init[port]);
      return null;
    end else begin
      whole_cells[port] += e.frame.nbeats();
    end
    whole_any[port] = 1;
    e.frame.dr_hr_min = -1;  // sent: an egress release
    void'(dq[e.queue].pop_front());
    drain_rechain(e.queue);  // the frames behind it wait for no drain of it
    dq_frames--;
    drained_key.delete(key(port, id));
    drain_count(e, -1);
    by_key[key(port, id)] = e;
    q[e.queue].push_front(e);
    queued_frames++;
    drain_whole_frames++;
    return e;
  endfunction

  // Egress of e: re-enabled frames ahead of it in its queue were drained; e itself, if
  // re-enabled, is sent after all
  function void drain_egress(stf_exp e);
    longint kk = key(e.port, e.frame.id);
    int qq = e.queue;
    if (!drain_active) return;
    while (q[qq].size() > 0 && q[qq][0] != e &&
           drain_reenabled.exists(key(q[qq][0].port, q[qq][0].frame.id))) begin
      stf_exp d = q[qq].pop_front();
      longint dk = key(d.port, d.frame.id);
      by_key.delete(dk);
      drain_reenabled.delete(dk);
      queued_frames--;
      drain_release(d);
    end
    if (drain_reenabled.exists(kk)) begin
      drain_reenabled.delete(kk);
      drain_count(e, -1);
      e.frame.dr_hr_min = -1;  // sent: an egress release
      drain_resent++;
    end
  endfunction

  // A lossy SOP decision a held drain could turn: its DT margin within alpha times the
  // SHARED cells held (diagnostics: counted, not resolved)
  function bit drain_sop_open(int qq, int sh, int margin);
    int held_sh = 0;
    for (int k = 0; k < NUM_UC_QUEUES; k++)
    foreach (dq[k][i])
    if (!dq[k][i].copy && !dq[k][i].frame.lossless && drain_may_release(dq[k][i]))
      held_sh += dq[k][i].frame.charged - dq[k][i].frame.cnt_a;
    return held_sh > 0 && margin > 0 - (scaled(alpha[qq], sh + held_sh) - scaled(alpha[qq], sh)) && margin <= 0;
  endfunction

  function string drain_report();
    return {$sformatf(
        "DRAIN open SHFREE tests %0d: %0d admitted, %0d refused (undone), %0d confirmed at egress, %0d refused by queue order; %0d QDEPTH probes (%0d matching no single outcome); multicast SOP taken as admitted %0d; left as decided with the charges in: %0d MIN-only, %0d with a WRED drop verdict; %0d left the queues unresolved\n",
        dr_open_tests, dr_open_admit, dr_open_refuse, dr_open_egress, dr_open_order, dr_probes, dr_probe_miss,
        dr_open_mc, dr_open_minonly, dr_open_reason, dr_open_lost), $sformatf(
        "DRAIN open admissions dropped at EOP: %0d DROP[DT_LIMIT] reads (%0d telling no outcome), %0d refused at SOP, %0d kept to their EOP reason, %0d left\n",
        dr_reason_reads, dr_reason_miss, dr_reason_sop, dr_reason_eop, dr_reason_q.size()), $sformatf(
        "DRAIN lossless releases %0d: HEADROOM share known %0d, open %0d (%0d corrected); open buckets read from PG_CELLS %0d (%0d in the other bucket); %0d PG_CELLS reads, %0d matching no single outcome\n",
        dr_splits, dr_split_exact, dr_splits - dr_split_exact, dr_split_fixed, dr_bucket_resolved, dr_bucket_flipped,
        dr_split_probes, dr_split_miss), $sformatf(
        "DRAIN %0d QDEPTH reads (%0d matching no release), %0d frames released by the port drain (latest %0d cycles after the write; %0d seen by QDEPTH, none before its earliest cycle), %0d sent whole after the write, %0d sent after a re-enable; o_pfc_xoff between bounds %0d PG-cycles, unchecked %0d PG-cycles (%0d lossless frames whose bucket the drain left open); %0d lossy SOP decisions a held drain could turn",
        drain_polls, drain_unresolved, drain_released, drain_worst, drain_early_ok, drain_whole_frames, drain_resent,
        drain_bound_cycles, drain_any_cycles, drain_ambig_buckets, drain_sop_close)};
  endfunction

  // Once a cycle, after its SHFREE: SHFREE, U[q] - Umin[q] and MC_USED with every held
  // charge the drain may have released taken out (a queue releases in order, a packet with
  // its last copy once replication has ended), and the open admissions' cells with them
  function void dr_update();
    int sh_gain = 0;
    int ll_out = 0;
    int umin_out[int];
    int pkt_held[int unsigned];
    stf_frame pkt_of[int unsigned];
    int rsv = min_rsv;
    int base;
    dr_q_out = '{default: 0};
    dr_mc_out = 0;
    shfree_dlo_hist[adm_cycle%HIST] = shfree();
    if (drain_ambig_f.size() > 0) begin
      int amb = 0;
      foreach (drain_ambig_f[id]) amb += drain_ambig_f[id].charged;
      shfree_dlo_hist[adm_cycle%HIST] = clamp0(
          shfree_base() + max2(ll_pool, ll_used) + max2(hr_pool, hr_used) - max2(ll_pool, ll_used + amb) -
          max2(hr_pool, hr_used + amb) - clamp0(rc_lo - RECLAIM_ALLOW));
      if (shfree_dlo_hist[adm_cycle%HIST] > shfree()) shfree_dlo_hist[adm_cycle%HIST] = shfree();
    end
    if (!drain_active && rc_open_uc.size() + rc_open_cpy.size() == 0) begin
      shfree_dhi_hist[adm_cycle%HIST] = shfree();
      return;
    end
    for (int qq = 0; qq < NUM_QUEUES; qq++) begin
      stf_exp held[$];
      drain_held(qq, held);
      foreach (held[i]) begin
        stf_exp e = held[i];
        if (!drain_may_release(e)) break;
        if (e.copy) begin
          if (!pkt_held.exists(e.frame.id)) pkt_held[e.frame.id] = 0;
          pkt_held[e.frame.id]++;
          pkt_of[e.frame.id] = e.frame;
          continue;
        end
        if (e.frame.lossless) begin
          ll_out += e.frame.charged;
        end else begin
          sh_gain += e.frame.charged - e.frame.cnt_a;
          if (!umin_out.exists(qq)) umin_out[qq] = 0;
          umin_out[qq] += e.frame.cnt_a;
          dr_q_out[qq] += e.frame.charged - e.frame.cnt_a;
        end
      end
    end
    foreach (pkt_held[id])
    if (pkt_held[id] == pkt_of[id].copies_left && pkt_of[id].rep_end >= 0) begin
      sh_gain += pkt_of[id].charged;
      dr_mc_out += pkt_of[id].charged;
    end
    foreach (rc_open_uc[i])
    if (rc_open_uc[i].dr_open) begin
      stf_frame f = rc_open_uc[i];
      sh_gain += f.charged - f.cnt_a;
      dr_q_out[f.queue] += f.charged - f.cnt_a;
      if (!umin_out.exists(f.queue)) umin_out[f.queue] = 0;
      umin_out[f.queue] += f.cnt_a;
    end
    foreach (rc_open_cpy[i]) if (rc_open_cpy[i].dr_open) dr_q_out[rc_open_cpy[i].queue] += rc_open_cpy[i].frame.cells_stored();
    foreach (umin_out[qq]) rsv -= min_space(qq) - max2(qmin[qq], umin[qq] - umin_out[qq]);
    base = NUM_CELLS - max2(ll_pool, ll_used - ll_out) - max2(hr_pool, clamp0(hr_used - ll_out)) - rsv -
        (shared_used - sh_gain) - leaked - SKID;
    shfree_dhi_hist[adm_cycle%HIST] = max2(shfree(), clamp0(base - clamp0(rc_lo - RECLAIM_ALLOW)));
  endfunction

  // A SHFREE test the model refuses: would it admit with the held charges out?
  function bit dr_admits(int k, int used_out, longint at);
    return used_out < scaled(k, shfree_dhi_hist[at%HIST]);
  endfunction

  // A SHFREE test the model admits: would it refuse with the open buckets' cells in both pools?
  function bit dr_refuses(int k, int used, longint at);
    return used >= scaled(k, shfree_dlo_hist[at%HIST]);
  endfunction

  // Cells each open drain admission of queue qq holds in U[qq] (none: not worth a probe);
  // a queue with held drain frames of its own is not probed
  function void dr_probe_ents(int qq, output stf_frame fs[$], output int cells[$]);
    stf_exp held[$];
    fs.delete();
    cells.delete();
    drain_held(qq, held);
    if (held.size() > 0) return;
    foreach (rc_open_uc[i])
    if (rc_open_uc[i].dr_open && rc_open_uc[i].queue == qq && rc_open_uc[i].sop_admit) begin
      fs.push_back(rc_open_uc[i]);
      cells.push_back(rc_open_uc[i].charged);
    end
    foreach (rc_open_cpy[i])
    if (rc_open_cpy[i].dr_open && rc_open_cpy[i].queue == qq) begin
      bit pending = 0;
      foreach (cpy_q[k]) if (cpy_q[k].exp_entry.frame == rc_open_cpy[i].frame && cpy_q[k].exp_entry.queue == qq) pending = 1;
      fs.push_back(rc_open_cpy[i].frame);
      cells.push_back(pending ? 0 : rc_open_cpy[i].frame.cells_stored());
    end
  endfunction

  // DROP[DT_LIMIT] worth a read: a fate to tell, counted by the block (lag 16), and no
  // DT_LIMIT fate of the model's in the 20 cycles before
  function bit dr_reason_due();
    return dr_reason_q.size() > 0 && adm_cycle >= dr_reason_q[$].eop_cycle + 24 && adm_cycle >= dt_changed_at + 20;
  endfunction

  // DROP[DT_LIMIT] read as v (no DT_LIMIT fate of the model's since the read began): k of
  // the open admissions dropped at EOP were refused at SOP; told apart when k is 0 or all
  function void dr_reason_resolve(int v);
    int k = v - drop_cnt[DR_DT_LIMIT];
    dr_reason_reads++;
    if (k != 0 && k != dr_reason_q.size()) begin
      dr_reason_miss++;
      if (tracing()) $display("MT %0d DROP[5] %0d, model %0d: %0d open fates", adm_cycle, v, drop_cnt[DR_DT_LIMIT], dr_reason_q.size());
      return;
    end
    foreach (dr_reason_q[i]) begin
      stf_frame f = dr_reason_q[i];
      if (tracing()) $display("MT %0d DROP[5] %0d: id %0d %s", adm_cycle, v, f.id, (k > 0) ? "DT_LIMIT at SOP" : f.reason.name());
      if (k > 0) begin
        drop_cnt[f.reason]--;
        drop_cnt[DR_DT_LIMIT]++;
        f.reason = DR_DT_LIMIT;
        dr_reason_sop++;
      end else begin
        dr_reason_eop++;
      end
    end
    dr_reason_q.delete();
    dt_cnt_end = drop_cnt[DR_DT_LIMIT];  // not a fate of the model's: no wait for it
  endfunction

  function bit dr_probe_due(int qq);
    stf_frame fs[$];
    int cells[$];
    int n = 0;
    if (rc_open_uc.size() + rc_open_cpy.size() == 0) return 0;
    dr_probe_ents(qq, fs, cells);
    foreach (cells[i]) n += (cells[i] > 0);
    return n > 0 && fs.size() <= 4;
  endfunction

  // U[qq] for each subset of the open admissions refused (bit i: the i-th refused)
  function void dr_probe_snap(int qq, output int vals[$], output stf_frame fs[$], output int dec);
    int cells[$];
    vals.delete();
    dr_probe_ents(qq, fs, cells);
    dec = u_dec_seq[qq];
    for (int m = 0; m < (1 << fs.size()); m++) begin
      int v = u[qq];
      foreach (cells[i]) if (m[i]) v -= cells[i];
      vals.push_back(v);
    end
  endfunction

  // QDEPTH[qq] read as depth between two snapshots (no fall of U[qq] between them, so each
  // subset's value only rose): the one subset whose range holds it is the block's outcome
  function void dr_probe_resolve(int qq, int depth, int v0[$], int v1[$], stf_frame fs[$]);
    int match = -1;
    int n = 0;
    dr_probes++;
    foreach (v0[m]) if (depth >= v0[m] && depth <= v1[m]) begin
      match = m;
      n++;
    end
    if (n != 1) begin
      dr_probe_miss++;
      if (tracing()) $display("MT %0d open probe queue %0d QDEPTH %0d: %0d outcomes match", adm_cycle, qq, depth, n);
      return;
    end
    foreach (fs[i]) begin
      if (tracing())
        $display("MT %0d open probe queue %0d QDEPTH %0d: id %0d %s", adm_cycle, qq, depth, fs[i].id,
                 match[i] ? "refused" : "admitted");
      dr_resolve(fs[i], qq, !match[i]);
    end
  endfunction

  // The block's outcome of an open drain admission of frame f (its copy in qq)
  function void dr_resolve(stf_frame f, int qq, bit admitted);
    int idx[$];
    stf_exp e = null;
    if (f.mc) begin
      idx = rc_open_cpy.find_first_index(x) with (x.frame == f && x.queue == qq);
      if (idx.size() == 0) return;
      e = rc_open_cpy[idx[0]];
      if (admitted) rc_open_cpy.delete(idx[0]);
    end else begin
      idx = rc_open_uc.find_first_index(x) with (x == f);
      if (idx.size() == 0) return;
      if (admitted) rc_open_uc.delete(idx[0]);
      foreach (q[qq][i]) if (q[qq][i].frame == f) e = q[qq][i];
      if (e == null) begin
        // not enqueued yet (before its EOP decision)
        e = new();
        e.frame = f;
        e.queue = qq;
        e.port = dest_of(f);
      end
    end
    if (admitted) begin
      dr_open_admit++;
      if (f.mc) e.dr_open = 0;
      else f.dr_open = 0;
      return;
    end
    dr_open_refuse++;
    rc_refuse(e);
  endfunction

  // Lossless frames whose bucket the held drain left open (drain_ambig), charged so far
  function void pg_probe_ents(int src, int tc, output stf_frame fs[$]);
    fs.delete();
    foreach (drain_ambig_pg[id])
    if (drain_ambig_pg[id] == src * NUM_TC + tc && drain_ambig_f[id].charged > 0) fs.push_back(drain_ambig_f[id]);
  endfunction

  // A PG whose HR the block may hold otherwise: a HEADROOM share open, or a lossless frame
  // of it charged whose bucket is open
  // A held lossless frame of the PG that the drain may have released: its HR is open too
  function bit pg_held_open(int src, int tc);
    for (int qq = 0; qq < NUM_UC_QUEUES; qq++) begin
      stf_exp held[$];
      drain_held(qq, held);
      foreach (held[i])
      if (!held[i].copy && held[i].frame.lossless && held[i].frame.sb.src == src && held[i].frame.sb.tc == tc &&
          drain_may_release(held[i]))
        return 1;
    end
    return 0;
  endfunction

  function bit pg_probe_due(output int src, output int tc);
    bit any = drain_ambig_pg.size() > 0;
    foreach (dr_split[i, g]) any |= dr_split[i][g];
    if (!any) return 0;
    foreach (dr_split[i, g]) begin
      stf_frame fs[$];
      if (!lossless_tc[g] && !dr_split[i][g]) continue;
      pg_probe_ents(i, g, fs);
      if (fs.size() > 4 || (!dr_split[i][g] && fs.size() == 0)) continue;
      if (pg_held_open(i, g)) continue;
      begin
        src = i;
        tc  = g;
        return 1;
      end
    end
    return 0;
  endfunction

  // HR of the PG for each outcome: bit j of m, the j-th open frame in the other bucket;
  // k, the k-th HEADROOM share total of an open share
  function void pg_probe_snap(int src, int tc, output int vals[$], output stf_frame fs[$], output int dec);
    int ns = dr_split[src][tc] ? dr_split_hi[src][tc] - dr_split_lo[src][tc] + 1 : 1;
    vals.delete();
    dec = hr_dec_seq[src][tc];
    pg_probe_ents(src, tc, fs);
    for (int m = 0; m < (1 << fs.size()); m++)
    for (int k = 0; k < ns; k++) begin
      int v = hr[src][tc];
      if (dr_split[src][tc]) v += dr_split_applied[src][tc] - (dr_split_lo[src][tc] + k);
      foreach (fs[j]) if (m[j]) v += fs[j].hr_bucket ? -fs[j].cnt_a : fs[j].charged;
      vals.push_back(v);
    end
  endfunction

  // PG_CELLS' HR read as hrv between two snapshots (HR did not fall between them)
  function void pg_probe_resolve(int src, int tc, int hrv, int v0[$], int v1[$], stf_frame fs[$]);
    int ns = dr_split[src][tc] ? dr_split_hi[src][tc] - dr_split_lo[src][tc] + 1 : 1;
    int match = -1;
    int n = 0;
    int m, k;
    dr_split_probes++;
    foreach (v0[x]) if (hrv >= v0[x] && hrv <= v1[x]) begin
      match = x;
      n++;
    end
    if (n != 1) begin
      dr_split_miss++;
      if (tracing()) $display("MT %0d PG_CELLS[%0d][%0d] HR %0d: %0d outcomes match", adm_cycle, src, tc, hrv, n);
      return;
    end
    m = match / ns;
    k = match % ns;
    if (dr_split[src][tc]) begin
      int d = dr_split_applied[src][tc] - (dr_split_lo[src][tc] + k);
      if (tracing())
        $display("MT %0d PG_CELLS[%0d][%0d] HR %0d: HEADROOM share %0d, %0d applied", adm_cycle, src, tc, hrv,
                 dr_split_lo[src][tc] + k, dr_split_applied[src][tc]);
      hr[src][tc] += d;
      hr_used += d;
      ll_used -= d;
      if (d != 0) dr_split_fixed++;
      dr_split[src][tc] = 0;
    end
    foreach (fs[j]) begin
      stf_frame f = fs[j];
      if (tracing())
        $display("MT %0d PG_CELLS[%0d][%0d] HR %0d: id %0d bucket %s", adm_cycle, src, tc, hrv, f.id,
                 (f.hr_bucket ^ m[j]) ? "HEADROOM" : "LOSSLESS");
      if (m[j]) begin
        // the block's XOFF at its SOP decision was the other relay's
        if (f.hr_bucket) begin
          hr[src][tc] -= f.cnt_a;
          hr_used -= f.cnt_a;
          ll_used += f.cnt_a;
          f.cnt_a = 0;
        end else begin
          hr[src][tc] += f.charged;
          hr_used += f.charged;
          ll_used -= f.charged;
          f.cnt_a = f.charged;
          if (hr[src][tc] > peak_hr[src][tc]) peak_hr[src][tc] = hr[src][tc];
        end
        f.hr_bucket = !f.hr_bucket;
        dr_bucket_flipped++;
        if (xoff[src][tc] != xoff_lo[src][tc]) begin
          xoff[src][tc] = xoff_lo[src][tc];
          xoff_changed[src][tc] = adm_cycle;
        end
      end else if (xoff_lo[src][tc] != xoff[src][tc]) begin
        xoff_lo[src][tc] = xoff[src][tc];
        xoff_lo_changed[src][tc] = adm_cycle;
      end
      dr_bucket_resolved++;
      drain_ambig_pg.delete(f.id);
      drain_ambig_cells.delete(f.id);
      drain_ambig_f.delete(f.id);
    end
    dirty = 1;
    update_xoff();
  endfunction

  // Once a cycle while a drain holds charges: the lower relay and how each PG is checked
  function void drain_bounds();
    int ph[NUM_PORTS][NUM_TC];
    int ll_all = 0, ll_amb = 0;
    bit floor_lo, floor_hi, floor_amb;
    bit apart = 0;
    drain_check = '{default: DC_EXACT};
    ph = '{default: 0};
    for (int qq = 0; qq < NUM_UC_QUEUES; qq++) begin
      stf_exp held[$];
      drain_held(qq, held);
      foreach (held[i]) begin
        stf_frame f = held[i].frame;
        // HR at the start of the next cycle, from the cycle before its earliest release
        if (f.lossless && !held[i].copy && (!held[i].dr_known || adm_cycle + 1 >= held[i].dr_min)) begin
          int h = hr[f.sb.src][f.sb.tc];
          if (f.dr_hr_min < 0 || h < f.dr_hr_min) f.dr_hr_min = h;
          if (h > f.dr_hr_max) f.dr_hr_max = h;
          if (ph[f.sb.src][f.sb.tc] > 0) f.dr_hr_multi = 1;
        end
        if (!f.lossless || !drain_may_release(held[i])) continue;
        ph[f.sb.src][f.sb.tc] += f.charged;
        ll_all += f.charged;
      end
    end
    foreach (drain_ambig_cells[id]) ll_amb += drain_ambig_cells[id];
    floor_lo = (ll_pool - (ll_used - ll_all)) < ll_floor;
    floor_hi = (ll_pool - ll_used) < ll_floor;
    floor_amb = (ll_pool - (ll_used + ll_amb)) < ll_floor;
    for (int i = 0; i < NUM_PORTS; i++)
    for (int g = 0; g < NUM_TC; g++) begin
      bit nxt = xoff_lo[i][g];
      int hr_lo = (hr[i][g] > ph[i][g]) ? hr[i][g] - ph[i][g] : 0;
      if (!lossless_tc[g]) nxt = 0;
      else if (pcnt[i][g] - hr[i][g] - ph[i][g] >= xoff_th[g] || floor_lo) nxt = 1;
      else if (hr_lo == 0 && pcnt[i][g] - ph[i][g] <= xon_th[g]) nxt = 0;
      if (nxt != xoff_lo[i][g]) begin
        if (tracing())
          $display("MT %0d XOFF[%0d][%0d] %0d without the held charges (%0d held cells of the PG, %0d lossless)",
                   adm_cycle, i, g, nxt, ph[i][g], ll_all);
        xoff_lo[i][g] = nxt;
        xoff_lo_changed[i][g] = adm_cycle;
      end
      nxt = xoff_hi2[i][g];
      if (!lossless_tc[g]) nxt = 0;
      else if (pcnt[i][g] - hr[i][g] >= xoff_th[g] || floor_amb) nxt = 1;
      else if (hr[i][g] == 0 && pcnt[i][g] <= xon_th[g] && !floor_amb) nxt = 0;
      if (nxt != xoff_hi2[i][g]) begin
        if (tracing())
          $display("MT %0d XOFF[%0d][%0d] %0d with the open buckets' cells (%0d)", adm_cycle, i, g, nxt, ll_amb);
        xoff_hi2[i][g] = nxt;
        xoff_hi2_changed[i][g] = adm_cycle;
      end
      if (!lossless_tc[g]) continue;
      if (ph[i][g] > 0 || xoff_lo[i][g] != xoff[i][g] || xoff_hi2[i][g] != xoff[i][g] ||
          floor_lo != floor_hi || floor_amb != floor_hi)
        drain_check[i][g] = DC_BOUNDS;
      if (drain_check[i][g] != DC_EXACT) apart = 1;
    end
    foreach (drain_ambig_pg[id]) begin
      drain_check[drain_ambig_pg[id] / NUM_TC][drain_ambig_pg[id] % NUM_TC] = DC_ANY;
      apart = 1;
    end
    // a HEADROOM share open: HR of its PG, LL_USED against LL_FLOOR of every lossless PG
    foreach (dr_split[i, g])
    if (dr_split[i][g]) begin
      for (int k = 0; k < NUM_PORTS; k++)
      for (int c = 0; c < NUM_TC; c++) if (lossless_tc[c]) drain_check[k][c] = DC_ANY;
      apart = 1;
    end
    drain_active = apart || dq_frames > 0 || drain_reenabled.size() > 0;
    if (!drain_active) begin
      xoff_lo  = xoff;
      xoff_hi2 = xoff;
    end
  endfunction

  // Signed log2 alpha: codes below -6 act as -6, above 3 as 3 (Register map)
  function int signed4(bit [3:0] v);
    int k = v[3] ? int'(v) - 16 : int'(v);
    if (k < -6) return -6;
    if (k > 3) return 3;
    return k;
  endfunction

  function void apply_regs();
    bit [31:0] v;
    ig_en = reg_value('h0008);
    port_en = reg_value('h0018);
    lossless_tc = reg_value('h001C);
    v = reg_value('h0020);
    for (int k = 0; k < NUM_TC; k++) tc_qmap[k] = (v >> (3 * k)) & ((1 << QPP_W) - 1);
    v = reg_value('h0024);
    for (int k = 0; k < NUM_TC; k++) tc_mcqmap[k] = v[k];
    alpha_mc = signed4(reg_value('h0028));
    hr_limit = reg_value('h002C);
    ll_pool  = reg_value('h0030);
    hr_pool  = reg_value('h0034);
    ll_floor = reg_value('h0038);
    for (int g = 0; g < NUM_TC; g++) begin
      xoff_th[g] = reg_value('h0040 + 4 * g);
      xon_th[g]  = reg_value('h0060 + 4 * g);
    end
    for (int i = 0; i < NUM_PORTS; i++) credit_init[i] = reg_value('h0200 + 4 * i);
    for (int qq = 0; qq < NUM_QUEUES; qq++) begin
      v = reg_value('h1000 + 'h10 * qq);
      alpha[qq] = signed4(v[3:0]);
      sp[qq] = v[4];
      qmin[qq] = (qq < NUM_UC_QUEUES) ? reg_value('h1004 + 'h10 * qq) : 0;
      quantum[qq] = reg_value('h1008 + 'h10 * qq);
    end
    wred_apply_regs();
    min_rsv = 0;
    for (int qq = 0; qq < NUM_UC_QUEUES; qq++) min_rsv += min_space(qq);
    cfg_dirty = 1;  // thresholds and pools also move XOFF
  endfunction

  // ===================================================================== accounting

  // MIN space of a queue, used or not
  function int min_space(int qq);
    if (qq >= NUM_UC_QUEUES) return 0;
    return (qmin[qq] > umin[qq]) ? qmin[qq] : umin[qq];
  endfunction

  function int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // SHFREE before the reclaim excess; a lossless pool used past its size is taken from
  // the shared pool
  function int shfree_base();
    return NUM_CELLS - max2(ll_pool, ll_used) - max2(hr_pool, hr_used) - min_rsv -
        shared_used - leaked - SKID;
  endfunction

  function int clamp0(int v);
    return (v < 0) ? 0 : v;
  endfunction

  // SHFREE with the least excess the bounds allow (the value itself when RECLAIM is known
  // to be within RECLAIM_ALLOW), and with the most
  function int shfree();
    return clamp0(shfree_base() - clamp0(rc_lo - RECLAIM_ALLOW));
  endfunction

  function int shfree_low();
    return clamp0(shfree_base() - clamp0(rc_hi + rc_hi_drain - RECLAIM_ALLOW));
  endfunction

  // ===================================================================== reclaim excess
  // A packet's release adds its cells to RECLAIM (both bounds); the walker takes them back
  // at most RC_FREE_RATE a cycle, none before RC_FREE_LAG cycles after the release, and
  // the ports do not show when. rc_lo follows the fastest walker, rc_hi no walker at all;
  // a RECLAIM read (the environment polls it while rc_hi is above RECLAIM_ALLOW) and each
  // open test's outcome narrow them.

  // late: released by a port drain, which the block may have done some cycles before; the
  // lower bound leaves it out, the upper has had it since its copy was drained (rc_step)
  function void rc_release(int n, bit late);
    rc_hi += n;
    rc_rel_cum += n;
    if (late) return;
    rc_lo += n;
    rc_fast += n;
    rc_rel_exact_cum += n;
    rc_fast_at.push_back(adm_cycle + RC_FREE_LAG);
    rc_fast_cells.push_back(n);
  endfunction

  // Cells of packets a port drain holds a copy of: the block may have released them already
  function int rc_drain_held();
    int n = 0;
    bit seen[int unsigned];
    if (dq_frames == 0) return 0;
    foreach (dq[qq]) foreach (dq[qq][i])
    if (dq[qq][i].copy && !seen.exists(dq[qq][i].frame.id)) begin
      seen[dq[qq][i].frame.id] = 1;
      n += dq[qq][i].frame.charged;
    end
    return n;
  endfunction

  // Cells released in adm cycles after t (t within the history)
  function longint rc_rel_since(longint t);
    if (t < 0) return rc_rel_cum;
    return rc_rel_cum - rc_rel_at[t%RC_HIST];
  endfunction

  function bit rc_hist_ok(longint t);
    return t >= adm_cycle - RC_HIST + 2 && t <= adm_cycle;
  endfunction

  // Once a cycle, after its releases and before its SHFREE
  function void rc_step();
    int budget = RC_FREE_RATE;
    int obs_lo = 0;
    int lo_late;
    if (leaked > rc_leaked_seen) begin
      // a walk cut by a memory error: its unread cells leave RECLAIM as LEAKED takes them
      int n = leaked - rc_leaked_seen;
      rc_lo = clamp0(rc_lo - n);
      rc_fast = clamp0(rc_fast - n);
      while (n > 0 && rc_fast_cells.size() > 0) begin
        int k = (rc_fast_cells[0] < n) ? rc_fast_cells[0] : n;
        rc_fast_cells[0] -= k;
        n -= k;
        if (rc_fast_cells[0] == 0) begin
          void'(rc_fast_cells.pop_front());
          void'(rc_fast_at.pop_front());
        end
      end
      rc_obs_v = -1;
    end
    rc_leaked_seen = leaked;
    while (budget > 0 && rc_fast_at.size() > 0 && rc_fast_at[0] <= adm_cycle) begin
      int k = (rc_fast_cells[0] < budget) ? rc_fast_cells[0] : budget;
      rc_fast_cells[0] -= k;
      rc_fast -= k;
      budget -= k;
      if (rc_fast_cells[0] == 0) begin
        void'(rc_fast_cells.pop_front());
        void'(rc_fast_at.pop_front());
      end
    end
    rc_rel_at[adm_cycle%RC_HIST] = rc_rel_cum;
    rc_rel_exact_at[adm_cycle%RC_HIST] = rc_rel_exact_cum;
    if (rc_obs_v >= 0 && adm_cycle >= rc_obs_to && rc_hist_ok(rc_obs_to))
      obs_lo = rc_obs_v - RC_FREE_RATE * int'(adm_cycle - rc_obs_from + 1) +
          int'(rc_rel_exact_cum - rc_rel_exact_at[rc_obs_to%RC_HIST]);
    rc_lo = max2(rc_fast, clamp0(obs_lo));
    if (rc_hi < rc_lo) rc_hi = rc_lo;
    rc_hi_drain = rc_drain_held();
    if (rc_hi + rc_hi_drain > rc_hi_peak) rc_hi_peak = rc_hi + rc_hi_drain;
    // the peak's lower bound holds for releases up to 2 cycles later than the model's
    lo_late = rc_lo;
    for (int k = 1; k <= 2; k++) if (rc_lo_hist[(adm_cycle-k)%HIST] < lo_late) lo_late = rc_lo_hist[(adm_cycle-k)%HIST];
    lo_late -= 2 * RC_FREE_RATE;
    if (lo_late > rc_lo_peak) rc_lo_peak = lo_late;
  endfunction

  // RECLAIM worth a read: an excess possible, and the bounds apart
  function bit rc_poll_due();
    return rc_hi + rc_hi_drain > RECLAIM_ALLOW && rc_hi + rc_hi_drain > rc_lo;
  endfunction

  // RECLAIM read as v, its value of some adm cycle in from .. to
  function void rc_observe(int v, longint from, longint to);
    string msg = "";
    rc_polls++;
    if (!rc_hist_ok(from)) return;
    // rc_hi has every release since; rc_lo only frees the fastest walker could make
    if (v > rc_hi + rc_hi_drain + RC_FREE_RATE * int'(adm_cycle - from + 1))
      msg = $sformatf("RECLAIM read %0d above the model's most %0d (no walker free since the release)",
                      v, rc_hi + rc_hi_drain);
    else if (v + int'(rc_rel_since(from - 1)) < rc_lo)
      msg = $sformatf("RECLAIM read %0d below the model's least %0d (the walker's fastest return)", v, rc_lo);
    if (msg != "") begin
      errors.push_back($sformatf("adm %0d: %s", adm_cycle, msg));
      return;
    end
    if (v + int'(rc_rel_since(from - 1)) < rc_hi) rc_hi = v + int'(rc_rel_since(from - 1));
    rc_obs_v = v;
    rc_obs_from = from;
    rc_obs_to = to;
  endfunction

  // An admission test "admit when used < alpha x SHFREE", SHFREE as sampled in adm cycle at.
  // Decided when every excess within the bounds (and either fate of the open tests'
  // cells: open_u of used, open_sh of SHARED_USED) gives one outcome; else left open and
  // tentatively admitted. bound: the most RECLAIM an admission shows (tests with nothing
  // else open), for narrowing once the block's outcome is known.
  function bit sh_admit(int k, int used, longint at, int open_u, output bit open, output int bound);
    int sh_hi = shfree_hist[at%HIST];
    int sh_lo = shfree_lo_hist[at%HIST];
    int open_sh = 0;  // open admissions do not widen later tests (see rc_skip_open)
    bit admit_hi = used < scaled(k, sh_hi);
    bit admit_lo = used < scaled(k, sh_lo);
    open = 0;
    bound = -1;
    if (sh_lo != sh_hi) rc_tests_ex++;
    if (admit_hi == admit_lo) begin
      if (sh_lo != sh_hi) rc_decided_ex++;
      return admit_lo;
    end
    open = 1;
    rc_open++;
    if (open_sh == 0 && open_u == 0 && used >= 0) begin
      // least SHFREE that admits, and the excess that still leaves it
      int s_min = (k >= 0) ? (used >>> k) + 1 : (used + 1) << (-k);
      bound = RECLAIM_ALLOW + (sh_hi + clamp0(rc_lo_at(at) - RECLAIM_ALLOW)) - s_min;
    end
    if (tracing())
      $display("MT %0d open SHFREE test: used %0d alpha 2^%0d SHFREE %0d .. %0d", adm_cycle, used, k, sh_lo, sh_hi);
    return admit_hi;
  endfunction

  // rc_lo as SHFREE of adm cycle at took it (SHFREE history has it as the top of its range)
  function int rc_lo_at(longint at);
    return rc_lo_hist[at%HIST];
  endfunction

  // SHARED cells of open admissions (frames the block may have refused)
  function int rc_open_shared();
    int n = 0;
    foreach (rc_open_uc[i]) n += rc_open_uc[i].charged - rc_open_uc[i].cnt_a;
    return n;
  endfunction

  function int rc_open_u(int qq);
    int n = 0;
    foreach (rc_open_uc[i]) if (rc_open_uc[i].queue == qq) n += rc_open_uc[i].charged;
    foreach (rc_open_cpy[i]) if (rc_open_cpy[i].queue == qq) n += rc_open_cpy[i].frame.cells_stored();
    return n;
  endfunction

  // Open admissions that left the queues another way (dropped at EOP, drained)
  function void rc_prune();
    for (int i = rc_open_uc.size() - 1; i >= 0; i--) begin
      stf_frame f = rc_open_uc[i];
      if (f.eop_done && (f.reason != DR_NONE || !by_key.exists(key(dest_of(f), f.id)))) begin
        // an open drain admission dropped at EOP: DT_LIMIT at SOP or its EOP reason, which
        // only the DROP counters tell apart
        if (f.dr_open && f.reason != DR_NONE && f.reason != DR_DT_LIMIT) dr_reason_q.push_back(f);
        else if (f.dr_open) dr_open_lost++;
        rc_open_uc.delete(i);
      end
    end
    for (int i = rc_open_cpy.size() - 1; i >= 0; i--)
      if (!by_key.exists(key(rc_open_cpy[i].port, rc_open_cpy[i].frame.id))) begin
        if (rc_open_cpy[i].dr_open) dr_open_lost++;
        rc_open_cpy.delete(i);
      end
  endfunction

  // An open test's outcome as the block took it: narrow the bounds with it
  function void rc_narrow(bit admitted, int bound, longint at);
    if (bound < 0 || !rc_hist_ok(at)) return;
    if (admitted) begin
      if (bound + int'(rc_rel_since(at - 1)) < rc_hi) rc_hi = bound + int'(rc_rel_since(at - 1));
    end else if (rc_obs_v < 0 || bound + 1 - RC_FREE_RATE * int'(adm_cycle - at + 1) >
                 rc_obs_v - RC_FREE_RATE * int'(adm_cycle - rc_obs_from + 1)) begin
      rc_obs_v = bound + 1;
      rc_obs_from = at;
      rc_obs_to = at;
    end
  endfunction

  // A WRED verdict that the open admissions' cells in U[q] could turn (the LFSR as the
  // evaluation will see it)
  function bit rc_wred_open(int k, int qq, int uval);
    int n = rc_open_u(qq);
    if (n == 0) return 0;
    return wred_hit(qq, uval, lfsr[k]) != wred_hit(qq, (uval > n) ? uval - n : 0, lfsr[k]);
  endfunction

  // The mark egress showed for e, where open admissions left it to the block
  function void rc_ecn_seen(stf_exp e, bit mark);
    int d = int'(mark) - int'(e.ecn);
    if (!(e.copy ? e.rc_ecn_open : e.frame.rc_ecn_open) || d == 0) return;
    if (e.copy) ecn_marks_mc += d;
    else ecn_marks_uc += d;
    stat_q(e.queue, QK_ECN_FRAMES, d);
    e.ecn = mark;
  endfunction

  // e left at egress: an open admission taken by the block
  function void rc_egress(stf_exp e);
    int idx[$];
    if (e.copy) begin
      idx = rc_open_cpy.find_first_index(x) with (x == e);
      if (idx.size() == 0) return;
      rc_open_cpy.delete(idx[0]);
    end else begin
      idx = rc_open_uc.find_first_index(x) with (x == e.frame);
      if (idx.size() == 0) return;
      rc_open_uc.delete(idx[0]);
    end
    rc_open_admit++;
    if (e.copy ? e.dr_open : e.frame.dr_open) dr_open_egress++;
    if (e.copy) rc_narrow(1, e.rc_bound, e.rc_at);
    else rc_narrow(1, e.frame.rc_bound, e.frame.rc_at);
  endfunction

  // e about to leave at egress with frames ahead of it: an open admission among them that
  // the block refused is not undone (the run fails on the order); rc_refuse is kept for
  // when the resolution is sound under the ordering checks
  function bit rc_skip_open(stf_exp e);
    stf_exp refused[$];
    foreach (q[e.queue][i]) begin
      stf_exp h = q[e.queue][i];
      if (h == e) break;
      // an open drain admission ahead: the block refused it
      if ((h.copy ? h.dr_open : h.frame.dr_open) && rc_is_open(h)) refused.push_back(h);
      else if (rc_is_open(h) || (h.copy && rc_open_mcf.exists(h.frame.id)))
        errors.push_back($sformatf("frame id %0d queue %0d: admission left open by the reclaim bounds and taken as admitted; id %0d of its queue left first",
                                   h.frame.id, e.queue, e.frame.id));
    end
    foreach (refused[i]) begin
      dr_open_order++;
      dr_resolve(refused[i].frame, refused[i].queue, 0);
    end
    return refused.size() > 0;
  endfunction

  function bit rc_is_open(stf_exp e);
    int idx[$];
    if (e.copy) idx = rc_open_cpy.find_first_index(x) with (x == e);
    else idx = rc_open_uc.find_first_index(x) with (x == e.frame);
    return idx.size() > 0;
  endfunction

  // Open admissions still queued when nothing moves any more: the block refused them
  function int rc_refuse_left();
    int n = 0;
    for (int qq = 0; qq < NUM_QUEUES; qq++)
      while (q[qq].size() > 0 && rc_is_open(q[qq][0])) begin
        rc_refuse(q[qq][0]);
        n++;
      end
    return n;
  endfunction

  // The block refused an open admission: undo the tentative one
  function void rc_refuse(stf_exp e);
    stf_frame f = e.frame;
    int idx[$];
    int len = stat_len(f);
    idx = q[e.queue].find_first_index(x) with (x == e);
    if (idx.size() > 0) begin  // an open drain admission may not be enqueued yet
      q[e.queue].delete(idx[0]);
      by_key.delete(key(e.port, f.id));
      queued_frames--;
    end
    dirty = 1;
    rc_open_refuse++;
    if (e.copy) rc_narrow(0, e.rc_bound, e.rc_at);
    else rc_narrow(0, f.rc_bound, f.rc_at);
    if (tracing()) $display("MT %0d open test refused by the block: id %0d queue %0d", adm_cycle, f.id, e.queue);
    if (e.copy) begin
      bit pending = 0;
      idx = rc_open_cpy.find_first_index(x) with (x == e);
      if (idx.size() > 0) rc_open_cpy.delete(idx[0]);
      foreach (cpy_q[i])
      if (cpy_q[i].exp_entry.frame == f && cpy_q[i].exp_entry.queue == e.queue) begin
        cpy_q.delete(i);
        pending = 1;
        break;
      end
      if (!pending) u[e.queue] -= f.cells_stored();
      mc_nodes_held--;
      mc_view_add(adm_cycle + 1, e.queue, -1);
      copies_planned--;
      cpy_drop++;
      stat_q(e.queue, QK_ENQ_FRAMES, -1);
      stat_q(e.queue, QK_ENQ_BYTES, -len);
      stat_q(e.queue, QK_DROP_FRAMES, 1);
      stat_q(e.queue, QK_DROP_BYTES, len);
      if (e.ecn) begin
        ecn_marks_mc--;
        stat_q(e.queue, QK_ECN_FRAMES, -1);
      end
      if (--f.copies_left == 0 && f.rep_end >= 0) begin
        stf_event pev = new();
        pev.frame = f;
        pev.at = adm_cycle + PKT_REL_LAG;
        insert_event(pkt_q, pev);
      end
      return;
    end
    idx = rc_open_uc.find_first_index(x) with (x == f);
    if (idx.size() > 0) rc_open_uc.delete(idx[0]);
    // a unicast frame refused at SOP (DT_LIMIT) takes no cell: its charges come back
    pcnt[f.sb.src][f.sb.tc] -= f.charged;
    u[f.queue] -= f.charged;
    add_umin(f.queue, -f.cnt_a);
    shared_used -= f.charged - f.cnt_a;
    f.charged = 0;
    f.cnt_a = 0;
    f.sop_admit = 0;
    idx = cut_watch.find_first_index(x) with (x == f);
    if (idx.size() > 0) cut_watch.delete(idx[0]);
    idx = stat_pending.find_first_index(x) with (x == f);
    if (f.eop_done && f.reason == DR_NONE) begin
      frames_kept--;
      if (f.ecn) ecn_marks_uc--;
      if (idx.size() > 0) begin
        stat_pending.delete(idx[0]);
        stat_pending_ecn.delete(idx[0]);
      end else begin
        stat_q(f.queue, QK_ENQ_FRAMES, -1);
        stat_q(f.queue, QK_ENQ_BYTES, -len);
        if (e.ecn) stat_q(f.queue, QK_ECN_FRAMES, -1);
      end
      count_drop(f, DR_DT_LIMIT);
      stat_dropped(f, 1);
    end else if (f.reason == DR_NONE) begin
      count_drop(f, DR_DT_LIMIT);  // its EOP decision and fate follow as for a SOP drop
    end
  endfunction

  function string rc_report();
    return $sformatf(
        "RECLAIM model: bounds peak %0d .. %0d (RECLAIM_ALLOW %0d), %0d RECLAIM reads; %0d SHFREE tests with an excess possible, %0d decided by the bounds, %0d open taken from the block (%0d admitted, %0d refused, %0d unresolved, %0d multicast SOP taken as admitted)",
        rc_lo_peak, rc_hi_peak, RECLAIM_ALLOW, rc_polls, rc_tests_ex, rc_decided_ex, rc_open, rc_open_admit,
        rc_open_refuse, rc_open_uc.size() + rc_open_cpy.size(), rc_open_mc);
  endfunction

  function int scaled(int k, int s);
    return (k >= 0) ? (s << k) : (s >>> (-k));
  endfunction

  function int uc_queue(int port, int tc);
    return port * QUEUES_PER_PORT + tc_qmap[tc];
  endfunction

  function int mc_queue(int port, int tc);
    return NUM_PORTS * QUEUES_PER_PORT + port * 2 + tc_mcqmap[tc];
  endfunction

  function void add_umin(int qq, int n);
    int space_before = min_space(qq);
    umin[qq] += n;
    min_rsv += min_space(qq) - space_before;
  endfunction

  // Release the tallies of a unicast frame (egress or rollback) or a multicast packet
  function void release_frame(stf_frame f);
    int src = f.sb.src;
    int tc = f.sb.tc;
    int n = f.charged;
    dirty = 1;
    if (drain_ambig_pg.exists(f.id)) begin
      drain_ambig_pg.delete(f.id);
      drain_ambig_cells.delete(f.id);
      drain_ambig_f.delete(f.id);
    end
    if (tracing())
      $display("MT %0d release id %0d mc %0d queue %0d cells %0d (MIN %0d)", adm_cycle, f.id, f.mc,
               f.queue, n, f.cnt_a);
    pcnt[src][tc] -= n;
    if (f.mc) begin
      shared_used -= n;
      mc_used -= n;
      if (f.reason == DR_NONE) begin  // a rolled-back frame never took an entry
        // copy tests count its entry free 4 cycles after this release, whatever the
        // reclaim walker's wait
        mc_entry_ret_q.push_back(adm_cycle + MC_ENTRY_RET_LAG);
        mc_packets--;
        rc_release(n, f.rc_late);  // its cells go to the walker (RECLAIM), SHFREE gains within the allowance
      end
    end else if (f.lossless) begin
      int hr_old = hr[src][tc] - hr_new[src][tc];
      int from_hr = (hr_old < n) ? hr_old : n;
      if (f.dr_hr_min >= 0) begin
        // released by a port drain in a cycle QDEPTH does not show
        int lo = f.dr_hr_multi ? 0 : ((hr_old < f.dr_hr_min) ? hr_old : f.dr_hr_min);
        int hi = (hr_old > f.dr_hr_max) ? hr_old : f.dr_hr_max;
        if (lo > n) lo = n;
        if (hi > n) hi = n;
        dr_splits++;
        if (lo == hi) begin
          dr_split_exact++;
          from_hr = lo;
        end else begin
          if (!dr_split[src][tc]) begin
            dr_split_applied[src][tc] = 0;
            dr_split_lo[src][tc] = 0;
            dr_split_hi[src][tc] = 0;
          end
          dr_split[src][tc] = 1;
          dr_split_applied[src][tc] += from_hr;
          dr_split_lo[src][tc] += lo;
          dr_split_hi[src][tc] += hi;
          drain_active = 1;
          if (tracing())
            $display("MT %0d drained lossless id %0d PG %0d/%0d: HEADROOM share %0d .. %0d, %0d applied", adm_cycle,
                     f.id, src, tc, lo, hi, from_hr);
        end
        f.dr_hr_min = -1;
      end
      u[f.queue] -= n;
      hr[src][tc] -= from_hr;
      hr_used -= from_hr;
      ll_used -= n - from_hr;
    end else begin
      u[f.queue] -= n;
      add_umin(f.queue, -f.cnt_a);
      shared_used -= n - f.cnt_a;
    end
  endfunction

  function void charge(stf_frame f, int beat);
    int src = f.sb.src;
    int tc = f.sb.tc;
    if (!f.sop_admit) return;  // dropped at SOP: takes no cell
    f.beats_charged++;
    if (beat >= MAX_FRAME_CELLS) return;
    if (f.dt_cut) return;  // MIN-only frame past its first SHARED cell
    if (tracing()) $display("MT %0d charge id %0d beat %0d pipe %0d", adm_cycle, f.id, beat, f.pipe);
    dirty = 1;
    f.charged++;
    pcnt[src][tc]++;
    if (f.mc) begin
      shared_used++;
      mc_used++;
    end else if (f.lossless) begin
      u[f.queue]++;
      if (f.hr_bucket) begin
        hr[src][tc]++;
        hr_new[src][tc]++;
        hr_used++;
        f.cnt_a++;
        if (hr[src][tc] > peak_hr[src][tc]) peak_hr[src][tc] = hr[src][tc];
      end else begin
        ll_used++;
      end
    end else begin
      u[f.queue]++;
      if (umin[f.queue] < qmin[f.queue]) begin
        add_umin(f.queue, 1);
        f.cnt_a++;
      end else begin
        shared_used++;
        if (f.min_only) f.dt_cut = 1;
      end
    end
  endfunction

  function void update_xoff();
    bit floor_low = (ll_pool - ll_used) < ll_floor;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int g = 0; g < NUM_TC; g++) begin
        bit nxt = xoff[i][g];
        if (!lossless_tc[g]) nxt = 0;
        else if (pcnt[i][g] - hr[i][g] >= xoff_th[g] || floor_low) nxt = 1;
        else if (hr[i][g] == 0 && pcnt[i][g] <= xon_th[g]) nxt = 0;
        if (nxt != xoff[i][g]) begin
          if (tracing())
            $display("MT %0d XOFF[%0d][%0d] %0d: P %0d HR %0d LL_USED %0d floor %0d", adm_cycle, i, g, nxt,
                     pcnt[i][g], hr[i][g], ll_used, floor_low);
          xoff[i][g] = nxt;
          if (nxt) xoff_cnt[i][g]++;
          // a register write reaches the XOFF logic after an unstated delay: give it 16
          xoff_changed[i][g] = cfg_dirty ? adm_cycle + 16 : adm_cycle;
          if (wd_xoff_hold > xoff_changed[i][g]) xoff_changed[i][g] = wd_xoff_hold;
        end
      end
    end
  endfunction

  // ===================================================================== admission

  function void count_drop(stf_frame f, drop_e r);
    f.reason = r;
    if (keep_dropped) dropped[f.id] = f;
    drop_cnt[r]++;
    drop_frames[f.sb.src]++;
  endfunction

  function void sop_decide(stf_frame f);
    int src = f.sb.src;
    int tc = f.sb.tc;
    int nbits = $countones(f.sb.bitmap);
    int sh = shfree_hist[(adm_cycle-2)%HIST];
    int dest = -1;
    int verdict = WV_NONE;
    f.sop_done = 1;
    f.sop_admit = 0;
    f.reason = DR_NONE;
    f.lossless = lossless_tc[tc];
    if (f.lossless) ll_req_hist[ll_slot(adm_cycle)] = 1;
    sop_last_at = adm_cycle;
    f.mc = (nbits >= 2);
    f.queue = -1;
    rx_frames[src]++;
    for (int p = 0; p < NUM_PORTS; p++) if (f.sb.bitmap[p]) dest = p;
    if (pipe_of(src) != f.pipe || nbits == 0 || (f.lossless && nbits >= 2)) begin
      f.mc = 0;
      count_drop(f, DR_BAD_SIDEBAND);
      return;
    end
    if (!f.mc) begin
      f.queue = uc_queue(dest, tc);
      f.rc_ecn_open = rc_wred_open(f.pipe, f.queue, u[f.queue]);
      // evaluated whatever the frame's fate, on the U of the DT_LIMIT test
      verdict = wred_eval(f.pipe, f.queue, u[f.queue]);
      uc_sop_first[dest] = adm_cycle - 1;
      if (port_en_rep_old[dest] != port_en[dest] && adm_cycle - 1 == port_en_w) pe_sop_new++;
      if (!port_en[dest]) begin
        count_drop(f, DR_PORT_DISABLED);
        return;
      end
      if (wd_sop_drop(f)) return;
    end
    if (f.lossless) begin
      if (xoff[src][tc] && (hr[src][tc] >= hr_limit || hr_used >= hr_pool)) begin
        count_drop(f, DR_HEADROOM);
        return;
      end
      f.hr_bucket = xoff[src][tc];  // the frame's bucket for all its cells
      if (tracing())
        $display("MT %0d SOP id %0d lossless PG %0d/%0d queue %0d bucket %s", adm_cycle, f.id, src, tc, f.queue,
                 f.hr_bucket ? "HEADROOM" : "LOSSLESS");
      // a held drain leaves XOFF open: the block may have taken the other bucket
      if (drain_active && xoff_lo[src][tc] != xoff[src][tc]) begin
        drain_ambig_pg[f.id] = src * NUM_TC + tc;
        drain_ambig_cells[f.id] = f.nbeats();
        drain_ambig_f[f.id] = f;
        drain_ambig_buckets++;
        if (tracing()) $display("MT %0d SOP id %0d lossless, bucket open (PG %0d/%0d)", adm_cycle, f.id, src, tc);
      end
    end else if (!f.mc) begin
      int margin = scaled(alpha[f.queue], sh) - (u[f.queue] - umin[f.queue]);
      bit open;
      bit over_dt = !sh_admit(alpha[f.queue], u[f.queue] - umin[f.queue], adm_cycle - 2,
                              rc_open_u(f.queue), open, f.rc_bound);
      f.rc_at = adm_cycle - 2;
      if (open) rc_open_uc.push_back(f);
      // refused with the held drain charges in, admitted with them out: open (MIN-only and
      // a WRED drop verdict are left as decided: the probe cannot tell them apart)
      if ((over_dt && dr_admits(alpha[f.queue], u[f.queue] - umin[f.queue] - dr_q_out[f.queue], adm_cycle - 2)) ||
          (!over_dt && !open && dr_refuses(alpha[f.queue], u[f.queue] - umin[f.queue], adm_cycle - 2))) begin
        dr_open_tests++;
        if (umin[f.queue] < qmin[f.queue]) begin
          dr_open_minonly++;
        end else if (verdict == WV_DROP) begin
          dr_open_reason++;
        end else begin
          over_dt = 0;
          f.dr_open = 1;
          f.rc_bound = -1;
          rc_open_uc.push_back(f);
          if (tracing()) $display("MT %0d SOP id %0d queue %0d: SHFREE test open on a port drain, taken as admitted", adm_cycle, f.id, f.queue);
        end
      end
      if (tracing())
        $display("MT %0d SOP id %0d queue %0d U %0d Umin %0d SHFREE(a-2) %0d margin %0d", adm_cycle,
                 f.id, f.queue, u[f.queue], umin[f.queue], sh, margin);
      f.sop_u = u[f.queue];
      f.sop_umin = umin[f.queue];
      f.sop_shfree = sh;
      if (umin[f.queue] >= qmin[f.queue] && adm_cycle - last_pkt_at <= 8 &&
          margin > -last_pkt_cells && margin <= last_pkt_cells)
        release_close_calls++;
      if (drain_active && umin[f.queue] >= qmin[f.queue] && drain_sop_open(f.queue, sh, margin))
        drain_sop_close++;
      if (umin[f.queue] >= qmin[f.queue] && over_dt) begin
        count_drop(f, DR_DT_LIMIT);
        return;
      end
      f.min_only = over_dt;  // admitted by its MIN alone
    end else begin
      bit open;
      int bound;
      // an open test here is taken as admitted and not resolved (rc_report counts it)
      bit admit = sh_admit(alpha_mc, mc_used, adm_cycle - 2, 0, open, bound);
      rc_open_mc += open;
      if (open) rc_open_mcf[f.id] = 1;
      // open on a port drain: taken as admitted, not resolved (as the reclaim bounds' case)
      if (!admit && dr_admits(alpha_mc, mc_used - dr_mc_out, adm_cycle - 2)) begin
        admit = 1;
        dr_open_mc++;
        rc_open_mcf[f.id] = 1;
      end
      if (!admit) begin
        mc_dt_drops++;
        count_drop(f, DR_DT_LIMIT);
        return;
      end
    end
    if (!f.mc && verdict == WV_DROP && !f.lossless) begin
      wred_q_drops[f.queue]++;
      count_drop(f, DR_WRED);
      return;
    end
    f.sop_admit = 1;
    if (!f.mc) f.ecn = verdict != WV_NONE;  // a lossless frame's drop verdict marks
  endfunction

  function void eop_decide(stf_frame f);
    int len = f.length();
    drop_e r = DR_NONE;
    f.eop_done = 1;
    if (f.reason != DR_NONE) return;  // dropped at SOP: no cell taken
    if (f.malformed_keep()) r = DR_BAD_SIDEBAND;
    else if (f.dt_cut) r = DR_DT_LIMIT;
    else if (f.mc && mc_job_full()) r = DR_MC_FULL;
    else if (len > MAX_FRAME_BYTES) r = DR_GIANT;
    else if (len < MIN_FRAME_BYTES) r = DR_RUNT;
    else if (f.err) r = DR_ERROR;
    if (r != DR_NONE) begin
      stf_event ev = new();
      count_drop(f, r);
      ev.frame = f;
      ev.at = adm_cycle + 6;  // z + 7, z = adm_cycle - 1
      insert_event(rb_q, ev);
      // the block decides at z + 6, after the last charge: a SHARED cell of a MIN-only
      // frame charged after this point still makes it DT_LIMIT (ahead of GIANT, RUNT, ERROR)
      if (f.min_only && r != DR_BAD_SIDEBAND && f.beats_charged < f.nbeats()) begin
        f.eop_adm = adm_cycle;
        cut_watch.push_back(f);
      end
      return;
    end
    frames_kept++;
    if (!f.mc) begin
      int dest = 0;
      for (int p = 0; p < NUM_PORTS; p++) if (f.sb.bitmap[p]) dest = p;
      enqueue(f, dest, f.queue, 0, f.ecn);
      // admitted before a disable and enqueued after it: drained (Egress, port disable)
      if (!port_en[dest]) drain_take(q[f.queue].pop_back());
      if (f.ecn) ecn_marks_uc++;
      wd_enqueued(f.queue);
      // its last cells are charged up to 5 cycles from now: one may still cut it
      if (f.min_only && f.beats_charged < f.nbeats()) begin
        f.eop_adm = adm_cycle;
        cut_watch.push_back(f);
      end
    end else begin
      // a job enters the job FIFO; its packet entry is promised now, taken at its start
      mc_packets++;
      f.eop_adm = adm_cycle;
      f.copies_left = 0;
      f.rep_at = adm_cycle + mc_rep_start;
      f.rep_end = -1;
      f.copies_done_at = -1;
      mc_jobs.push_back(f);
    end
  endfunction

  // ===================================================================== multicast

  // Replication of the jobs queued, as the replicator will take them with no stall: the
  // adm cycle of each job's first pair step (first[j]; -1 for a job already replicating).
  // A job starts when the job ahead selects its last pair, or at z + 7 when idle, and its
  // first pair step follows MC_PAIR_STEP cycles after its start.
  function void mc_schedule(output longint first[$]);
    longint t = adm_cycle;  // adm cycle of the next free pair step
    first.delete();
    foreach (mc_jobs[j]) begin
      stf_frame f = mc_jobs[j];
      int pairs = 0;
      bit started = (j == 0 && mc_next_port > 0);
      longint at = (f.rep_at > t) ? f.rep_at : t;
      for (int p = (j == 0) ? mc_next_port : 0; p < NUM_PORTS; p++) if (f.sb.bitmap[p]) pairs++;
      pairs = (pairs + 1) / 2;
      first.push_back(started ? -1 : at);
      t = at + pairs;
    end
  endfunction

  // MC_FULL at an EOP decision (z + 6, modelled at adm z + 1): at the start of z + 6 the job
  // FIFO holds 7 or more jobs, or fewer than 2 packet entries are free and not promised.
  // Counted: jobs whose EOP decision came in an earlier cycle (not the other pipe's of this
  // one) and not started by z + 5; two entries are kept for the two pipes' EOPs of a cycle.
  function bit mc_job_full();
    longint first[$];
    longint decision = adm_cycle + MC_EOP_DECISION - 1;  // z + 6
    int waiting = 0;
    int same_cycle = 0;  // jobs of this cycle's earlier EOP decision (pipe 0)
    mc_schedule(first);
    foreach (mc_jobs[j]) begin
      if (mc_jobs[j].eop_adm == adm_cycle) same_cycle++;
      else if (first[j] >= 0 && first[j] - MC_PAIR_STEP >= decision) waiting++;
    end
    if (tracing()) begin
      string sched = "";
      foreach (mc_jobs[j]) sched = {sched, $sformatf(" %0d@%0d", mc_jobs[j].id, first[j])};
      $display("MT %0d EOP decision (z + 6 = %0d): %0d jobs waiting, %0d this cycle; jobs:%s", adm_cycle,
               decision, waiting, same_cycle, sched);
    end
    if (waiting + NUM_PIPES > MC_JOB_FIFO) begin
      mc_full_job++;
      return 1;
    end
    // entries taken (jobs started, packets not released) or promised to earlier jobs
    if (mc_packets - same_cycle + NUM_PIPES > MC_PKTS) begin
      mc_full_pkt++;
      return 1;
    end
    return 0;
  endfunction

  // Packet entries taken from the table as a copy test at adm cycle a sees them: packets
  // not released whose job started by a - 1 (first pair step by a + 1); a job still
  // waiting holds only a promise
  function int mc_entries_taken();
    longint first[$];
    int waiting = 0;
    mc_schedule(first);
    foreach (mc_jobs[j]) if (first[j] > adm_cycle + 1) waiting++;
    // a released packet holds its entry for the tests until 4 cycles after its release
    while (mc_entry_ret_q.size() > 0 && mc_entry_ret_q[0] <= adm_cycle)
      void'(mc_entry_ret_q.pop_front());
    return mc_packets - waiting + mc_entry_ret_q.size();
  endfunction

  // One adm cycle of the replicator: up to two bitmap ports of the job at the head
  function void replicate();
    stf_frame f;
    int lanes = 0;
    int port;
    if (mc_jobs.size() == 0) return;
    f = mc_jobs[0];
    if (f.rep_at > adm_cycle) return;
    // mc_next_port moves only after the pair: both its copies see the schedule (and so
    // the packet entries) of the pair's start
    port = mc_next_port;
    while (lanes < 2 && port < NUM_PORTS) begin
      if (f.sb.bitmap[port]) begin
        copy_check(f, port);
        lanes++;
      end
      port++;
    end
    while (port < NUM_PORTS && !f.sb.bitmap[port]) port++;
    mc_next_port = port;
    if (mc_next_port < NUM_PORTS) return;
    // last pair of the job: the packet completes now if no copy is left
    void'(mc_jobs.pop_front());
    mc_next_port = 0;
    f.rep_end = adm_cycle;
    if (f.copies_left == 0) begin
      stf_event ev = new();
      ev.frame = f;
      ev.at = adm_cycle + mc_end_lag;
      if (f.copies_done_at >= 0 && f.copies_done_at + PKT_REL_LAG > ev.at)
        ev.at = f.copies_done_at + PKT_REL_LAG;
      insert_event(pkt_q, ev);
    end
  endfunction

  // The copy of packet f to port p as replication reaches it: suppressed, refused by its
  // queue check (C[q] against free copy nodes and packet entries, U[q] against SHFREE), or
  // enqueued with its ECN request
  function void copy_check(stf_frame f, int p);
    int qq = mc_queue(p, f.sb.tc);
    int sh = shfree_hist[(adm_cycle-mc_sh_lag)%HIST];
    int free_nodes;
    int free_pkts;
    int c;
    int lim_u;
    int lim_n;
    int lim_p;
    int verdict = WV_NONE;
    bit u_ok;
    bit open = 0;
    bit dopen = 0;
    bit ecn_open = 0;
    int bound;
    int bit_index = $countones(f.sb.bitmap & ((port_map_t'(1) << p) - 1));  // j, port order
    mc_view_apply();
    free_nodes = MC_NODES - mc_nodes_seen;
    free_pkts = MC_PKTS - mc_entries_taken();
    c = mc_cq_seen.exists(qq) ? mc_cq_seen[qq] : 0;
    lim_u = scaled(alpha[qq], sh);
    lim_n = scaled(alpha[qq], free_nodes);
    lim_p = scaled(alpha[qq], free_pkts);
    if (p == f.sb.src) begin
      sup_src++;
      return;
    end
    if (port_en_rep_old[p] != port_en[p]) begin
      if (adm_cycle == port_en_w + 1) pe_copy_old++;
      if (adm_cycle == port_en_w + 2) pe_copy_new++;
    end
    if (!port_en_rep()[p]) begin
      sup_dis++;
      return;
    end
    if ((u[qq] < lim_u && u[qq] + f.cells_stored() >= lim_u) || (u[qq] >= lim_u && u[qq] - f.cells_stored() < lim_u) ||
        c == lim_n - 1 || c == lim_p - 1 || c == lim_n || c == lim_p)
      copy_close_calls++;
    if (tracing())
      $display("MT %0d copy id %0d port %0d queue %0d C %0d U %0d SHFREE(a-%0d) %0d nodes %0d pkts %0d",
               adm_cycle, f.id, p, qq, c, u[qq], mc_sh_lag, sh, free_nodes, free_pkts);
    u_ok = u[qq] < lim_u;
    if (c < lim_n && c < lim_p) u_ok = sh_admit(alpha[qq], u[qq], adm_cycle - mc_sh_lag, rc_open_u(qq), open, bound);
    // evaluated past the node and entry tests, whatever the U test says
    if (c < lim_n && c < lim_p) begin
      ecn_open = rc_wred_open(2 + (bit_index & 1), qq, (u[qq] > DEPTH_MAX) ? DEPTH_MAX : u[qq]);
      verdict = wred_eval(2 + (bit_index & 1), qq, (u[qq] > DEPTH_MAX) ? DEPTH_MAX : u[qq]);
    end
    // refused with the held drain charges in, admitted with them out: open, taken as admitted
    if (c < lim_n && c < lim_p && !open && ((!u_ok && dr_admits(alpha[qq], u[qq] - dr_q_out[qq], adm_cycle - mc_sh_lag)) ||
                                             (u_ok && dr_refuses(alpha[qq], u[qq], adm_cycle - mc_sh_lag)))) begin
      dr_open_tests++;
      if (verdict == WV_DROP) begin
        dr_open_reason++;
      end else begin
        u_ok = 1;
        dopen = 1;
      end
    end
    if (!(c < lim_n && c < lim_p && u_ok) || verdict == WV_DROP) begin
      if (c < lim_n && c < lim_p && u_ok) begin
        cpy_wred++;  // refused by WRED only after passing its U test
        wred_q_drops[qq]++;
      end
      // past the node and entry tests: holds its node and C[q] for the tests at a + 2 to
      // a + 5, back with its outcome
      if (c < lim_n && c < lim_p) begin
        mc_view_add(adm_cycle + 2, qq, 1);
        mc_view_add(adm_cycle + 6, qq, -1);
      end
      if (c >= lim_n) begin
        if (mc_node_refused == 0) mc_node_refused_first = adm_cycle;
        mc_node_refused_last = adm_cycle;
        mc_node_refused++;
      end
      cpy_drop++;
      stat_q(qq, QK_DROP_FRAMES, 1);  // refused by its queue check
      stat_q(qq, QK_DROP_BYTES, stat_len(f));
      copy_seen[key(p, f.id)] = $sformatf(
          "copy refused at adm %0d (EOP %0d): queue %0d C %0d U %0d SHFREE %0d, nodes %0d packets %0d free",
          adm_cycle, f.eop_cycle, qq, c, u[qq], sh, free_nodes, free_pkts);
    end else begin
      bit mark = verdict == WV_MARK;
      dirty = 1;
      mc_nodes_held++;
      mc_view_add(adm_cycle + mc_node_take_lag, qq, 1);  // seen by the pair tested 2 cycles later
      if (mc_u_lag == 0) begin
        u[qq] += f.cells_stored();
      end else begin
        stf_exp ce = new();
        stf_event ev = new();
        ce.frame = f;
        ce.queue = qq;
        ev.exp_entry = ce;
        ev.at = adm_cycle + mc_u_lag;
        cpy_q.push_back(ev);
      end
      f.copies_left++;
      copies_planned++;
      if (mark) ecn_marks_mc++;
      stat_q(qq, QK_ENQ_FRAMES, 1);
      stat_q(qq, QK_ENQ_BYTES, stat_len(f));
      if (mark) stat_q(qq, QK_ECN_FRAMES, 1);
      enqueue(f, p, qq, 1, mark);
      q[qq][$].rc_ecn_open = ecn_open;
      if (open || dopen) begin
        stf_exp ce = q[qq][$];
        ce.rc_bound = dopen ? -1 : bound;
        ce.rc_at = adm_cycle - mc_sh_lag;
        ce.dr_open = dopen;
        rc_open_cpy.push_back(ce);
      end
      // a pair selected before a disable: enqueued, then drained
      if (!port_en[p]) drain_take(q[qq].pop_back());
    end
  endfunction

  // Adm cycle of the next copy test of port p as replication would take the queued jobs
  // with no stall (-1: no job holds a copy test of p)
  function longint next_copy_test(int p);
    longint first[$];
    mc_schedule(first);
    foreach (mc_jobs[j]) begin
      stf_frame f = mc_jobs[j];
      int from = (first[j] < 0) ? mc_next_port : 0;
      int ahead = 0;
      if (!f.sb.bitmap[p] || f.sb.src == p || p < from) continue;
      for (int k = from; k < p; k++) if (f.sb.bitmap[k]) ahead++;
      // a started job's next pair is taken in the next step
      return ((first[j] < 0) ? adm_cycle + 1 : first[j]) + ahead / 2;
    end
    return -1;
  endfunction

  function bit [NUM_PORTS-1:0] port_en_rep();
    return (adm_cycle >= port_en_w + 2) ? port_en : port_en_rep_old;
  endfunction

  function void mc_view_add(longint at, int qq, int delta);
    stf_event ev = new();
    int i = mc_view_q.size();
    ev.at = at;
    ev.beat = qq;
    while (i > 0 && mc_view_q[i-1].at > at) i--;
    mc_view_q.insert(i, ev);
    mc_view_delta.insert(i, delta);
  endfunction

  // Node and C[q] changes the copy tests of this adm cycle see
  function void mc_view_apply();
    while (mc_view_q.size() > 0 && mc_view_q[0].at <= adm_cycle) begin
      int qq = mc_view_q.pop_front().beat;
      int d = mc_view_delta.pop_front();
      mc_nodes_seen += d;
      if (!mc_cq_seen.exists(qq)) mc_cq_seen[qq] = 0;
      mc_cq_seen[qq] += d;
    end
  endfunction

  function int mc_nocopy_lag(int nports);
    return MC_NOCOPY_BASE + (nports + 1) / 2;
  endfunction

  // Events applied by time: keep each queue sorted by its cycle
  function void insert_event(ref stf_event evq[$], input stf_event ev);
    int i = evq.size();
    while (i > 0 && evq[i-1].at > ev.at) i--;
    evq.insert(i, ev);
  endfunction

  // A MIN-only frame past its EOP decision whose later cell went to SHARED: a kept one is
  // dropped with DT_LIMIT after all, rolled back as at its EOP; one dropped there with a
  // later reason takes DT_LIMIT instead (one reason a frame)
  function void check_cut_watch();
    for (int i = cut_watch.size() - 1; i >= 0; i--) begin
      stf_frame f = cut_watch[i];
      int dest = 0;
      if (f.dt_cut && f.reason != DR_NONE) begin
        drop_cnt[f.reason]--;
        drop_cnt[DR_DT_LIMIT]++;
        f.reason = DR_DT_LIMIT;
        cut_watch.delete(i);
      end else if (f.dt_cut) begin
        stf_event ev = new();
        int idx[$];
        for (int p = 0; p < NUM_PORTS; p++) if (f.sb.bitmap[p]) dest = p;
        idx = q[f.queue].find_first_index(x) with (x.frame == f);
        if (idx.size() > 0) begin
          q[f.queue].delete(idx[0]);
          by_key.delete(key(dest, f.id));
          queued_frames--;
        end else begin
          // taken by a port drain meanwhile: rolled back, not drained
          idx = dq[f.queue].find_first_index(x) with (x.frame == f);
          if (idx.size() > 0) begin
            drain_count(dq[f.queue][idx[0]], -1);
            dq[f.queue].delete(idx[0]);
            drain_rechain(f.queue);
            drained_key.delete(key(dest, f.id));
            dq_frames--;
          end else errors.push_back($sformatf("model: MIN-only frame id %0d left its queue", f.id));
        end
        frames_kept--;
        count_drop(f, DR_DT_LIMIT);
        ev.frame = f;
        ev.at = f.eop_adm + 6;
        insert_event(rb_q, ev);
        cut_watch.delete(i);
      end else if (f.beats_charged >= f.nbeats()) begin
        cut_watch.delete(i);
      end
    end
  endfunction

  // An uncorrectable NEXT or INFO word cut queue qq: its frames still queued are lost,
  // their accounting released, their cells leaked. Returns the cells lost.
  function int cut_queue(int qq);
    int lost = 0;
    while (q[qq].size() > 0) begin
      stf_exp e = q[qq].pop_front();
      by_key.delete(key(e.port, e.frame.id));
      queued_frames--;
      lost += e.frame.charged;
      if (e.copy) begin
        u[qq] -= e.frame.cells_stored();
        mc_nodes_held--;
        mc_view_add(adm_cycle, qq, -1);  // cut: return lag not stated
        e.frame.rc_late = 1;  // its packet's release at the cut: its cycle is not seen
        if (--e.frame.copies_left == 0) release_frame(e.frame);
      end else begin
        release_frame(e.frame);
      end
    end
    leaked += lost;
    frames_cut += 1;
    if (dirty) update_xoff();
    return lost;
  endfunction

  function longint key(int port, int unsigned id);
    return (longint'(port) << 32) | longint'(id);
  endfunction

  function void enqueue(stf_frame f, int port, int qq, bit copy, bit ecn);
    stf_exp e = new();
    e.frame = f;
    e.port  = port;
    e.queue = qq;
    e.copy  = copy;
    e.ecn   = ecn;
    if (by_key.exists(key(port, f.id)))
      errors.push_back($sformatf("test bench reused frame id %0d on port %0d", f.id, port));
    by_key[key(port, f.id)] = e;
    q[qq].push_back(e);
    queued_frames++;
  endfunction

  // ===================================================================== events in

  function void ig_sop(stf_frame f, longint edge_cycle);
    stf_event ev = new();
    ev.frame = f;
    ev.at = edge_cycle;
    sop_q.push_back(ev);
  endfunction

  function void ig_beat(stf_frame f, int beat, longint edge_cycle);
    stf_event ev = new();
    ev.frame = f;
    ev.beat = beat;
    ev.at = edge_cycle;
    beat_q.push_back(ev);
  endfunction

  function void ig_eop(stf_frame f, longint edge_cycle);
    stf_event ev = new();
    ev.frame = f;
    ev.at = edge_cycle;
    eop_q.push_back(ev);
  endfunction

  // The expected frame a port's egress frame should be (null: none)
  function stf_exp lookup(int port, int unsigned id);
    if (!by_key.exists(key(port, id))) return null;
    return by_key[key(port, id)];
  endfunction

  function bit at_head(stf_exp e);
    return q[e.queue].size() > 0 && q[e.queue][0] == e;
  endfunction

  // Last beat of e taken at egress at edge_cycle
  function void eg_done(stf_exp e, longint edge_cycle);
    stf_event ev = new();
    int idx[$];
    idx = q[e.queue].find_first_index(x) with (x == e);
    if (idx.size() > 0) q[e.queue].delete(idx[0]);
    by_key.delete(key(e.port, e.frame.id));
    queued_frames--;
    tx_frames[e.port]++;
    if (tracing()) $display("MT %0d egress id %0d port %0d queue %0d last beat at %0d", adm_cycle, e.frame.id, e.port, e.queue, edge_cycle);
    stat_tx(e);
    ev.exp_entry = e;
    ev.at = edge_cycle;
    rel_q.push_back(ev);
  endfunction

  // ===================================================================== time step

  // Process adm cycle a; every event that applies at a is known by then
  function void step(longint a);
    adm_cycle = a;
    dirty = 0;
    ll_req_hist[ll_slot(a)] = 0;
    wd_step(a);
    // A charge's bucket sees the counters at the start of its cycle (not the cycle's
    // releases), and a release takes HEADROOM as it stood then (not the cycle's charges).
    hr_new = '{default: 0};
    while (cpy_q.size() > 0 && cpy_q[0].at <= a) begin
      stf_exp ce = cpy_q.pop_front().exp_entry;
      u[ce.queue] += ce.frame.cells_stored();
      dirty = 1;
    end
    while (beat_q.size() > 0 && beat_q[0].at <= a - 5) begin
      stf_event ev = beat_q.pop_front();
      charge(ev.frame, ev.beat);
    end
    while (rel_q.size() > 0 && rel_q[0].at <= a - 2) begin
      longint y = rel_q[0].at;
      stf_exp e = rel_q.pop_front().exp_entry;
      if (e.copy) begin
        u[e.queue] -= e.frame.cells_stored();
        mc_nodes_held--;
        mc_view_add(y + mc_node_ret_lag, e.queue, -1);  // node and C[q] back at y + 4
        dirty = 1;
        if (--e.frame.copies_left == 0) begin
          if (e.frame.rep_end >= 0) begin
            // the packet's release applies 5 cycles after its last copy's
            stf_event pev = new();
            pev.frame = e.frame;
            pev.at = a + PKT_REL_LAG;
            insert_event(pkt_q, pev);
          end else begin
            e.frame.copies_done_at = a;  // completes when its replication ends
          end
        end
      end else begin
        release_frame(e.frame);
      end
    end
    while (rb_q.size() > 0 && rb_q[0].at <= a) release_frame(rb_q.pop_front().frame);
    while (pkt_q.size() > 0 && pkt_q[0].at <= a) begin
      stf_frame pf = pkt_q.pop_front().frame;
      last_pkt_at = a;
      last_pkt_cells = pf.charged;
      release_frame(pf);
    end
    if (cut_watch.size() > 0) check_cut_watch();
    if (stat_pending.size() > 0) stat_resolve();
    if (dirty || cfg_dirty) update_xoff();
    cfg_dirty = 0;
    if (drain_active) drain_bounds();
    while (sop_q.size() > 0 && sop_q[0].at <= a - 1) sop_decide(sop_q.pop_front().frame);
    while (eop_q.size() > 0 && eop_q[0].at <= a - 1) begin
      stf_frame ef = eop_q.pop_front().frame;
      eop_decide(ef);
      stat_fate(ef);
    end
    replicate();
    rc_step();
    rc_prune();
    shfree_hist[a%HIST] = shfree();
    shfree_lo_hist[a%HIST] = shfree_low();
    rc_lo_hist[a%HIST] = rc_lo;
    dr_update();
    if (drop_cnt[DR_DT_LIMIT] != dt_cnt_end) dt_changed_at = a;
    dt_cnt_end = drop_cnt[DR_DT_LIMIT];
    foreach (u[qq]) begin
      if (u[qq] < u_end[qq]) u_dec_seq[qq]++;
      u_end[qq] = u[qq];
    end
    foreach (hr[i, g]) begin
      if (hr[i][g] < hr_end[i][g]) hr_dec_seq[i][g]++;
      hr_end[i][g] = hr[i][g];
    end
    stat_sample();
    ll_busy_hist[ll_slot(a)] = (ll_used != 0 || hr_used != 0);
    while (ll_wr_q.size() > 0 && ll_wr_q[0].at <= a) begin
      ll_wr_t w = ll_wr_q.pop_front();
      int refused_before = refused_writes;
      reg_write(w.addr, w.data, w.strb);
      ll_wr_refused = refused_writes != refused_before;
      ll_wr_last_at = w.at;
      ll_wr_decided++;
    end
    wd.evaluate(a, q, port_en, wd_pause);
    if (tracing())
      $display("MT %0d end: SHFREE %0d SHARED %0d MC_USED %0d LL_USED %0d HR_USED %0d", a,
               shfree_hist[a%HIST], shared_used, mc_used, ll_used, hr_used);
  endfunction

  function bit events_pending();
    return sop_q.size() + beat_q.size() + eop_q.size() + rel_q.size() + rb_q.size() +
        pkt_q.size() + cut_watch.size() + mc_jobs.size() + cpy_q.size() + dq_frames > 0;
  endfunction

  // Everything admitted has left and every tally is back to zero
  function string idle_error();
    int want_min_rsv = 0;
    for (int qq = 0; qq < NUM_UC_QUEUES; qq++) want_min_rsv += qmin[qq];
    for (int qq = 0; qq < NUM_QUEUES; qq++)
    if (u[qq] != 0 || umin[qq] != 0)
      return $sformatf("model U[%0d] = %0d, Umin %0d", qq, u[qq], umin[qq]);
    foreach (pcnt[i, g])
    if (pcnt[i][g] != 0 || hr[i][g] != 0)
      return $sformatf("model P[%0d][%0d] = %0d, HR %0d", i, g, pcnt[i][g], hr[i][g]);
    if (shared_used || mc_used || ll_used || hr_used || mc_packets)
      return $sformatf(
          "model SHARED %0d MC %0d LL %0d HR %0d packets %0d",
          shared_used,
          mc_used,
          ll_used,
          hr_used,
          mc_packets
      );
    if (min_rsv != want_min_rsv)
      return $sformatf("model MIN_RSV %0d, want %0d", min_rsv, want_min_rsv);
    return "";
  endfunction

  // ===================================================================== statistics
  // The Statistics section: 64-bit counters per queue and port, XOFF and received-pause
  // rises, watermarks, and the LOSSLESS_TC register rule. Counted at each event's fate:
  // frame fate after its EOP decision (a MIN-only frame still being charged waits for
  // its last charge), copy outcomes with it, transmit at the last egress beat, drain at
  // the drain.

  localparam int QK_ENQ_FRAMES = 0, QK_ENQ_BYTES = 1, QK_TX_FRAMES = 2, QK_TX_BYTES = 3;
  localparam int QK_DROP_FRAMES = 4, QK_DROP_BYTES = 5, QK_ECN_FRAMES = 6;
  localparam int PK_RX_FRAMES = 0, PK_RX_BYTES = 1, PK_TX_FRAMES = 2, PK_TX_BYTES = 3;
  localparam int PK_DROP_FRAMES = 4, PK_DROP_BYTES = 5;
  localparam int STAT_LEN_MAX = 16383;  // len saturates here (giants)

  longint q_cnt[NUM_QUEUES][8];
  longint p_cnt[NUM_PORTS][8];
  longint xoff_cnt[NUM_PORTS][NUM_TC];
  longint pause_cnt[NUM_PORTS][NUM_TC];
  int qdepth_wm[NUM_QUEUES];  // highest U[q] since reset or the last write
  int hr_wm[NUM_PORTS][NUM_TC];  // highest HR[i][g] since reset or the last write
  int u_peak[NUM_QUEUES];  // since reset, never cleared (test diagnostics)
  stf_frame stat_pending[$];  // kept MIN-only frames whose last cells are still charged
  bit stat_pending_ecn[$];
  int refused_writes;
  bit keep_dropped = 1;  // off in long runs: dropped frames are kept only for diagnostics

  function int stat_len(stf_frame f);
    int len = f.length();
    return (len > STAT_LEN_MAX) ? STAT_LEN_MAX : len;
  endfunction

  function void stat_q(int qq, int k, longint n);
    q_cnt[qq][k] += n;
  endfunction

  function int dest_of(stf_frame f);
    for (int p = 0; p < NUM_PORTS; p++) if (f.sb.bitmap[p]) return p;
    return 0;
  endfunction

  function void stat_kept_uc(stf_frame f, bit ecn);
    stat_q(f.queue, QK_ENQ_FRAMES, 1);
    stat_q(f.queue, QK_ENQ_BYTES, stat_len(f));
    if (ecn) stat_q(f.queue, QK_ECN_FRAMES, 1);
  endfunction

  function void stat_dropped(stf_frame f, bit at_sop);
    int src = f.sb.src;
    p_cnt[src][PK_DROP_FRAMES]++;
    p_cnt[src][PK_DROP_BYTES] += stat_len(f);
    // unicast frames have a queue unless dropped BAD_SIDEBAND at SOP
    if (!f.mc && f.queue >= 0 && !(at_sop && f.reason == DR_BAD_SIDEBAND)) begin
      stat_q(f.queue, QK_DROP_FRAMES, 1);
      stat_q(f.queue, QK_DROP_BYTES, stat_len(f));
    end
  endfunction

  // Frame fate at its last ingress beat
  function void stat_fate(stf_frame f);
    int src = f.sb.src;
    p_cnt[src][PK_RX_FRAMES]++;
    p_cnt[src][PK_RX_BYTES] += stat_len(f);
    if (f.reason != DR_NONE) begin
      stat_dropped(f, !f.sop_admit);
      return;
    end
    if (!f.mc) begin
      stf_exp e = lookup(dest_of(f), f.id);
      bit ecn = (e != null) ? e.ecn : f.ecn;
      foreach (cut_watch[i])
      if (cut_watch[i] == f) begin
        stat_pending.push_back(f);
        stat_pending_ecn.push_back(ecn);
        return;
      end
      stat_kept_uc(f, ecn);
      return;
    end
    // a kept multicast frame: its copies count as replication reaches them (copy_check)
  endfunction

  // A kept MIN-only frame: dropped DT_LIMIT after all, or kept once its last cell is charged
  function void stat_resolve();
    for (int i = stat_pending.size() - 1; i >= 0; i--) begin
      stf_frame f = stat_pending[i];
      if (f.reason != DR_NONE) stat_dropped(f, 0);
      else if (f.beats_charged >= f.nbeats()) stat_kept_uc(f, stat_pending_ecn[i]);
      else continue;
      stat_pending.delete(i);
      stat_pending_ecn.delete(i);
    end
  endfunction

  function void stat_tx(stf_exp e);
    int len = stat_len(e.frame);
    stat_q(e.queue, QK_TX_FRAMES, 1);
    stat_q(e.queue, QK_TX_BYTES, len);
    p_cnt[e.port][PK_TX_FRAMES]++;
    p_cnt[e.port][PK_TX_BYTES] += len;
  endfunction

  // Drained frame or copy (its release; the model drains at the write)
  function void stat_drain(stf_exp e);
    int len = stat_len(e.frame);
    stat_q(e.queue, QK_DROP_FRAMES, 1);
    stat_q(e.queue, QK_DROP_BYTES, len);
    if (!e.copy) begin
      p_cnt[e.frame.sb.src][PK_DROP_FRAMES]++;
      p_cnt[e.frame.sb.src][PK_DROP_BYTES] += len;
    end
  endfunction

  function void pause_rise(int port, int tc);
    pause_cnt[port][tc]++;
  endfunction

  // Watermarks: end-of-cycle U and HR, as the registers sample them
  function void stat_sample();
    for (int qq = 0; qq < NUM_QUEUES; qq++) begin
      if (u[qq] > qdepth_wm[qq]) qdepth_wm[qq] = u[qq];
      if (u[qq] > u_peak[qq]) u_peak[qq] = u[qq];
    end
    foreach (hr[i, g]) if (hr[i][g] > hr_wm[i][g]) hr_wm[i][g] = hr[i][g];
  endfunction

  function bit stat_wm_addr(int addr);
    if (addr >= 'h9820 && addr < 'h9800 + 'h40 * NUM_PORTS && (addr % 'h40) >= 'h20) return 1;
    if (addr >= 'h9C00 && addr < 'h9C00 + 4 * NUM_QUEUES) return 1;
    return 0;
  endfunction

  // A watermark write (any value) sets it to the current value
  function void stat_wm_write(int addr);
    if (addr >= 'h9C00) begin
      int qq = (addr - 'h9C00) / 4;
      qdepth_wm[qq] = u[qq];
    end else begin
      int i = (addr - 'h9800) / 'h40;
      int g = ((addr - 'h9800) % 'h40 - 'h20) / 4;
      hr_wm[i][g] = hr[i][g];
    end
  endfunction

  // Counter write: a high word is held; a low word sets the counter to {held, data} and the
  // hold returns to 0. The error counters at 0x94xx are not followed (int counts here).
  bit [31:0] stat_hold;
  function void stat_cnt_write(int addr, bit [31:0] data);
    longint v;
    bit high = addr[2];
    int lo = addr & ~4;
    if (high) begin
      if (stat_cnt_writable(lo)) stat_hold = data;
      return;
    end
    if (!stat_cnt_writable(lo)) return;
    v = {stat_hold, data};
    stat_hold = 0;
    if (lo >= 'h6000 && lo < 'h9000) q_cnt[(lo - 'h6000) / 'h40][(lo % 'h40) / 8] = v;
    else if (lo >= 'h9000 && lo < 'h9400) p_cnt[(lo - 'h9000) / 'h40][(lo % 'h40) / 8] = v;
    else if (lo >= 'hA000 && (lo % 'h80) < 'h40) xoff_cnt[(lo - 'hA000) / 'h80][(lo % 'h40) / 8] = v;
    else if (lo >= 'hA000) pause_cnt[(lo - 'hA000) / 'h80][(lo % 'h40) / 8] = v;
  endfunction

  function bit stat_cnt_writable(int lo);
    if (lo >= 'h6000 && lo < 'h6000 + 'h40 * NUM_QUEUES) return (lo % 'h40) / 8 != 7;
    if (lo >= 'h9000 && lo < 'h9000 + 'h40 * NUM_PORTS) return (lo % 'h40) / 8 < 6;
    if (lo >= 'h9400 && lo < 'h9500) return stat_reg_info(lo) == 2;
    return lo >= 'hA000 && lo < 'hA000 + 'h80 * NUM_PORTS;
  endfunction

  // Statistics window: 2 RO, 5 watermark (RW, a write clears), 0 unmapped
  function int stat_reg_info(int addr);
    if (addr >= 'h6000 && addr < 'h6000 + 'h40 * NUM_QUEUES) return 2;
    if (addr >= 'h9000 && addr < 'h9000 + 'h40 * NUM_PORTS) return 2;
    if (addr >= 'h9400 && addr < 'h9400 + 8 * NUM_DROP_REASONS) return 2;
    if (addr == 'h9470 || addr == 'h9474) return 2;  // CPY_WRED64
    if (addr >= 'h9480 && addr < 'h9500) return 2;
    if (stat_wm_addr(addr)) return 5;
    if (addr >= 'h9800 && addr < 'h9800 + 'h40 * NUM_PORTS && (addr % 'h40) < 'h20) return 2;
    if (addr >= 'hA000 && addr < 'hA000 + 'h80 * NUM_PORTS) return 2;
    return 0;
  endfunction

  // LOSSLESS_TC rule: more than two lossless TCs, two lossless TCs on one queue, or a change
  // of the lossless set or of a lossless TC's queue while LL_USED or HR_USED is not 0 or a
  // lossless SOP is on its way, is refused (PSLVERR). Taken in the write's first access
  // cycle: LL_USED and HR_USED as they stand then (the counters two cycles before), and the
  // SOP requests of that cycle and the LL_REQ_WINDOW - 1 before (their first cell is not in
  // LL_USED yet).

  // A LOSSLESS_TC or TC_QMAP write whose first access cycle is at: decided and applied
  // at the end of that cycle's step
  function void ll_write_at(int addr, bit [31:0] data, bit [3:0] strb, longint at);
    ll_wr_q.push_back('{addr: addr, data: data, strb: strb, at: at});
  endfunction

  function int ll_slot(longint a);
    return int'(((a % LL_HIST) + LL_HIST) % LL_HIST);
  endfunction

  function bit ll_window_busy();
    if (ll_busy_hist[ll_slot(adm_cycle - 2)]) return 1;
    for (int i = 0; i < LL_REQ_WINDOW; i++) if (ll_req_hist[ll_slot(adm_cycle - i)]) return 1;
    return 0;
  endfunction

  function bit write_refused(int addr, bit [31:0] merged);
    bit [NUM_TC-1:0] set_new = lossless_tc;
    int qmap_new[NUM_TC] = tc_qmap;
    bit moved = 0;
    if (addr != 'h001C && addr != 'h0020) return 0;
    if (addr == 'h001C) begin
      set_new = merged[NUM_TC-1:0];
      moved   = set_new != lossless_tc;
    end else begin
      for (int k = 0; k < NUM_TC; k++) begin
        qmap_new[k] = (merged >> (3 * k)) & ((1 << QPP_W) - 1);
        if (lossless_tc[k] && qmap_new[k] != tc_qmap[k]) moved = 1;
      end
    end
    // At any time: more than two lossless TCs, or two lossless TCs on one queue
    if ($countones(set_new) > 2 || ll_queue_shared(set_new, qmap_new)) begin
      refused_writes++;
      return 1;
    end
    if (moved && ll_window_busy()) begin
      refused_writes++;
      return 1;
    end
    return 0;
  endfunction

  // A lossless queue carries one TC: two TCs of the set that the map puts on one queue
  function bit ll_queue_shared(bit [NUM_TC-1:0] set, int qmap[NUM_TC]);
    for (int k = 0; k < NUM_TC; k++)
    for (int j = k + 1; j < NUM_TC; j++) if (set[k] && set[j] && qmap[k] == qmap[j]) return 1;
    return 0;
  endfunction

  // The PSLVERR a write should get from the rule (the model's configuration unchanged)
  function bit write_would_refuse(int addr, bit [31:0] data, bit [3:0] strb);
    bit [31:0] mask, rst, old, bytes;
    bit r;
    addr = addr & 'hFFFC;
    if (addr != 'h001C && addr != 'h0020) return 0;
    void'(reg_info(addr, mask, rst));
    old = reg_value(addr);
    for (int b = 0; b < 4; b++) bytes[b*8+:8] = strb[b] ? 8'hFF : 8'h00;
    r = write_refused(addr, ((old & ~bytes) | (data & bytes)) & mask);
    if (r) refused_writes--;
    return r;
  endfunction

  function void stat_reset();
    stat_hold = 0;
    foreach (q_cnt[qq, k]) q_cnt[qq][k] = 0;
    foreach (p_cnt[i, k]) p_cnt[i][k] = 0;
    foreach (xoff_cnt[i, g]) begin
      xoff_cnt[i][g]  = 0;
      pause_cnt[i][g] = 0;
      hr_wm[i][g] = 0;
    end
    foreach (qdepth_wm[qq]) begin
      qdepth_wm[qq] = 0;
      u_peak[qq] = 0;
    end
    stat_pending.delete();
    stat_pending_ecn.delete();
    refused_writes = 0;
    ll_req_hist = '{default: 0};
    ll_busy_hist = '{default: 0};
    ll_wr_q.delete();
  endfunction

  // ===================================================================== shapers

  // Registers of the stf_sch window (interface specification, "Shapers"); the model keeps
  // no bucket state: tests work the shaped bytes from RATE, BURST and the wheel bound
  localparam int SHP_UNLIMITED = 0;  // RATE 0: unlimited (reset)

  function int shp_reg_info(int addr, output bit [31:0] mask, output bit [31:0] rst);
    mask = '0;
    rst  = '0;
    if (addr == 'h4F00) begin
      mask = 32'hFF;
      rst  = 20;
      return 1;
    end
    if (addr >= 'h4000 && addr < 'h4000 + 'h10 * NUM_QUEUES) begin
      case (addr % 'h10)
        0: begin
          mask = 32'h3F_FFFF;
          return 1;
        end
        4: begin
          mask = 32'h3_FFFF;
          rst  = 16384;
          return 1;
        end
        8: begin
          rst = 16384;
          return 2;
        end
        default: return 4;
      endcase
    end
    if (addr >= 'h4C00 && addr < 'h4C00 + 'h10 * NUM_PORTS) begin
      case (addr % 'h10)
        0: begin
          mask = 32'h3F_FFFF;
          return 1;
        end
        4: begin
          mask = 32'h3_FFFF;
          rst  = 16384;
          return 1;
        end
        8: begin
          rst = 16384;
          return 2;
        end
        default: return 4;
      endcase
    end
    return 4;
  endfunction

  // ===================================================================== PFC watchdog

  // The queues the watchdog times: the queue of the first and of the second lossless TC
  // in TC order, -1 for none or for the queue of the first again
  function void ll_slots(output int sel[QM_LL_SLOTS]);
    int n = 0;
    foreach (sel[s]) sel[s] = -1;
    for (int tc = 0; tc < NUM_TC; tc++) begin
      if (lossless_tc[tc] && n < QM_LL_SLOTS) begin
        sel[n] = tc_qmap[tc];
        for (int s = 0; s < n; s++) if (sel[s] == tc_qmap[tc]) sel[n] = -1;
        n++;
      end
    end
  endfunction

  function void wd_reg_written(int addr);
    wd.apply(reg_value('h0400), reg_value('h0404), reg_value('h0408), reg_value('h040C),
             addr == 'h0400, adm_cycle);
  endfunction

  // Timers of cycle a; a queue that enters storm is drained (released at once in the
  // model; the block's release time is not predicted, so XOFF is not checked meanwhile)
  function void wd_step(longint a);
    bit entered[NUM_UC_QUEUES];
    wd.advance(a, entered);
    foreach (entered[qq]) if (entered[qq]) wd_drain_queue(qq);
  endfunction

  // SOP at t decided at a = t + 1: WATCHDOG when the queue is in storm in cycle t + 2
  function bit wd_sop_drop(stf_frame f);
    if (!wd.lanes_agree(f.queue))
      errors.push_back($sformatf(
          "model: frame id %0d SOP at %0d to queue %0d while its storm entry is not predicted (head 1..8 cycles after EOP)",
          f.id, f.sop_cycle, f.queue));
    if (!wd.storm_next(f.queue, 0)) return 0;
    count_drop(f, DR_WATCHDOG);
    return 1;
  endfunction

  // A frame enqueued into a queue in storm (admitted before E) is drained
  function void wd_enqueued(int qq);
    if (wd.storm_next(qq, 0)) wd_drain_queue(qq);
  endfunction

  function void wd_drain_queue(int qq);
    int cells = 0;
    bit pgs[NUM_PORTS][NUM_TC] = '{default: 0};
    for (int i = q[qq].size() - 1; i >= 0; i--) begin
      stf_exp e = q[qq][i];
      stf_event ev = new();
      if (wd.started.exists(key(e.port, e.frame.id))) continue;  // being sent: finishes
      pgs[e.frame.sb.src][e.frame.sb.tc] = 1;
      if (e.frame.lossless) wd_ll_held += e.frame.cells_stored();
      q[qq].delete(i);
      by_key.delete(key(e.port, e.frame.id));
      wd_drained_key[key(e.port, e.frame.id)] = e;
      queued_frames--;
      drop_cnt[DR_DRAIN_WATCHDOG]++;
      drop_frames[e.frame.sb.src]++;
      stat_drain(e);
      frames_drained++;
      cells += e.frame.cells_stored();
      ev.exp_entry = e;
      // its last cells may still be charging
      ev.at = (e.frame.eop_cycle + 6 > adm_cycle) ? e.frame.eop_cycle + 6 : adm_cycle;
      insert_event(rel_q, ev);
    end
    if (cells == 0) return;
    wd_drained_cells += cells;
    wd_drain_q[qq] = 1;
    wd_drain_seq++;
    // one drain context per pipe, about 7 cycles a cell: allow 16, plus the read loop
    if (wd_xoff_hold < adm_cycle + 500) wd_xoff_hold = adm_cycle + 500;
    wd_xoff_hold += 16 * cells;
    // one drain context a pipe: a new drain can delay the releases of every held PG
    foreach (wd_pg_hold[i, g])
    if (pgs[i][g] || wd_pg_hold[i][g] > adm_cycle) wd_pg_hold[i][g] = wd_xoff_hold;
  endfunction

  // o_pfc_xoff of PG (i, g) not predicted in this cycle: a watchdog drain may still hold
  // the PG's charges, or its lossless cells may put the block's LL_USED across LL_FLOOR
  function bit wd_xoff_open(int i, int g, longint c);
    bit floor_model, floor_block;
    if (c >= wd_xoff_hold) begin
      wd_ll_held = 0;
      return 0;
    end
    if (c < wd_pg_hold[i][g]) return 1;
    floor_model = (ll_pool - ll_used) < ll_floor;
    floor_block = (ll_pool - ll_used - wd_ll_held) < ll_floor;
    return floor_model != floor_block;
  endfunction

  // A queue cut in storm (uncorrectable NEXT or INFO word found by the drain), told by the
  // test with the frames it took: the model drained them at the entry; they are lost
  // instead (no DRAIN_WATCHDOG, Q_DROP or DROP_FRAMES count) and their cells leaked. Their
  // accounting was released at the entry, as the cut releases it. Returns the cells.
  function int wd_cut(int port, stf_frame lost[$]);
    int cells = 0;
    foreach (lost[i]) begin
      stf_exp e;
      int len;
      if (!wd_drained_key.exists(key(port, lost[i].id))) begin
        errors.push_back($sformatf("model: frame id %0d to port %0d told cut in storm, not drained by the model",
                                   lost[i].id, port));
        continue;
      end
      e = wd_drained_key[key(port, lost[i].id)];
      wd_drained_key.delete(key(port, lost[i].id));
      len = stat_len(e.frame);
      drop_cnt[DR_DRAIN_WATCHDOG]--;
      drop_frames[e.frame.sb.src]--;
      frames_drained--;
      stat_q(e.queue, QK_DROP_FRAMES, -1);
      stat_q(e.queue, QK_DROP_BYTES, -len);
      p_cnt[e.frame.sb.src][PK_DROP_FRAMES]--;
      p_cnt[e.frame.sb.src][PK_DROP_BYTES] -= len;
      cells += e.frame.charged;
    end
    leaked += cells;
    frames_cut += 1;
    return cells;
  endfunction

  // Egress: a frame's first beat offered (it has left its queue's head)
  function void wd_started(int port, int unsigned id);
    wd.started[key(port, id)] = 1;
  endfunction

  // Block reset: control state, counters and configuration back to reset values
  function void reset();
    if (wd == null) wd = new();
    wd.reset();
    wd_pause = '0;
    wd_xoff_hold = -1;
    wd_pg_hold = '{default: -1};
    wd_ll_held = 0;
    wd_drained_cells = 0;
    foreach (wd_drain_q[qq]) wd_drain_q[qq] = 0;
    wd_drain_seq = 0;
    wd_drained_key.delete();
    regs.delete();
    foreach (u[i]) begin
      u[i] = 0;
      umin[i] = 0;
      q[i].delete();
    end
    by_key.delete();
    drained_key.delete();
    foreach (dq[qq]) dq[qq].delete();
    dq_frames = 0;
    drain_reenabled.delete();
    drain_ambig_pg.delete();
    drain_ambig_cells.delete();
    drain_ambig_f.delete();
    dr_bucket_resolved = 0;
    dr_bucket_flipped = 0;
    drain_active = 0;
    drain_check = '{default: DC_EXACT};
    foreach (whole_cells[p]) begin
      whole_cells[p] = 0;
      whole_any[p] = 0;
      dq_from[p] = 0;
      dq_write[p] = 0;
    end
    drain_bound_cycles = 0;
    drain_any_cycles = 0;
    drain_polls = 0;
    drain_unresolved = 0;
    drain_released = 0;
    drain_whole_frames = 0;
    drain_resent = 0;
    drain_ambig_buckets = 0;
    drain_sop_close = 0;
    drain_early_ok = 0;
    drain_worst = 0;
    dropped.delete();
    cut_watch.delete();
    queued_frames = 0;
    last_pkt_at = -100;
    last_pkt_cells = 0;
    release_close_calls = 0;
    frames_cut = 0;
    shared_used = 0;
    mc_used = 0;
    ll_used = 0;
    hr_used = 0;
    mc_packets = 0;
    leaked = 0;
    foreach (pcnt[i, g]) begin
      pcnt[i][g] = 0;
      hr[i][g] = 0;
      xoff[i][g] = 0;
      peak_hr[i][g] = 0;
      xoff_changed[i][g] = 0;
      xoff_lo[i][g] = 0;
      xoff_lo_changed[i][g] = 0;
      xoff_hi2[i][g] = 0;
      xoff_hi2_changed[i][g] = 0;
    end
    sop_q.delete();
    beat_q.delete();
    eop_q.delete();
    rel_q.delete();
    rb_q.delete();
    pkt_q.delete();
    foreach (rx_frames[i]) begin
      rx_frames[i]   = 0;
      tx_frames[i]   = 0;
      drop_frames[i] = 0;
    end
    foreach (drop_cnt[r]) drop_cnt[r] = 0;
    sup_src = 0;
    sup_dis = 0;
    cpy_drop = 0;
    frames_kept = 0;
    copies_planned = 0;
    frames_drained = 0;
    copies_drained = 0;
    stat_reset();
    mc_jobs.delete();
    copy_seen.delete();
    cpy_q.delete();
    mc_next_port = 0;
    mc_nodes_held = 0;
    mc_view_q.delete();
    mc_view_delta.delete();
    mc_nodes_seen = 0;
    mc_cq_seen.delete();
    mc_entry_ret_q.delete();
    mc_node_refused = 0;
    rc_lo = 0;
    rc_hi = 0;
    rc_fast = 0;
    rc_fast_at.delete();
    rc_fast_cells.delete();
    rc_rel_cum = 0;
    rc_rel_at = '{default: 0};
    rc_rel_exact_cum = 0;
    rc_rel_exact_at = '{default: 0};
    rc_hi_drain = 0;
    rc_obs_v = -1;
    rc_leaked_seen = 0;
    rc_hi_peak = 0;
    rc_lo_peak = 0;
    rc_open_uc.delete();
    rc_open_cpy.delete();
    rc_open_mcf.delete();
    rc_tests_ex = 0;
    rc_decided_ex = 0;
    rc_open = 0;
    rc_open_admit = 0;
    rc_open_refuse = 0;
    rc_open_mc = 0;
    rc_polls = 0;
    mc_node_refused_first = 0;
    mc_node_refused_last = 0;
    mc_dt_drops = 0;
    mc_full_job = 0;
    mc_full_pkt = 0;
    ecn_marks_uc = 0;
    ecn_marks_mc = 0;
    copy_close_calls = 0;
    wred_reset();
    apply_regs();
    port_en_rep_old = port_en;
    port_en_w = -10;
    pe_copy_old = 0;
    pe_copy_new = 0;
    pe_sop_old = 0;
    pe_sop_new = 0;
    dr_open_tests = 0;
    dr_open_admit = 0;
    dr_open_refuse = 0;
    dr_open_egress = 0;
    dr_open_order = 0;
    dr_open_mc = 0;
    dr_open_minonly = 0;
    dr_open_reason = 0;
    dr_open_lost = 0;
    dr_probes = 0;
    dr_probe_miss = 0;
    dr_q_out = '{default: 0};
    dr_mc_out = 0;
    u_end = '{default: 0};
    dr_reason_q.delete();
    dt_changed_at = 0;
    dt_cnt_end = 0;
    dr_reason_reads = 0;
    dr_reason_sop = 0;
    dr_reason_eop = 0;
    dr_reason_miss = 0;
    hr_end = '{default: 0};
    dr_split = '{default: 0};
    dr_splits = 0;
    dr_split_exact = 0;
    dr_split_fixed = 0;
    dr_split_probes = 0;
    dr_split_miss = 0;
    foreach (shfree_hist[h]) begin
      shfree_hist[h] = shfree();
      shfree_dhi_hist[h] = shfree();
      shfree_dlo_hist[h] = shfree();
      shfree_lo_hist[h] = shfree();
      rc_lo_hist[h] = 0;
    end
  endfunction
  // ===================================================================== WRED and ECN
  // Eight profiles, a profile index per queue, four 16-bit LFSRs (points 0, 1: unicast SOP decisions of pipe 0, 1;
  // points 2, 3: copies by bitmap-bit parity). Register writes apply when the APB driver
  // ends them: tests change profiles and seeds only while nothing is evaluated.

  localparam int WRED_POINTS = 4;
  localparam bit [15:0] LFSR_RESET = 16'hACE1;
  localparam int DEPTH_MAX = 2 * NUM_CELLS - 1;  // log2(NC) + 1-bit depth fields
  localparam int WV_NONE = 0, WV_MARK = 1, WV_DROP = 2;

  bit [15:0] lfsr[WRED_POINTS];
  int wred_min[NUM_QUEUES], wred_max[NUM_QUEUES], wred_slope[NUM_QUEUES];
  bit wred_en[NUM_QUEUES], wred_ecn_en[NUM_QUEUES];
  int cpy_wred;  // copies refused by WRED (CPY_WRED)
  int wred_evals[WRED_POINTS];
  int wred_hits[NUM_QUEUES];  // hit verdicts, every evaluation
  int wred_slope_evals[NUM_QUEUES], wred_slope_hits[NUM_QUEUES];  // with MIN <= U < MAX
  int wred_q_drops[NUM_QUEUES];  // unicast frames dropped WRED and copies refused by WRED

  localparam int WRED_PROFILES = 8;

  function int wred_reg_info(int addr, output bit [31:0] mask, output bit [31:0] rst);
    int pp = (addr - 'h5000) / 'h10;
    mask = '0;
    rst  = '0;
    if (addr >= 'h5800) begin  // WRED_PROF[q]: [2:0] profile of queue q
      if (addr >= 'h5800 + 4 * NUM_QUEUES) return 4;
      mask = WRED_PROFILES - 1;
      return 1;
    end
    if (pp >= WRED_PROFILES) return 4;  // unit window: reads 0
    case (addr % 'h10)
      0, 4: begin
        mask = DEPTH_MAX;
        rst  = DEPTH_MAX;
      end
      8: mask = 32'h3F;
      default: return 4;
    endcase
    return 1;
  endfunction

  // The per-queue arrays hold the profile each queue's index selects
  function void wred_apply_regs();
    for (int qq = 0; qq < NUM_QUEUES; qq++) begin
      int pp = reg_value('h5800 + 4 * qq);
      bit [31:0] ctl = reg_value('h5008 + 'h10 * pp);
      wred_min[qq] = reg_value('h5000 + 'h10 * pp);
      wred_max[qq] = reg_value('h5004 + 'h10 * pp);
      wred_slope[qq] = ctl[3:0];
      wred_en[qq] = ctl[4];
      wred_ecn_en[qq] = ctl[5];
    end
  endfunction

  function bit [15:0] lfsr_next(bit [15:0] s);
    return {s[14:0], s[15] ^ s[13] ^ s[12] ^ s[10]};  // x^16 + x^14 + x^13 + x^11 + 1
  endfunction

  function void lfsr_write(int k, bit [15:0] v);
    lfsr[k] = (v == 0) ? 16'h0001 : v;
  endfunction

  // The queue's profile on U with R: hit when MIN <= U and (U >= MAX or R < (U - MIN) << SLOPE)
  function bit wred_hit(int qq, int uval, bit [15:0] r);
    if (uval < wred_min[qq]) return 0;
    if (uval >= wred_max[qq]) return 1;
    return longint'(r) < (longint'(uval - wred_min[qq]) << wred_slope[qq]);
  endfunction

  // One evaluation at point k: compares the LFSR value before its advance
  function int wred_eval(int k, int qq, int uval);
    bit hit = wred_hit(qq, uval, lfsr[k]);
    if (tracing())
      $display("MT %0d WRED point %0d queue %0d U %0d R 0x%04h hit %0d", adm_cycle, k, qq, uval,
               lfsr[k], hit);
    lfsr[k] = lfsr_next(lfsr[k]);
    wred_evals[k]++;
    if (uval >= wred_min[qq] && uval < wred_max[qq]) begin
      wred_slope_evals[qq]++;
      wred_slope_hits[qq] += hit;
    end
    if (!hit) return WV_NONE;
    wred_hits[qq]++;
    if (wred_ecn_en[qq]) return WV_MARK;
    if (wred_en[qq]) return WV_DROP;  // a lossless frame is marked instead (sop_decide)
    return WV_NONE;
  endfunction

  function void wred_reset();
    for (int k = 0; k < WRED_POINTS; k++) begin
      lfsr[k] = LFSR_RESET + 16'(k);
      wred_evals[k] = 0;
    end
    foreach (wred_hits[qq]) begin
      wred_hits[qq] = 0;
      wred_q_drops[qq] = 0;
      wred_slope_evals[qq] = 0;
      wred_slope_hits[qq] = 0;
    end
    cpy_wred = 0;
  endfunction
endclass
