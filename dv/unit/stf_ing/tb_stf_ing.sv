// Unit test of stf_ing (pipe 0): the per-frame tallies of the enqueue and rollback records
// (info_t.cnt_a, release_t.ncells/cnt_a: MIN cells of a lossy frame, HEADROOM cells of a
// lossless one) against buckets this testbench answers in the place of stf_adm.

module tb_stf_ing;
  import stf_pkg::*;

  localparam int FRAMES = 400;
  localparam int MAX_BEATS = 24;
  localparam int MAX_TOTAL_BEATS = FRAMES * MAX_BEATS;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = !clk;

  cfg_t                     cfg;
  logic                     init_done;
  logic                     tvalid;
  logic                     tready;
  logic      [DATA_W-1:0]   tdata;
  logic      [KEEP_W-1:0]   tkeep;
  logic                     tlast;
  ig_tuser_t                tuser;
  logic                     adm_req_valid;
  adm_req_t                 adm_req;
  logic                     adm_rsp_valid;
  adm_rsp_t                 adm_rsp;
  logic                     chg_valid;
  charge_t                  chg;
  bucket_e                  chg_bucket;
  logic                     rel_valid;
  release_t                 rel;
  logic                     pa_head_valid;
  cell_ptr_t                pa_head;
  logic                     pa_next_valid;
  cell_ptr_t                pa_next;
  logic                     pa_pop;
  logic                     pa_hold;
  logic                     wr_valid;
  cell_wr_t                 wr;
  logic                     free_valid;
  cell_ptr_t                free_cell;
  logic                     enq_valid;
  qentry_t                  enq;
  logic                     mc_job_valid;
  mc_job_t                  mc_job;
  cnt_t                     held_cells;
  ing_evt_t                 evt;

  stf_ing #(
      .PIPE(0)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_init_done    (init_done),
      .i_tvalid       (tvalid),
      .o_tready       (tready),
      .i_tdata        (tdata),
      .i_tkeep        (tkeep),
      .i_tlast        (tlast),
      .i_tuser        (tuser),
      .o_adm_req_valid(adm_req_valid),
      .o_adm_req      (adm_req),
      .i_adm_rsp_valid(adm_rsp_valid),
      .i_adm_rsp      (adm_rsp),
      .o_chg_valid    (chg_valid),
      .o_chg          (chg),
      .i_chg_bucket   (chg_bucket),
      .o_rel_valid    (rel_valid),
      .o_rel          (rel),
      .i_pa_head_valid(pa_head_valid),
      .i_pa_head      (pa_head),
      .i_pa_next_valid(pa_next_valid),
      .i_pa_next      (pa_next),
      .o_pa_pop       (pa_pop),
      .o_pa_hold      (pa_hold),
      .o_wr_valid     (wr_valid),
      .o_wr           (wr),
      .o_free_valid   (free_valid),
      .o_free_cell    (free_cell),
      .i_free_ready   (1'b1),
      .o_enq_valid    (enq_valid),
      .o_enq          (enq),
      .i_qm_near_full (1'b0),
      .o_mc_job_valid (mc_job_valid),
      .o_mc_job       (mc_job),
      .i_mc_job_room  (1'b1),
      .o_held_cells   (held_cells),
      .o_evt          (evt)
  );

  // ---------------------------------------------------------------------------
  // Frames: shape, the SOP answer and the buckets this testbench gives them
  // ---------------------------------------------------------------------------
  typedef struct {
    int beats;
    int last_bytes;
    bit err;
    int gap;  // idle cycles before the first beat
    bit admit;
    int queue;
    bit lossless;
    bit headroom;
    int min_cells;  // lossy: cells answered MIN before the rest go to SHARED
  } frame_t;

  frame_t frames[FRAMES];
  int beat_frame[MAX_TOTAL_BEATS+1];  // one past the end: the driver's idle index
  int beat_pos[MAX_TOTAL_BEATS+1];
  int total_beats;

  // Cells the frame charges to MIN (lossy) or HEADROOM (lossless): the stf_pkg meaning
  // of cnt_a, from the buckets of the specification's table ("Buckets")
  function automatic int expected_cnt_a(input frame_t f);
    if (f.lossless) return f.headroom ? f.beats : 0;
    return (f.min_cells < f.beats) ? f.min_cells : f.beats;
  endfunction

  function automatic int frame_len(input frame_t f);
    return CELL_BYTES * (f.beats - 1) + f.last_bytes;
  endfunction

  // ---------------------------------------------------------------------------
  // Port driver
  // ---------------------------------------------------------------------------
  int beat_idx;
  int gap_left;
  bit running;

  always_comb begin
    int f;
    int pos;
    f = beat_frame[beat_idx];
    pos = beat_pos[beat_idx];
    tvalid = running && (beat_idx < total_beats) && (gap_left == 0);
    tlast = (pos == frames[f].beats - 1);
    tkeep = tlast ? {KEEP_W{1'b1}} >> (KEEP_W - frames[f].last_bytes) : {KEEP_W{1'b1}};
    tdata = {(DATA_W / 32) {32'(f * 256 + pos)}};
    tuser = '0;
    tuser.src = port_t'(f % PORTS_PER_PIPE);
    tuser.tc = tc_t'(f % NUM_TC);
    tuser.err = tlast && frames[f].err;
  end

  always @(posedge clk) begin
    if (!rst_n || !running) begin
      beat_idx <= 0;
      gap_left <= frames[0].gap;
    end else if (gap_left != 0) begin
      gap_left <= gap_left - 1;
    end else if (tvalid && tready) begin
      beat_idx <= beat_idx + 1;
      if (tlast && beat_idx + 1 < total_beats) gap_left <= frames[beat_frame[beat_idx+1]].gap;
    end
  end

  // ---------------------------------------------------------------------------
  // stf_adm stand-in: the SOP answer ADM_WAIT cycles after the request, buckets a cycle
  // after each charge
  // ---------------------------------------------------------------------------
  logic [ADM_WAIT-1:0] rsp_pipe;
  int rsp_fid[ADM_WAIT];
  int req_count;
  int chg_fid_r;  // frame of the beats now in stage 5
  int chg_cells_r;  // its cells charged so far
  int chg_fid;
  int chg_cells;

  assign adm_rsp_valid = rsp_pipe[ADM_WAIT-1];
  always_comb begin
    frame_t f;
    f = frames[rsp_fid[ADM_WAIT-1]];
    adm_rsp = '0;
    adm_rsp.admit = f.admit;
    adm_rsp.reason = f.admit ? DR_NONE : DR_WRED;
    adm_rsp.queue = queue_t'(f.queue);
    adm_rsp.lossless = f.lossless;
    adm_rsp.headroom = f.lossless && f.headroom;
    chg_fid = adm_rsp_valid ? rsp_fid[ADM_WAIT-1] : chg_fid_r;
    chg_cells = adm_rsp_valid ? 0 : chg_cells_r;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_pipe <= '0;
      req_count <= 0;
      chg_fid_r <= 0;
      chg_cells_r <= 0;
      chg_bucket <= BKT_MIN;
    end else begin
      rsp_pipe <= {rsp_pipe[ADM_WAIT-2:0], adm_req_valid};
      rsp_fid[0] <= req_count;
      for (int k = 1; k < ADM_WAIT; k++) rsp_fid[k] <= rsp_fid[k-1];
      if (adm_req_valid) req_count <= req_count + 1;
      chg_fid_r <= chg_fid;
      chg_cells_r <= chg_cells + int'(chg_valid);
      if (chg_valid) begin
        if (chg.lossless) chg_bucket <= chg.headroom ? BKT_HEADROOM : BKT_LOSSLESS;
        else if (chg_cells < frames[chg_fid].min_cells) chg_bucket <= BKT_MIN;
        else chg_bucket <= BKT_SHARED;
      end
    end
  end

  // Pre-allocation FIFO: always two entries, consecutive cells
  int pa_count;
  assign pa_head_valid = 1'b1;
  assign pa_next_valid = 1'b1;
  assign pa_head = cell_ptr_t'(pa_count % NUM_CELLS);
  assign pa_next = cell_ptr_t'((pa_count + 1) % NUM_CELLS);
  always @(posedge clk) begin
    if (!rst_n) pa_count <= 0;
    else if (pa_pop) pa_count <= pa_count + 1;
  end

  // ---------------------------------------------------------------------------
  // Checks: each admitted frame, in order, is enqueued (good) or released (error)
  // ---------------------------------------------------------------------------
  int fate_fid;
  int fails;
  int n_enq[2][2];  // [lossless][headroom]
  int n_rel[2][2];

  task automatic fail(input string what);
    fails++;
    if (fails <= 20) $display("%0t: FAIL %s", $time, what);
  endtask

  always @(posedge clk) begin
    if (rst_n && (enq_valid || rel_valid || mc_job_valid)) begin
      int fid;
      frame_t f;
      fid = fate_fid;
      while (fid < FRAMES && !frames[fid].admit) fid++;
      if (fid >= FRAMES) begin
        fail("fate with no admitted frame left");
      end else begin
        f = frames[fid];
        if (mc_job_valid) fail($sformatf("frame %0d: multicast job for a unicast frame", fid));
        if (f.err && !rel_valid) fail($sformatf("frame %0d: errored frame not rolled back", fid));
        if (!f.err && !enq_valid) fail($sformatf("frame %0d: good frame not enqueued", fid));
        if (enq_valid) begin
          n_enq[f.lossless][f.headroom]++;
          if (int'(enq.queue) != f.queue) fail($sformatf("frame %0d: enqueue queue", fid));
          if (int'(enq.info.len) != frame_len(f)) fail($sformatf("frame %0d: info.len", fid));
          if (enq.info.lossless != f.lossless) fail($sformatf("frame %0d: info.lossless", fid));
          if (int'(enq.info.cnt_a) != expected_cnt_a(f)) begin
            fail($sformatf("frame %0d (%s%s, %0d cells): info.cnt_a %0d, expected %0d", fid,
                           f.lossless ? "lossless" : "lossy", f.headroom ? " HEADROOM" : "",
                           f.beats, enq.info.cnt_a, expected_cnt_a(f)));
          end
        end
        if (rel_valid) begin
          n_rel[f.lossless][f.headroom]++;
          if (rel.kind != REL_UC) fail($sformatf("frame %0d: release kind", fid));
          if (int'(rel.queue) != f.queue) fail($sformatf("frame %0d: release queue", fid));
          if (rel.lossless != f.lossless) fail($sformatf("frame %0d: release lossless", fid));
          if (int'(rel.ncells) != f.beats) begin
            fail($sformatf("frame %0d: release ncells %0d, expected %0d", fid, rel.ncells,
                           f.beats));
          end
          if (int'(rel.cnt_a) != expected_cnt_a(f)) begin
            fail($sformatf("frame %0d (%s%s, %0d cells): release cnt_a %0d, expected %0d", fid,
                           f.lossless ? "lossless" : "lossy", f.headroom ? " HEADROOM" : "",
                           f.beats, rel.cnt_a, expected_cnt_a(f)));
          end
        end
      end
      fate_fid <= fid + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    int n;
    int admitted;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_stf_ing: seed %0d, %0d frames", seed, FRAMES);
    n = 0;
    for (int f = 0; f < FRAMES; f++) begin
      frames[f].beats = 1 + $urandom_range(MAX_BEATS - 1);
      frames[f].last_bytes = $urandom_range(1, KEEP_W);
      if (frames[f].beats == 1 && frames[f].last_bytes < MIN_FRAME_BYTES) begin
        frames[f].last_bytes = MIN_FRAME_BYTES;
      end
      frames[f].err = ($urandom_range(2) == 0);
      frames[f].gap = ($urandom_range(1) == 0) ? 0 : $urandom_range(1, 12);
      frames[f].admit = ($urandom_range(9) != 0);
      frames[f].queue = $urandom_range(PORTS_PER_PIPE * QUEUES_PER_PORT - 1);
      frames[f].lossless = ($urandom_range(1) == 0);
      frames[f].headroom = frames[f].lossless && ($urandom_range(1) == 0);
      frames[f].min_cells = $urandom_range(MAX_BEATS);
      for (int b = 0; b < frames[f].beats; b++) begin
        beat_frame[n] = f;
        beat_pos[n] = b;
        n++;
      end
    end
    total_beats = n;
    cfg = '0;
    cfg.ig_en = '1;
    fate_fid = 0;
    fails = 0;
    n_enq = '{default: 0};
    n_rel = '{default: 0};
    running = 1'b0;
    init_done = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    init_done <= 1'b1;
    running <= 1'b1;
    n = 0;
    while (beat_idx < total_beats && n < 20 * total_beats) begin
      @(posedge clk);
      n++;
    end
    repeat (100) @(posedge clk);

    admitted = 0;
    for (int f = 0; f < FRAMES; f++) admitted += int'(frames[f].admit);
    if (beat_idx < total_beats) fail("port did not take every beat");
    if (fate_fid < FRAMES && admitted > 0) begin
      for (int f = fate_fid; f < FRAMES; f++) begin
        if (frames[f].admit) fail($sformatf("frame %0d: admitted but no fate", f));
      end
    end
    if (held_cells != '0) fail($sformatf("%0d cells still held", held_cells));
    // Every kind of frame and fate must have been seen, or the checks did not run
    for (int l = 0; l < 2; l++) begin
      for (int h = 0; h <= l; h++) begin
        if (n_enq[l][h] == 0 || n_rel[l][h] == 0) begin
          fail($sformatf("no %s%s frame both enqueued and rolled back",
                         (l != 0) ? "lossless" : "lossy", (h != 0) ? " HEADROOM" : ""));
        end
      end
    end
    $display("tb_stf_ing: enqueued lossy %0d, lossless %0d, HEADROOM %0d; rolled back %0d, %0d, %0d",
             n_enq[0][0], n_enq[1][0], n_enq[1][1], n_rel[0][0], n_rel[1][0], n_rel[1][1]);
    if (fails == 0) $display("TEST PASS tb_stf_ing");
    else $display("TEST FAIL tb_stf_ing: %0d failures", fails);
    $finish;
  end

endmodule
