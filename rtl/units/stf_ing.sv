// Ingress cell writer, one per pipe: skid register, SOP admission, cell writes with
// link words, per-frame tallies, EOP checks, enqueue or multicast job, rollback.
// Timing contract: unit contracts, "Ingress pipeline".

module stf_ing
  import stf_pkg::*;
#(
    parameter int PIPE = 0
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  cfg_t                   i_cfg,
    input  logic                   i_init_done,
    // Ingress AXI4-Stream
    input  logic                   i_tvalid,
    output logic                   o_tready,
    input  logic      [DATA_W-1:0] i_tdata,
    input  logic      [KEEP_W-1:0] i_tkeep,
    input  logic                   i_tlast,
    input  ig_tuser_t              i_tuser,
    // SOP admission (stf_adm answers ADM_WAIT cycles after the request)
    output logic                   o_adm_req_valid,
    output adm_req_t               o_adm_req,
    input  logic                   i_adm_rsp_valid,
    input  adm_rsp_t               i_adm_rsp,
    // Per-cell charge (bucket answered one cycle later)
    output logic                   o_chg_valid,
    output charge_t                o_chg,
    input  bucket_e                i_chg_bucket,
    // Rollback release of an admitted frame's tallies
    output logic                   o_rel_valid,
    output release_t               o_rel,
    // Pre-allocation FIFO in stf_fcm
    input  logic                   i_pa_head_valid,
    input  cell_ptr_t              i_pa_head,
    input  logic                   i_pa_next_valid,
    input  cell_ptr_t              i_pa_next,
    output logic                   o_pa_pop,
    output logic                   o_pa_hold,
    // Cell write to stf_buf
    output logic                   o_wr_valid,
    output cell_wr_t               o_wr,
    // Rollback frees to stf_fcm
    output logic                   o_free_valid,
    output cell_ptr_t              o_free_cell,
    input  logic                   i_free_ready,
    // Unicast enqueue to stf_qm (never refused)
    output logic                   o_enq_valid,
    output qentry_t                o_enq,
    input  logic                   i_qm_near_full,
    // Multicast job to stf_mcr
    output logic                   o_mc_job_valid,
    output mc_job_t                o_mc_job,
    input  logic                   i_mc_job_room,
    // Audit and statistics
    output cnt_t                   o_held_cells,
    output ing_evt_t               o_evt
);

  // Stages, by cycle after the port handshake (cycle 0):
  //   1 skid register: SOP request           4 length, giant/runt compare
  //   2 tkeep checks, popcount partials      5 write, charge, SOP answer
  //   3 popcount sum, beat count             6 bucket back, EOP fate, rollback
  localparam int RING_IDX_W = $clog2(RING_DEPTH);
  localparam int RING_PTR_W = RING_IDX_W + 1;  // wrap bit
  // Ring room kept when tready falls: one stored frame plus the beats in flight
  localparam int RING_RESERVE = 80;
  localparam int RING_LIMIT = RING_DEPTH - RING_RESERVE;
  localparam int PA_HOLD_CYCLES = 8;
  localparam int HOLD_CNT_W = $clog2(PA_HOLD_CYCLES + 1);
  localparam int PC_GROUP = 8;  // tkeep bits per first-level popcount
  localparam int PC_GROUPS = KEEP_W / PC_GROUP;
  localparam int PC_PART_W = $clog2(PC_GROUP + 1);
  localparam int PC_W = $clog2(KEEP_W + 1);
  localparam int CELL_SHIFT = $clog2(CELL_BYTES);
  // Beats before the last, saturating at 2^BEAT_W - 1 (above 2^LEN_W / CELL_BYTES), so
  // a saturated count still measures the frame above len's saturation
  localparam int BEAT_W = LEN_W - CELL_SHIFT + 1;
  localparam int LEN_FULL_W = BEAT_W + CELL_SHIFT + 1;

  if (ADM_WAIT != 4) begin : g_adm_wait_check
    $error("stf_ing: the delay line has four stages (cycles 2 to 5): ADM_WAIT must be 4");
  end

  // Popcount of one tkeep group, as a two-level adder tree
  function automatic logic [PC_PART_W-1:0] popcount_group(input logic [PC_GROUP-1:0] bits);
    logic [PC_PART_W-1:0] pair[PC_GROUP/2];
    logic [PC_PART_W-1:0] quad[PC_GROUP/4];
    for (int i = 0; i < PC_GROUP / 2; i++) begin
      pair[i] = PC_PART_W'(bits[2*i]) + PC_PART_W'(bits[2*i+1]);
    end
    for (int i = 0; i < PC_GROUP / 4; i++) begin
      quad[i] = pair[2*i] + pair[2*i+1];
    end
    return quad[0] + quad[1];
  endfunction

  function automatic logic [BEAT_W-1:0] sat_inc(input logic [BEAT_W-1:0] value);
    return (value == '1) ? value : value + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Port and skid register (cycle 0, 1)
  // ---------------------------------------------------------------------------
  logic      tready_r;
  logic      tready_nxt;
  logic      port_in_frame_r;
  logic      port_in_frame_nxt;
  logic      push;
  ing_beat_t push_beat;
  logic      skid_valid_r;
  ing_beat_t skid_beat_r;
  logic      ring_room;

  assign push = i_tvalid && tready_r;
  assign o_tready = tready_r;
  assign port_in_frame_nxt = push ? !i_tlast : port_in_frame_r;

  always_comb begin
    push_beat.sop   = !port_in_frame_r;
    push_beat.eop   = i_tlast;
    push_beat.tuser = i_tuser;
    push_beat.keep  = i_tkeep;
    push_beat.data  = i_tdata;
  end

  // Nothing behind the skid stalls (stage 1 moves on every cycle), so it never holds
  // more than the beat taken last cycle: one register, not a FIFO, and the lags of the
  // accounting contract hold for every beat. The beat is loaded every cycle (valid apart).
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skid_valid_r <= 1'b0;
    end else begin
      skid_valid_r <= push;
    end
  end

  always_ff @(posedge i_clk) begin
    skid_beat_r <= push_beat;
  end

  logic unused_cfg;  // the configuration bus is shared; only IG_EN is used here
  assign unused_cfg = ^i_cfg;

  // IG_EN is looked at only between frames: a frame in progress is taken whole.
  // tready is registered; the skid always has room for the beat taken as it falls.
  assign tready_nxt = i_init_done && (i_cfg.ig_en[PIPE] || port_in_frame_nxt) &&
      ring_room && !i_qm_near_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tready_r <= 1'b0;
      port_in_frame_r <= 1'b0;
    end else begin
      tready_r <= tready_nxt;
      port_in_frame_r <= port_in_frame_nxt;
    end
  end

  // Cycle 1: the beat is in the skid register; a first beat asks for admission.
  assign o_adm_req_valid = skid_valid_r && skid_beat_r.sop;
  assign o_adm_req.src = skid_beat_r.tuser.src;
  assign o_adm_req.tc = skid_beat_r.tuser.tc;
  assign o_adm_req.bitmap = skid_beat_r.tuser.bitmap;

  // ---------------------------------------------------------------------------
  // Delay line, cycles 2 to 4: tkeep checks and length
  // ---------------------------------------------------------------------------
  logic                                      s2_valid_r;
  ing_side_t                                 s2_side_r;
  logic      [    KEEP_W-1:0]                s2_keep_r;
  logic      [    DATA_W-1:0]                s2_data_r;
  logic                                      s2_keep_ok;
  logic      [ PC_GROUPS-1:0][PC_PART_W-1:0] s2_pc_part;

  logic                                      s3_valid_r;
  ing_side_t                                 s3_side_r;
  logic                                      s3_keep_ok_r;
  logic      [ PC_GROUPS-1:0][PC_PART_W-1:0] s3_pc_part_r;
  logic      [    DATA_W-1:0]                s3_data_r;
  logic      [      PC_W-1:0]                s3_pc;
  logic      [    BEAT_W-1:0]                s3_beats_before;
  logic                                      s3_keep_bad;
  logic      [    BEAT_W-1:0]                beat_cnt_r;
  logic                                      keep_bad_r;

  logic                                      s4_valid_r;
  ing_side_t                                 s4_side_r;
  logic                                      s4_keep_bad_r;
  logic      [      PC_W-1:0]                s4_pc_r;
  logic      [    BEAT_W-1:0]                s4_beats_before_r;
  logic      [    DATA_W-1:0]                s4_data_r;
  logic      [LEN_FULL_W-1:0]                s4_len_full;
  ing_eop_t                                  s4_chk;

  logic                                      s5_valid_r;
  ing_side_t                                 s5_side_r;
  ing_eop_t                                  s5_chk_r;
  logic      [    DATA_W-1:0]                s5_data_r;

  // Cycle 2: tkeep legal for the beat's position; popcount partial sums
  always_comb begin
    if (s2_side_r.eop) begin
      // Last beat: byte 0 kept and no kept byte above a dropped one
      s2_keep_ok = s2_keep_r[0] && !(|(s2_keep_r[KEEP_W-1:1] & ~s2_keep_r[KEEP_W-2:0]));
    end else begin
      s2_keep_ok = &s2_keep_r;
    end
    for (int g = 0; g < PC_GROUPS; g++) begin
      s2_pc_part[g] = popcount_group(s2_keep_r[g*PC_GROUP+:PC_GROUP]);
    end
  end

  // Cycle 3: popcount sum (balanced tree); per-frame beat count and tkeep flag
  always_comb begin
    logic [PC_W-1:0] node[2*PC_GROUPS];
    node[0] = '0;
    for (int g = 0; g < PC_GROUPS; g++) begin
      node[PC_GROUPS+g] = PC_W'(s3_pc_part_r[g]);
    end
    for (int i = PC_GROUPS - 1; i >= 1; i--) begin
      node[i] = node[2*i] + node[2*i+1];
    end
    s3_pc = node[1];
    s3_beats_before = s3_side_r.sop ? '0 : beat_cnt_r;
    s3_keep_bad = (!s3_side_r.sop && keep_bad_r) || !s3_keep_ok_r;
  end

  // Cycle 4: length = 128 x (beats - 1) + popcount(last tkeep)
  always_comb begin
    s4_len_full = {1'b0, s4_beats_before_r, CELL_SHIFT'(0)} + LEN_FULL_W'(s4_pc_r);
    s4_chk.keep_bad = s4_keep_bad_r;
    s4_chk.giant = s4_len_full > LEN_FULL_W'(MAX_FRAME_BYTES);
    s4_chk.runt = s4_len_full < LEN_FULL_W'(MIN_FRAME_BYTES);
    s4_chk.err = s4_side_r.tuser.err;
    s4_chk.len_sat = s4_len_full > LEN_FULL_W'({LEN_W{1'b1}});
    s4_chk.len = len_t'(s4_len_full);  // exact for every frame that is not a giant
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_side_r <= '0;
      s3_valid_r <= 1'b0;
      s3_side_r <= '0;
      s3_keep_ok_r <= 1'b0;
      s3_pc_part_r <= '0;
      beat_cnt_r <= '0;
      keep_bad_r <= 1'b0;
      s4_valid_r <= 1'b0;
      s4_side_r <= '0;
      s4_keep_bad_r <= 1'b0;
      s4_pc_r <= '0;
      s4_beats_before_r <= '0;
      s5_valid_r <= 1'b0;
      s5_side_r <= '0;
      s5_chk_r <= '0;
    end else begin
      s2_valid_r <= skid_valid_r;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
      s5_valid_r <= s4_valid_r;
      if (skid_valid_r) begin
        s2_side_r.sop   <= skid_beat_r.sop;
        s2_side_r.eop   <= skid_beat_r.eop;
        s2_side_r.tuser <= skid_beat_r.tuser;
      end
      if (s2_valid_r) begin
        s3_side_r <= s2_side_r;
        s3_keep_ok_r <= s2_keep_ok;
        s3_pc_part_r <= s2_pc_part;
      end
      if (s3_valid_r) begin
        s4_side_r <= s3_side_r;
        s4_keep_bad_r <= s3_keep_bad;
        s4_pc_r <= s3_pc;
        s4_beats_before_r <= s3_beats_before;
        beat_cnt_r <= sat_inc(s3_beats_before);
        keep_bad_r <= s3_keep_bad;
      end
      if (s4_valid_r) begin
        s5_side_r <= s4_side_r;
        s5_chk_r  <= s4_chk;
      end
    end
  end

  // Beat payload: data only, not reset
  always_ff @(posedge i_clk) begin
    if (skid_valid_r) begin
      s2_keep_r <= skid_beat_r.keep;
      s2_data_r <= skid_beat_r.data;
    end
    if (s2_valid_r) s3_data_r <= s2_data_r;
    if (s3_valid_r) s4_data_r <= s3_data_r;
    if (s4_valid_r) s5_data_r <= s4_data_r;
  end

  // ---------------------------------------------------------------------------
  // Cycle 5: SOP answer, cell write, charge
  // ---------------------------------------------------------------------------
  ing_frame_t frame_r;
  ing_frame_t frame_cur;  // attributes of the beat in stage 5
  cell_ptr_t  head_r;
  ccnt_t      wr_cnt_r;  // cells written for the frame in stage 5
  logic       trunc_r;  // frame ran out of pre-allocated cells
  logic       dt_cut_r;  // MIN-only frame reached SHARED: nothing more is stored
  logic       dt_hit;  // stage 6: the MIN-only frame's first SHARED cell
  logic       dt_before;
  ccnt_t      cells_before;
  logic       trunc_before;
  logic       want_cell;
  logic       pa_ok;
  logic       s5_wr;
  logic       s5_trunc;

  always_comb begin
    if (s5_side_r.sop) begin
      frame_cur.admit = i_adm_rsp_valid && i_adm_rsp.admit;
      frame_cur.queue = i_adm_rsp.queue;
      frame_cur.lossless = i_adm_rsp.lossless;
      frame_cur.mc = i_adm_rsp.mc;
      frame_cur.ecn = i_adm_rsp.ecn;
      frame_cur.headroom = i_adm_rsp.headroom;
      frame_cur.min_only = i_adm_rsp.min_only;
      frame_cur.src = s5_side_r.tuser.src;
      frame_cur.tc = s5_side_r.tuser.tc;
      frame_cur.bitmap = s5_side_r.tuser.bitmap;
    end else begin
      frame_cur = frame_r;
    end
    cells_before = s5_side_r.sop ? '0 : wr_cnt_r;
    trunc_before = !s5_side_r.sop && trunc_r;
    // A non-first beat in stage 5 belongs to the frame of the beat in stage 6, so a
    // SHARED answer for a MIN-only frame stops the very next cell.
    dt_before = !s5_side_r.sop && (dt_cut_r || dt_hit);
    // Storing stops at MAX_FRAME_CELLS; a giant runs on to its last beat unstored.
    want_cell = s5_valid_r && frame_cur.admit && !trunc_before && !dt_before &&
        (cells_before < ccnt_t'(MAX_FRAME_CELLS));
    // A non-last cell also needs the next cell for its link word.
    pa_ok = i_pa_head_valid && (s5_side_r.eop || i_pa_next_valid);
    s5_wr = want_cell && pa_ok;
    s5_trunc = trunc_before || (want_cell && !pa_ok);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_r  <= '0;
      head_r   <= '0;
      wr_cnt_r <= '0;
      trunc_r  <= 1'b0;
      dt_cut_r <= 1'b0;
    end else begin
      if (s5_valid_r) begin
        frame_r <= frame_cur;
        if (s5_wr && s5_side_r.sop) head_r <= i_pa_head;
        wr_cnt_r <= cells_before + ccnt_t'(s5_wr);
        trunc_r  <= s5_trunc;
      end
      // Kept across idle cycles; a first beat in stage 5 starts a new frame
      if (s5_valid_r && s5_side_r.sop) dt_cut_r <= 1'b0;
      else dt_cut_r <= dt_cut_r || dt_hit;
    end
  end

  assign o_wr_valid = s5_wr;
  assign o_wr.ptr = i_pa_head;
  assign o_wr.link = i_pa_next;  // a last cell's link names the next frame's head, never followed
  assign o_wr.data = s5_data_r;
  assign o_pa_pop = s5_wr;

  assign o_chg_valid = s5_wr;
  assign o_chg.queue = frame_cur.queue;
  assign o_chg.src = frame_cur.src;
  assign o_chg.tc = frame_cur.tc;
  assign o_chg.lossless = frame_cur.lossless;
  assign o_chg.mc = frame_cur.mc;
  assign o_chg.headroom = frame_cur.headroom;

  // ---------------------------------------------------------------------------
  // Cycle 6: bucket tally, EOP fate
  // ---------------------------------------------------------------------------
  logic     s6_valid_r;
  logic     s6_sop_r;
  logic     s6_eop_r;
  logic     s6_admit_r;
  logic     s6_charged_r;
  logic     s6_no_cell_r;
  logic     s6_dt_cut_r;
  ing_eop_t s6_chk_r;
  drop_e    s6_sop_reason_r;
  ccnt_t    s6_ncells_r;
  ccnt_t    cnt_a_r;  // MIN or HEADROOM cells of the frame in stage 6
  ccnt_t    cnt_a_frame;
  logic     bucket_a;
  logic     eop_now;
  drop_e    eop_reason;
  logic     eop_good;
  logic     eop_bad;
  logic     sop_drop;
  info_t    info;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s6_valid_r <= 1'b0;
      s6_sop_r <= 1'b0;
      s6_eop_r <= 1'b0;
      s6_admit_r <= 1'b0;
      s6_charged_r <= 1'b0;
      s6_no_cell_r <= 1'b0;
      s6_dt_cut_r <= 1'b0;
      s6_chk_r <= '0;
      s6_sop_reason_r <= DR_NONE;
      s6_ncells_r <= '0;
      cnt_a_r <= '0;
    end else begin
      s6_valid_r   <= s5_valid_r;
      s6_charged_r <= s5_wr;
      if (s5_valid_r) begin
        s6_sop_r <= s5_side_r.sop;
        s6_eop_r <= s5_side_r.eop;
        s6_admit_r <= frame_cur.admit;
        s6_no_cell_r <= s5_trunc;
        s6_dt_cut_r <= dt_before;
        s6_chk_r <= s5_chk_r;
        s6_sop_reason_r <= i_adm_rsp.reason;
        s6_ncells_r <= cells_before + ccnt_t'(s5_wr);
      end
      if (s6_valid_r) cnt_a_r <= cnt_a_frame;  // restarts at each first beat
    end
  end

  always_comb begin
    bucket_a = s6_charged_r && (i_chg_bucket == BKT_MIN || i_chg_bucket == BKT_HEADROOM);
    dt_hit = s6_charged_r && frame_r.min_only && (i_chg_bucket == BKT_SHARED);
    cnt_a_frame = (s6_sop_r ? '0 : cnt_a_r) + ccnt_t'(bucket_a);
    eop_now = s6_valid_r && s6_eop_r && s6_admit_r;
    // First reason that applies, in the order of the interface specification
    if (s6_chk_r.keep_bad) eop_reason = DR_BAD_SIDEBAND;
    else if (s6_dt_cut_r || dt_hit) eop_reason = DR_DT_LIMIT;
    else if (s6_no_cell_r) eop_reason = DR_NO_CELL;
    else if (frame_r.mc && !i_mc_job_room) eop_reason = DR_MC_FULL;
    else if (s6_chk_r.giant) eop_reason = DR_GIANT;
    else if (s6_chk_r.runt) eop_reason = DR_RUNT;
    else if (s6_chk_r.err) eop_reason = DR_ERROR;
    else eop_reason = DR_NONE;
    eop_good = eop_now && (eop_reason == DR_NONE);
    eop_bad  = eop_now && (eop_reason != DR_NONE);
    sop_drop = s6_valid_r && s6_sop_r && !s6_admit_r;
  end

  always_comb begin
    info.head = head_r;
    info.len = s6_chk_r.len;
    info.src = frame_r.src;
    info.tc = frame_r.tc;
    info.ecn = frame_r.ecn;
    info.lossless = frame_r.lossless;
    info.mc = frame_r.mc;
    info.cnt_a = frame_r.mc ? '0 : cnt_a_frame;
    info.pkt = '0;
  end

  assign o_enq_valid = eop_good && !frame_r.mc;
  assign o_enq.queue = frame_r.queue;
  assign o_enq.node  = node_t'(head_r);
  assign o_enq.info  = info;

  // A multicast job's info carries no tally (info_t.cnt_a is 0): none from the bucket
  always_comb begin
    o_mc_job.info = info;
    o_mc_job.info.cnt_a = '0;
  end
  assign o_mc_job_valid = eop_good && frame_r.mc;
  assign o_mc_job.bitmap = frame_r.bitmap;

  assign o_rel_valid = eop_bad;
  assign o_rel.kind = frame_r.mc ? REL_MC : REL_UC;
  assign o_rel.queue = frame_r.queue;
  assign o_rel.src = frame_r.src;
  assign o_rel.tc = frame_r.tc;
  assign o_rel.lossless = frame_r.lossless;
  assign o_rel.p_only = 1'b0;
  assign o_rel.ncells = cnt_t'(s6_ncells_r);
  assign o_rel.cnt_a = cnt_t'(cnt_a_frame);

  // ---------------------------------------------------------------------------
  // Rollback ring: [cells being freed][cells of the frame in progress]
  // ---------------------------------------------------------------------------
  cell_ptr_t ring_rdata;  // entry at free_rd_r, read a cycle ago
  // Pointers carry a wrap bit
  logic [RING_PTR_W-1:0] free_rd_r;  // oldest cell not yet freed
  logic [RING_PTR_W-1:0] prog_base_r;  // first cell of the frame in progress
  logic [RING_PTR_W-1:0] wr_ptr_r;
  logic [RING_PTR_W-1:0] ring_wr_addr;
  logic [RING_PTR_W-1:0] free_rd_nxt;
  logic [RING_PTR_W-1:0] prog_base_nxt;
  logic [RING_PTR_W-1:0] wr_ptr_nxt;
  logic [RING_PTR_W-1:0] free_level_nxt;
  logic [RING_PTR_W-1:0] held_nxt;
  logic free_accept;
  logic [RING_IDX_W-1:0] ring_rd_idx;  // free_rd_nxt: next cycle's free_rd_r
  logic [RING_IDX_W-1:0] free_rd_inc;
  logic ring_fwd_valid_r;  // the row read last cycle was written in that cycle
  cell_ptr_t ring_fwd_r;
  cnt_t held_r;

  always_comb begin
    // A good EOP drops its entries; a cell of the next frame written in the same
    // cycle takes the first of them.
    ring_wr_addr = eop_good ? prog_base_r : wr_ptr_r;
    wr_ptr_nxt = ring_wr_addr + RING_PTR_W'(s5_wr);
    prog_base_nxt = eop_bad ? wr_ptr_r : prog_base_r;
    // Frees start the cycle after a bad EOP, from registers only: the EOP fate waits on
    // this cycle's bucket and job room
    o_free_valid = (free_rd_r != prog_base_r);
    o_free_cell = ring_fwd_valid_r ? ring_fwd_r : ring_rdata;
    free_accept = o_free_valid && i_free_ready;
    free_rd_nxt = free_rd_r + RING_PTR_W'(free_accept);
    free_level_nxt = prog_base_nxt - free_rd_nxt;
    held_nxt = wr_ptr_nxt - free_rd_nxt;
  end

  // Only cells waiting to be freed count: the frame in progress must finish.
  assign ring_room = int'(free_level_nxt) <= RING_LIMIT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_rd_r <= '0;
      prog_base_r <= '0;
      wr_ptr_r <= '0;
      held_r <= '0;
    end else begin
      free_rd_r <= free_rd_nxt;
      prog_base_r <= prog_base_nxt;
      wr_ptr_r <= wr_ptr_nxt;
      held_r <= cnt_t'(held_nxt);
    end
  end

  // Ring entries on a two-port RAM, read every cycle at the next free pointer; the
  // increment is formed before the free handshake, which only selects. The RAM returns
  // the old word for a row written in the read's cycle, so that write is forwarded.
  assign free_rd_inc = free_rd_r[RING_IDX_W-1:0] + 1'b1;
  assign ring_rd_idx = free_accept ? free_rd_inc : free_rd_r[RING_IDX_W-1:0];

  stf_ram_tp #(
      .DEPTH        (RING_DEPTH),
      .WIDTH        ($bits(cell_ptr_t)),
      .FLOP_MAX_BITS(0)
  ) u_ring (
      .i_clk  (i_clk),
      .i_re   (1'b1),
      .i_raddr(ring_rd_idx),
      .o_rdata(ring_rdata),
      .i_we   (s5_wr),
      .i_waddr(ring_wr_addr[RING_IDX_W-1:0]),
      .i_wdata(i_pa_head)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_fwd_valid_r <= 1'b0;
    end else begin
      ring_fwd_valid_r <= s5_wr && (ring_wr_addr[RING_IDX_W-1:0] == ring_rd_idx);
    end
  end

  // Forwarded entry: data only, qualified by ring_fwd_valid_r
  always_ff @(posedge i_clk) begin
    ring_fwd_r <= i_pa_head;
  end

  assign o_held_cells = held_r;

  // ---------------------------------------------------------------------------
  // Pre-allocation hold and events
  // ---------------------------------------------------------------------------
  logic                      busy;
  logic                      hold_r;
  logic     [HOLD_CNT_W-1:0] hold_cnt_r;
  ing_evt_t                  evt_nxt;
  ing_evt_t                  evt_r;
  drop_e                     fate_sop_reason_r;
  drop_e                     fate_reason;

  assign busy = push || port_in_frame_r || skid_valid_r || s2_valid_r || s3_valid_r ||
      s4_valid_r || s5_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
      hold_cnt_r <= '0;
    end else begin
      hold_r <= busy || (hold_cnt_r != '0);
      if (busy) hold_cnt_r <= HOLD_CNT_W'(PA_HOLD_CYCLES);
      else if (hold_cnt_r != '0) hold_cnt_r <= hold_cnt_r - 1'b1;
    end
  end

  assign o_pa_hold = hold_r;

  // Statistics: one fate per frame at its last beat; a SOP drop keeps its reason to then
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fate_sop_reason_r <= DR_NONE;
    else if (sop_drop) fate_sop_reason_r <= s6_sop_reason_r;
  end

  always_comb begin
    fate_reason = s6_sop_r ? s6_sop_reason_r : fate_sop_reason_r;
    if (s6_admit_r) fate_reason = eop_reason;
    evt_nxt.fate.valid = s6_valid_r && s6_eop_r;
    evt_nxt.fate.drop = fate_reason != DR_NONE;
    evt_nxt.fate.reason = fate_reason;
    evt_nxt.fate.q_known = !frame_r.mc && !(fate_reason == DR_BAD_SIDEBAND && !s6_admit_r);
    evt_nxt.fate.queue = frame_r.queue;
    evt_nxt.fate.src = frame_r.src;
    evt_nxt.fate.ecn = frame_r.ecn && s6_admit_r;
    evt_nxt.fate.len = s6_chk_r.len_sat ? '1 : s6_chk_r.len;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) evt_r <= '0;
    else evt_r <= evt_nxt;
  end

  assign o_evt = evt_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Skid: the beat taken in a cycle is in stage 1 in the next, and in stage 2 after it
  a_skid_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |=> skid_valid_r);
  a_skid_moves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |=> s2_valid_r);
  a_tready_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_rst_n && i_init_done
  ) |-> !o_tready);

  // stf_adm answers exactly ADM_WAIT cycles after each request
  a_adm_rsp_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_adm_rsp_valid == (s5_valid_r && s5_side_r.sop));
  a_adm_req_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_adm_req_valid |-> ##ADM_WAIT i_adm_rsp_valid);
  a_sop_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_adm_rsp_valid && !i_adm_rsp.admit |-> i_adm_rsp.reason != DR_NONE);

  // Writes and charges
  a_wr_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_valid |-> i_pa_head_valid);
  a_wr_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_valid && !s5_side_r.eop |-> i_pa_next_valid);
  a_chg_per_wr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_chg_valid == o_wr_valid) && (o_pa_pop == o_wr_valid));
  a_min_only_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s5_valid_r && !s5_side_r.sop && dt_cut_r |-> !o_wr_valid);
  a_frame_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(wr_cnt_r) <= MAX_FRAME_CELLS);

  // Fates: one per admitted frame at EOP, one drop reason per dropped frame
  a_one_fate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) eop_now |-> $onehot(
      {o_enq_valid, o_mc_job_valid, o_rel_valid}
  ));
  a_fate_at_eop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_enq_valid || o_mc_job_valid || o_rel_valid |-> eop_now);
  // Statistics: the fate of a frame is its EOP outcome, or its SOP drop reason
  a_fate_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    eop_good |-> evt_nxt.fate.valid && !evt_nxt.fate.drop);
  a_fate_eop_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    eop_bad |-> evt_nxt.fate.valid && evt_nxt.fate.drop && evt_nxt.fate.reason == eop_reason);
  a_fate_sop_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s6_valid_r && s6_eop_r && !s6_admit_r |-> evt_nxt.fate.drop);
  a_fate_sop_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sop_drop |-> s6_sop_reason_r != DR_NONE);
  a_good_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) eop_good |-> s6_ncells_r == frame_cells(
      s6_chk_r.len
  ));
  a_frame_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    eop_now |-> RING_PTR_W'(s6_ncells_r) == RING_PTR_W'(wr_ptr_r - prog_base_r));

  // Rollback ring and frees
  a_ring_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s5_wr |-> int'(RING_PTR_W'(ring_wr_addr - free_rd_r)) < RING_DEPTH);
  a_ring_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(RING_PTR_W'(prog_base_r - free_rd_r)) <= int'(RING_PTR_W'(wr_ptr_r - free_rd_r)));
  // The ring RAM with its forward reads as a flop array written by the same writes
  cell_ptr_t ring_shadow_r[RING_DEPTH];
  always_ff @(posedge i_clk) begin
    if (s5_wr) ring_shadow_r[ring_wr_addr[RING_IDX_W-1:0]] <= i_pa_head;
  end
  a_ring_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_free_valid |-> o_free_cell == ring_shadow_r[free_rd_r[RING_IDX_W-1:0]]);
  a_free_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_free_valid && !i_free_ready |=> o_free_valid && $stable(
      o_free_cell
  ));
  a_held_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(o_held_cells) <= RING_DEPTH);
`endif

endmodule
