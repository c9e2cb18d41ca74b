// Cell buffer crossbar: write stage, per-pipe read queues, the bank schedule, the
// pipe-to-bank write and bank-to-pipe read data paths and the returns. Drives the link
// RAM of a bank in stf_lnk and its data bank (stf_buf_bank) from registers, the cycle
// after the schedule.

module stf_buf_xbar
  import stf_pkg::*;
(
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    // Cell writes, one per ingress pipe; the two never share a bank
    input  logic      [NUM_PIPES-1:0]                           i_wr_valid,
    input  cell_wr_t  [NUM_PIPES-1:0]                           i_wr,
    // Cell reads, one per egress pipe; never refused (caller keeps RQ_PER_PIPE)
    input  logic      [NUM_PIPES-1:0]                           i_rd_valid,
    input  cell_rd_t  [NUM_PIPES-1:0]                           i_rd,
    output logic      [NUM_PIPES-1:0]                           o_rsp_valid,
    output cell_rsp_t [NUM_PIPES-1:0]                           o_rsp,
    output logic      [NUM_PIPES-1:0][NUM_BANKS-1:0][RQC_W-1:0] o_rq_used,
    output logic      [NUM_BANKS-1:0]                           o_rq_busy,
    // Link-only reads of the reclaim walker
    input  logic      [          1:0]                           i_lr_valid,
    input  link_rd_t  [          1:0]                           i_lr,
    output logic      [          1:0]                           o_lr_ready,
    output logic      [          1:0]                           o_lr_rsp_valid,
    output link_rsp_t [          1:0]                           o_lr_rsp,
    // Data banks (stf_buf_bank)
    output logic      [NUM_BANKS-1:0]                           o_bk_en,
    output logic      [NUM_BANKS-1:0]                           o_bk_we,
    output logic      [NUM_BANKS-1:0][    ROW_W-1:0]            o_bk_row,
    output logic      [NUM_BANKS-1:0][   DATA_W-1:0]            o_bk_wdata,
    input  logic      [NUM_BANKS-1:0][   DATA_W-1:0]            i_bk_rdata,
    // Link RAM banks in stf_lnk
    output logic      [NUM_BANKS-1:0]                           o_lk_en,
    output logic      [NUM_BANKS-1:0]                           o_lk_we,
    output logic      [NUM_BANKS-1:0][    ROW_W-1:0]            o_lk_row,
    output cell_ptr_t [NUM_BANKS-1:0]                           o_lk_wdata,
    input  cell_ptr_t [NUM_BANKS-1:0]                           i_lk_rdata,
    input  logic      [NUM_BANKS-1:0]                           i_lk_uncorr
);

  // Read queue of a pipe: RQ_PER_PIPE slots per bank, entry e = bank * RQ_PER_PIPE + slot.
  // An age matrix over all of a pipe's entries gives the oldest eligible one in one
  // AND-OR level; within a bank it is always the bank's oldest, so no FIFO pointers.
  localparam int RQ_SLOTS = NUM_BANKS * RQ_PER_PIPE;
  localparam int RQ_IDX_W = $clog2(RQ_SLOTS);
  localparam int NUM_LR = 2;

  typedef logic [RQ_SLOTS-1:0] rq_vec_t;
  typedef logic [NUM_BANKS-1:0] bank_vec_t;

  // ---------------------------------------------------------------------------
  // Write stage: a write owns its bank (link RAM) the cycle after i_wr_valid, and the
  // data RAM a cycle later, so that the schedule starts from flops
  // ---------------------------------------------------------------------------
  bank_vec_t [NUM_PIPES-1:0] wr_hit_r;  // one-hot bank of each pipe's staged write
  cell_wr_t [NUM_PIPES-1:0] wr_r;

  // ---------------------------------------------------------------------------
  // Read queues
  // ---------------------------------------------------------------------------
  rq_vec_t [NUM_PIPES-1:0] rq_valid_r;
  rq_vec_t [NUM_PIPES-1:0] rq_valid_nxt;
  cell_rd_t [NUM_PIPES-1:0][RQ_SLOTS-1:0] rq_entry_r;
  rq_vec_t [NUM_PIPES-1:0][RQ_SLOTS-1:0] rq_older_r;  // [i][j]: entry i older than j
  rq_vec_t [NUM_PIPES-1:0] rq_alloc;
  logic [NUM_PIPES-1:0][NUM_BANKS-1:0][RQC_W-1:0] rq_used_r;
  bank_vec_t rq_busy_r;

  // Bank schedule
  bank_vec_t wr_bank;  // bank written this cycle
  rq_vec_t [NUM_PIPES-1:0] pick_alone;  // oldest, banks not written
  rq_vec_t [NUM_PIPES-1:0] pick_second;  // also avoiding the other's pick
  bank_vec_t [NUM_PIPES-1:0] alone_bank;
  rq_vec_t [NUM_PIPES-1:0] iss_sel;  // entry issued this cycle
  bank_vec_t [NUM_PIPES-1:0] iss_bank;
  logic [NUM_PIPES-1:0] iss_valid;
  cell_rd_t [NUM_PIPES-1:0] iss_rd;
  logic prio_r;  // pipe that picks first
  logic pick_conflict;
  bank_vec_t bank_busy;
  logic [NUM_LR-1:0] lr_take;
  bank_vec_t [NUM_LR-1:0] lr_bank;

  // Link-only read lanes: a two-entry skid each, so that o_lr_ready and every link RAM
  // op come from flops. The head is the older request.
  logic [NUM_LR-1:0] lr_accept;
  logic [NUM_LR-1:0] lr_head_valid_r;
  link_rd_t [NUM_LR-1:0] lr_head_r;
  logic [NUM_LR-1:0] lr_skid_valid_r;
  link_rd_t [NUM_LR-1:0] lr_skid_r;
  bank_vec_t rd_data_bank;  // banks whose data RAM is read this cycle
  logic [NUM_BANKS-1:0][ROW_W-1:0] bank_row;

  // Bank op: the schedule's op of each bank one cycle later, from flops, so that the
  // link and data RAMs see registers; all of a bank's ops move by the same cycle, so
  // their order holds. The link op shares the row and write enable.
  bank_vec_t lk_en;
  cell_ptr_t [NUM_BANKS-1:0] lk_wdata;
  bank_vec_t lk_en_r;
  cell_ptr_t [NUM_BANKS-1:0] lk_wdata_r;
  bank_vec_t bk_en_r;
  bank_vec_t bk_we_r;
  logic [NUM_BANKS-1:0][ROW_W-1:0] bk_row_r;
  bank_vec_t [NUM_PIPES-1:0] bk_wsel_r;  // pipe whose write data goes to the bank
  logic [NUM_PIPES-1:0][DATA_W-1:0] wr_data_r;  // staged write data, one cycle on

  // Return pipelines: stage k holds ops issued k + 1 cycles ago
  logic [LINK_RD_LAT-1:0][NUM_PIPES-1:0] rsp_pipe_valid_r;
  cell_rd_t [LINK_RD_LAT-1:0][NUM_PIPES-1:0] rsp_pipe_r;
  bank_vec_t [LINK_RD_LAT-1:0][NUM_PIPES-1:0] rd_bank_r;  // one-hot bank of each read
  logic [NUM_PIPES-1:0][DATA_W-1:0] rd_data;
  logic [LINK_RD_LAT-1:0][NUM_LR-1:0] lr_pipe_valid_r;
  link_rd_t [LINK_RD_LAT-1:0][NUM_LR-1:0] lr_pipe_r;
  logic [NUM_PIPES-1:0] rsp_valid_r;
  cell_rsp_t [NUM_PIPES-1:0] rsp_r;
  logic [NUM_LR-1:0] lr_rsp_valid_r;
  link_rsp_t [NUM_LR-1:0] lr_rsp_r;

  // Oldest eligible entry: no other eligible entry is older
  function automatic rq_vec_t oldest(input rq_vec_t elig, input rq_vec_t [RQ_SLOTS-1:0] older);
    rq_vec_t sel;
    for (int i = 0; i < RQ_SLOTS; i++) begin
      sel[i] = elig[i];
      for (int j = 0; j < RQ_SLOTS; j++) begin
        if (j != i && elig[j] && older[j][i]) sel[i] = 1'b0;
      end
    end
    return sel;
  endfunction

  function automatic rq_vec_t bank_to_slots(input bank_vec_t banks);
    rq_vec_t slots;
    for (int b = 0; b < NUM_BANKS; b++) begin
      slots[b*RQ_PER_PIPE+:RQ_PER_PIPE] = {RQ_PER_PIPE{banks[b]}};
    end
    return slots;
  endfunction

  function automatic bank_vec_t slots_to_bank(input rq_vec_t slots);
    bank_vec_t banks;
    for (int b = 0; b < NUM_BANKS; b++) begin
      banks[b] = |slots[b*RQ_PER_PIPE+:RQ_PER_PIPE];
    end
    return banks;
  endfunction

  function automatic bank_vec_t bank_onehot(input logic [BANK_W-1:0] bank);
    bank_vec_t banks;
    banks = '0;
    banks[bank] = 1'b1;
    return banks;
  endfunction

  // ---------------------------------------------------------------------------
  // Write stage
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_hit_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PIPES; p++) begin
        wr_hit_r[p] <= i_wr_valid[p] ? bank_onehot(i_wr[p].ptr.bank) : '0;
      end
    end
  end

  // Payload without an enable: used only under wr_hit_r
  always_ff @(posedge i_clk) begin
    wr_r <= i_wr;
  end

  // ---------------------------------------------------------------------------
  // Enqueue: first free slot of the target bank at the start of the cycle
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      logic found;
      rq_alloc[p] = '0;
      found = 1'b0;
      for (int s = 0; s < RQ_PER_PIPE; s++) begin
        logic [RQ_IDX_W-1:0] e;
        e = RQ_IDX_W'(int'(i_rd[p].ptr.bank) * RQ_PER_PIPE + s);
        if (i_rd_valid[p] && !found && !rq_valid_r[p][e]) begin
          rq_alloc[p][e] = 1'b1;
          found = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bank schedule. Staged writes first; then each pipe issues its oldest read among
  // the banks not written. Both pipes pick in parallel and a shared bank goes to
  // prio_r, whose loser takes its second choice; priority passes to the loser, so a
  // read waits at most one conflict.
  // ---------------------------------------------------------------------------
  assign wr_bank = wr_hit_r[0] | wr_hit_r[1];

  always_comb begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      pick_alone[p] = oldest(rq_valid_r[p] & ~bank_to_slots(wr_bank), rq_older_r[p]);
      alone_bank[p] = slots_to_bank(pick_alone[p]);
    end
    for (int p = 0; p < NUM_PIPES; p++) begin
      pick_second[p] =
          oldest(rq_valid_r[p] & ~bank_to_slots(wr_bank | alone_bank[1-p]), rq_older_r[p]);
    end
    pick_conflict = |(alone_bank[0] & alone_bank[1]);
    for (int p = 0; p < NUM_PIPES; p++) begin
      iss_sel[p] = (prio_r == 1'(p)) ? pick_alone[p] : pick_second[p];
      iss_bank[p] = slots_to_bank(iss_sel[p]);
      iss_valid[p] = |iss_sel[p];
      iss_rd[p] = '0;
      for (int e = 0; e < RQ_SLOTS; e++) begin
        if (iss_sel[p][e]) iss_rd[p] = iss_rd[p] | rq_entry_r[p][e];
      end
    end
  end

  // Link-only reads take what is left; lane 0 first
  always_comb begin
    bank_busy = wr_bank;
    for (int p = 0; p < NUM_PIPES; p++) bank_busy = bank_busy | iss_bank[p];
    for (int k = 0; k < NUM_LR; k++) begin
      lr_take[k] = lr_head_valid_r[k] && !bank_busy[lr_head_r[k].ptr.bank];
      lr_bank[k] = lr_take[k] ? bank_onehot(lr_head_r[k].ptr.bank) : '0;
      bank_busy  = bank_busy | lr_bank[k];
    end
  end

  // A request is accepted while the skid is empty; the head moves on when taken
  assign o_lr_ready = ~lr_skid_valid_r;
  assign lr_accept  = i_lr_valid & ~lr_skid_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lr_head_valid_r <= '0;
      lr_skid_valid_r <= '0;
    end else begin
      for (int k = 0; k < NUM_LR; k++) begin
        if (!lr_head_valid_r[k] || lr_take[k]) begin
          lr_head_valid_r[k] <= lr_skid_valid_r[k] || lr_accept[k];
          lr_skid_valid_r[k] <= 1'b0;
        end else if (lr_accept[k]) begin
          lr_skid_valid_r[k] <= 1'b1;
        end
      end
    end
  end

  // Payload without an enable: used only under its valid
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NUM_LR; k++) begin
      if (!lr_head_valid_r[k] || lr_take[k]) begin
        lr_head_r[k] <= lr_skid_valid_r[k] ? lr_skid_r[k] : i_lr[k];
      end
      if (lr_accept[k]) lr_skid_r[k] <= i_lr[k];
    end
  end

  // Per-bank operation of the link and data RAMs, registered. The sources of a bank are
  // one-hot (a_one_op_per_bank), so row and link are AND-OR selects; a read's row comes
  // from the bank's own queue slots only.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic rd_any;
      logic rd_drain;
      logic [ROW_W-1:0] row;
      cell_ptr_t link;
      rd_any = 1'b0;
      rd_drain = 1'b0;
      row = '0;
      link = '0;
      for (int p = 0; p < NUM_PIPES; p++) begin
        row  = row | (wr_r[p].ptr.row & {ROW_W{wr_hit_r[p][b]}});
        link = link | (wr_r[p].link & {CELL_W{wr_hit_r[p][b]}});
        for (int s = 0; s < RQ_PER_PIPE; s++) begin
          if (iss_sel[p][b*RQ_PER_PIPE+s]) begin
            rd_any   = 1'b1;
            rd_drain = rd_drain | rq_entry_r[p][b*RQ_PER_PIPE+s].drain;
            row      = row | rq_entry_r[p][b*RQ_PER_PIPE+s].ptr.row;
          end
        end
      end
      for (int k = 0; k < NUM_LR; k++) begin
        row = row | (lr_head_r[k].ptr.row & {ROW_W{lr_bank[k][b]}});
      end
      rd_data_bank[b] = rd_any && !rd_drain;  // drain reads leave the data RAM idle
      bank_row[b] = row;
      lk_en[b] = wr_bank[b] || rd_any || (lr_bank[0][b] || lr_bank[1][b]);
      lk_wdata[b] = link;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lk_en_r   <= '0;
      bk_en_r   <= '0;
      bk_we_r   <= '0;
      bk_wsel_r <= '0;
    end else begin
      lk_en_r   <= lk_en;
      bk_en_r   <= wr_bank | rd_data_bank;
      bk_we_r   <= wr_bank;
      bk_wsel_r <= wr_hit_r;
    end
  end

  always_ff @(posedge i_clk) begin
    bk_row_r   <= bank_row;
    lk_wdata_r <= lk_wdata;
    for (int p = 0; p < NUM_PIPES; p++) wr_data_r[p] <= wr_r[p].data;
  end

  assign o_lk_en    = lk_en_r;
  assign o_lk_we    = bk_we_r;
  assign o_lk_row   = bk_row_r;
  assign o_lk_wdata = lk_wdata_r;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic [DATA_W-1:0] wdata;
      wdata = '0;
      for (int p = 0; p < NUM_PIPES; p++) begin
        wdata = wdata | (wr_data_r[p] & {DATA_W{bk_wsel_r[p][b]}});
      end
      o_bk_wdata[b] = wdata;
    end
  end

  assign o_bk_en  = bk_en_r;
  assign o_bk_we  = bk_we_r;
  assign o_bk_row = bk_row_r;

  // ---------------------------------------------------------------------------
  // Read-queue state
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      rq_valid_nxt[p] = (rq_valid_r[p] & ~iss_sel[p]) | rq_alloc[p];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rq_valid_r <= '0;
      rq_older_r <= '0;
      rq_used_r <= '0;
      rq_busy_r <= '0;
      prio_r <= 1'b0;
    end else begin
      rq_valid_r <= rq_valid_nxt;
      for (int p = 0; p < NUM_PIPES; p++) begin
        for (int e = 0; e < RQ_SLOTS; e++) begin
          if (rq_alloc[p][e]) begin
            // The new entry is younger than every other
            for (int j = 0; j < RQ_SLOTS; j++) begin
              rq_older_r[p][e][j] <= 1'b0;
              if (j != e) rq_older_r[p][j][e] <= 1'b1;
            end
          end
        end
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        logic busy;
        busy = 1'b0;
        for (int p = 0; p < NUM_PIPES; p++) begin
          logic [RQC_W-1:0] used;
          used = '0;
          for (int s = 0; s < RQ_PER_PIPE; s++) begin
            used = used + RQC_W'(rq_valid_nxt[p][b*RQ_PER_PIPE+s]);
          end
          rq_used_r[p][b] <= used;
          busy = busy | (used != '0);
        end
        rq_busy_r[b] <= busy;
      end
      if (pick_conflict) prio_r <= ~prio_r;
    end
  end

  // Entry payload: written only on allocation
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      for (int e = 0; e < RQ_SLOTS; e++) begin
        if (rq_alloc[p][e]) rq_entry_r[p][e] <= i_rd[p];
      end
    end
  end

  assign o_rq_used = rq_used_r;
  assign o_rq_busy = rq_busy_r;

  // ---------------------------------------------------------------------------
  // Returns: the data bank's output and the corrected link, both LINK_RD_LAT after the
  // schedule (bank op + 1), registered out together. The data flops have no enable: the
  // data is used only with its valid, and not for drain reads.
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_pipe_valid_r <= '0;
      lr_pipe_valid_r <= '0;
      rsp_valid_r <= '0;
      lr_rsp_valid_r <= '0;
    end else begin
      rsp_pipe_valid_r[0] <= iss_valid;
      lr_pipe_valid_r[0]  <= lr_take;
      for (int k = 1; k < LINK_RD_LAT; k++) begin
        rsp_pipe_valid_r[k] <= rsp_pipe_valid_r[k-1];
        lr_pipe_valid_r[k]  <= lr_pipe_valid_r[k-1];
      end
      rsp_valid_r <= rsp_pipe_valid_r[LINK_RD_LAT-1];
      lr_rsp_valid_r <= lr_pipe_valid_r[LINK_RD_LAT-1];
    end
  end

  always_ff @(posedge i_clk) begin
    rsp_pipe_r[0] <= iss_rd;
    lr_pipe_r[0]  <= lr_head_r;
    rd_bank_r[0]  <= iss_bank;
    for (int k = 1; k < LINK_RD_LAT; k++) begin
      rsp_pipe_r[k] <= rsp_pipe_r[k-1];
      lr_pipe_r[k]  <= lr_pipe_r[k-1];
      rd_bank_r[k]  <= rd_bank_r[k-1];
    end
  end

  // Bank-to-pipe crossbar on the one-hot bank of each read
  always_comb begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      rd_data[p] = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        rd_data[p] = rd_data[p] | (i_bk_rdata[b] & {DATA_W{rd_bank_r[LINK_RD_LAT-1][p][b]}});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      cell_rd_t rd_done;
      rd_done = rsp_pipe_r[LINK_RD_LAT-1][p];
      if (rsp_pipe_valid_r[LINK_RD_LAT-1][p]) begin
        rsp_r[p].tag <= rd_done.tag;
        rsp_r[p].drain <= rd_done.drain;
        rsp_r[p].wd <= rd_done.wd;
        rsp_r[p].ptr <= rd_done.ptr;
        rsp_r[p].link <= i_lk_rdata[rd_done.ptr.bank];
        rsp_r[p].link_err <= i_lk_uncorr[rd_done.ptr.bank];
      end
      rsp_r[p].data <= rd_data[p];
    end
    for (int k = 0; k < NUM_LR; k++) begin
      link_rd_t lr_done;
      lr_done = lr_pipe_r[LINK_RD_LAT-1][k];
      if (lr_pipe_valid_r[LINK_RD_LAT-1][k]) begin
        lr_rsp_r[k].ctx <= lr_done.ctx;
        lr_rsp_r[k].ptr <= lr_done.ptr;
        lr_rsp_r[k].link <= i_lk_rdata[lr_done.ptr.bank];
        lr_rsp_r[k].link_err <= i_lk_uncorr[lr_done.ptr.bank];
      end
    end
  end

  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp = rsp_r;
  assign o_lr_rsp_valid = lr_rsp_valid_r;
  assign o_lr_rsp = lr_rsp_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if (NUM_PIPES != 2) begin : g_pipes_check
    $error("stf_buf_xbar: the pick arbitration is written for two pipes");
  end
  if (LINK_RD_LAT != 2) begin : g_lat_check
    $error("stf_buf_xbar: the data and link banks, a cycle after the schedule, meet at 2");
  end

`ifndef SYNTHESIS
  a_wr_banks_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_valid[0] && i_wr_valid[1] |-> i_wr[0].ptr.bank != i_wr[1].ptr.bank);

  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_pipe_sva
    a_rq_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid[p] |-> int'(rq_used_r[p][i_rd[p].ptr.bank]) < RQ_PER_PIPE);
    a_rq_alloc :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid[p] |-> $onehot(
        rq_alloc[p]
    ));
    a_one_issue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(iss_sel[p]));
    a_issue_queued :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (iss_sel[p] & ~rq_valid_r[p]) == '0);
    a_issue_not_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (iss_bank[p] & wr_bank) == '0);
    // A queued read issues if its bank is neither written nor taken by the other pipe
    a_issue_progress :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (rq_valid_r[p] & ~bank_to_slots(
        wr_bank | iss_bank[1-p]
    )) != '0 |-> iss_valid[p]);
    a_rsp_latency :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ##(LINK_RD_LAT + 1) o_rsp_valid[p] == $past(
        iss_valid[p], LINK_RD_LAT + 1
    ));
    a_wr_hit_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(wr_hit_r[p]));
    // A staged write lands a cycle late: no read of its cell may issue meanwhile
    for (genvar q = 0; q < NUM_PIPES; q++) begin : g_wr_sva
      a_rd_not_staged :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        iss_valid[p] && i_wr_valid[q] |-> iss_rd[p].ptr != i_wr[q].ptr);
    end
    for (genvar e = 0; e < RQ_SLOTS; e++) begin : g_entry_sva
      a_entry_bank :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rq_valid_r[p][e] |-> int'(rq_entry_r[p][e].ptr.bank) == e / RQ_PER_PIPE);
    end
  end

  a_pipes_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (iss_bank[0] & iss_bank[1]) == '0);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_sva
    a_one_op_per_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {
          wr_hit_r[0][b],
          wr_hit_r[1][b],
          iss_bank[0][b],
          iss_bank[1][b],
          lr_bank[0][b],
          lr_bank[1][b]
        }
    ));
  end

  for (genvar k = 0; k < NUM_LR; k++) begin : g_lr_sva
    a_lr_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lr_valid[k] && !o_lr_ready[k] |=> i_lr_valid[k] && $stable(
        i_lr[k]
    ));
    a_lr_latency :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ##(LINK_RD_LAT + 1) o_lr_rsp_valid[k] == $past(
        lr_take[k], LINK_RD_LAT + 1
    ));
    a_lr_skid_behind_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lr_skid_valid_r[k] |-> lr_head_valid_r[k]);
    for (genvar q = 0; q < NUM_PIPES; q++) begin : g_wr_sva
      a_lr_not_staged :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        lr_take[k] && i_wr_valid[q] |-> lr_head_r[k].ptr != i_wr[q].ptr);
      // The link is read after its acceptance: no write of the cell may land meanwhile
      a_lr_waiting_not_written :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (lr_head_valid_r[k] && i_wr_valid[q] |-> lr_head_r[k].ptr != i_wr[q].ptr) and
        (lr_skid_valid_r[k] && i_wr_valid[q] |-> lr_skid_r[k].ptr != i_wr[q].ptr));
    end
  end
`endif

endmodule
