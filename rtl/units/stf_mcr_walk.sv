// Reclaim walker of stf_mcr: RECLAIM_CTX contexts, each following one released packet's
// cell chain with one link-only read in flight; frees on two lanes, leaks reported.

module stf_mcr_walk
  import stf_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    // New walk: packet table entry, one cycle after o_ready was used
    output logic            o_ready,
    input  logic            i_start_valid,
    input  mc_pkt_t         i_start,
    // Link-only reads to stf_buf
    output logic      [1:0] o_lr_valid,
    output link_rd_t  [1:0] o_lr,
    input  logic      [1:0] i_lr_ready,
    input  logic      [1:0] i_lr_rsp_valid,
    input  link_rsp_t [1:0] i_lr_rsp,
    // Frees to stf_fcm
    output logic      [1:0] o_free_valid,
    output cell_ptr_t [1:0] o_free_cell,
    input  logic      [1:0] i_free_ready,
    // Rest of a chain after a bad link word: never freed (accounting already released)
    output logic            o_leak_valid,
    output cnt_t            o_leak_cells,
    // Cells no longer held: frees accepted, and the leak reported this cycle
    output cnt_t            o_held_dec
);

  localparam int NCTX = RECLAIM_CTX;
  localparam int IDLE_W = $clog2(NCTX + 1);
  localparam int HALF = NCTX / 2;  // contexts per lane
  localparam int HALF_W = CTX_W - 1;

  // Context state
  logic [NCTX-1:0] busy_r;
  logic [NCTX-1:0] need_lr_r;  // link of cur still to be requested
  logic [NCTX-1:0] in_flight_r;  // link read in a lane or at stf_buf
  logic [NCTX-1:0] fr_pend_r;  // fr_ptr to free (its link has been read)
  logic [NCTX-1:0] last_pend_r;  // cur is the last cell: free it, then done
  logic [NCTX-1:0] leak_pend_r;  // report the leaked rest of the chain
  cell_ptr_t cur_r[NCTX];
  cell_ptr_t fr_ptr_r[NCTX];
  ccnt_t left_r[NCTX];  // cells from cur to the end

  // Lanes
  logic [1:0] lr_valid_r;
  link_rd_t [1:0] lr_r;
  logic [1:0] fr_valid_r;
  cell_ptr_t [1:0] fr_cell_r;
  logic leak_valid_r;
  cnt_t leak_cells_r;

  logic [NCTX-1:0] lr_req;
  logic [NCTX-1:0] fr_req;
  logic [NCTX-1:0] lr_gnt;
  logic [NCTX-1:0] fr_gnt;
  logic [1:0] lr_any;
  logic [1:0] fr_any;
  logic [1:0] lr_open;  // lane can take a new read this cycle
  logic [1:0] fr_open;
  logic [1:0] lr_load;
  ctx_t [1:0] lr_load_ctx;
  logic [1:0] fr_load;
  ctx_t [1:0] fr_load_ctx;
  logic [1:0] lr_fire;
  logic [1:0] fr_fire;
  ctx_t leak_idx;
  logic leak_any;
  logic [IDLE_W-1:0] idle_n;
  ctx_t start_ctx;

  // Requests: a context asks for its next link read only once its last free is placed
  always_comb begin
    for (int i = 0; i < NCTX; i++) begin
      lr_req[i] = need_lr_r[i] && !fr_pend_r[i];
      fr_req[i] = fr_pend_r[i] || last_pend_r[i];
    end
  end

  // Lane l serves the contexts of index parity l: two short arbiters side by side
  for (genvar l = 0; l < 2; l++) begin : g_lane_arb
    logic [  HALF-1:0] lr_req_half;
    logic [  HALF-1:0] fr_req_half;
    logic [  HALF-1:0] lr_gnt_half;
    logic [  HALF-1:0] fr_gnt_half;
    logic [HALF_W-1:0] lr_idx_half;
    logic [HALF_W-1:0] fr_idx_half;

    always_comb begin
      for (int j = 0; j < HALF; j++) begin
        lr_req_half[j] = lr_req[2*j+l];
        fr_req_half[j] = fr_req[2*j+l];
      end
    end

    stf_rr_arb #(
        .N(HALF)
    ) u_lr_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (lr_req_half),
        .i_advance  (lr_load[l]),
        .o_gnt      (lr_gnt_half),
        .o_gnt_idx  (lr_idx_half),
        .o_gnt_valid(lr_any[l])
    );

    stf_rr_arb #(
        .N(HALF)
    ) u_fr_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (fr_req_half),
        .i_advance  (fr_load[l]),
        .o_gnt      (fr_gnt_half),
        .o_gnt_idx  (fr_idx_half),
        .o_gnt_valid(fr_any[l])
    );

    always_comb begin
      for (int j = 0; j < HALF; j++) begin
        lr_gnt[2*j+l] = lr_gnt_half[j];
        fr_gnt[2*j+l] = fr_gnt_half[j];
      end
    end

    assign lr_load_ctx[l] = {lr_idx_half, 1'(l)};
    assign fr_load_ctx[l] = {fr_idx_half, 1'(l)};
  end

  // A lane is open when empty or handing its request over this cycle
  assign lr_fire = lr_valid_r & i_lr_ready;
  assign fr_fire = fr_valid_r & i_free_ready;
  assign lr_open = ~lr_valid_r | lr_fire;
  assign fr_open = ~fr_valid_r | fr_fire;

  assign lr_load = lr_open & lr_any;
  assign fr_load = fr_open & fr_any;

  // One leak report a cycle, lowest context first
  always_comb begin
    leak_idx = '0;
    leak_any = 1'b0;
    for (int i = 0; i < NCTX; i++) begin
      if (!leak_any && leak_pend_r[i]) begin
        leak_any = 1'b1;
        leak_idx = ctx_t'(i);
      end
    end
  end

  // Lowest idle context takes the next walk
  always_comb begin
    idle_n = '0;
    start_ctx = '0;
    for (int i = NCTX - 1; i >= 0; i--) begin
      if (!busy_r[i]) begin
        idle_n = idle_n + 1'b1;
        start_ctx = ctx_t'(i);
      end
    end
  end

  // Two idle: one may be taken by a start already in flight
  assign o_ready = (int'(idle_n) >= 2);

  // Context updates
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      need_lr_r <= '0;
      in_flight_r <= '0;
      fr_pend_r <= '0;
      last_pend_r <= '0;
      leak_pend_r <= '0;
    end else begin
      for (int i = 0; i < NCTX; i++) begin
        logic busy;
        logic need_lr;
        logic in_flight;
        logic fr_pend;
        logic last_pend;
        logic leak_pend;
        busy = busy_r[i];
        need_lr = need_lr_r[i];
        in_flight = in_flight_r[i];
        fr_pend = fr_pend_r[i];
        last_pend = last_pend_r[i];
        leak_pend = leak_pend_r[i];
        for (int l = 0; l < 2; l++) begin
          if (lr_load[l] && (lr_load_ctx[l] == ctx_t'(i))) begin
            need_lr   = 1'b0;
            in_flight = 1'b1;
          end
          if (fr_load[l] && (fr_load_ctx[l] == ctx_t'(i))) begin
            if (fr_pend_r[i]) fr_pend = 1'b0;
            else last_pend = 1'b0;
          end
          if (i_lr_rsp_valid[l] && (i_lr_rsp[l].ctx == ctx_t'(i))) begin
            // stf_buf may read the link some cycles after accepting the request:
            // the cell is freed only once its link has returned
            fr_pend   = 1'b1;
            in_flight = 1'b0;
            if (i_lr_rsp[l].link_err) begin
              leak_pend = 1'b1;  // the rest of the chain is lost
            end else begin
              need_lr   = (left_r[i] > ccnt_t'(2));
              last_pend = (left_r[i] == ccnt_t'(2));
            end
          end
        end
        if (leak_any && (leak_idx == ctx_t'(i))) leak_pend = 1'b0;
        if (i_start_valid && (start_ctx == ctx_t'(i))) begin
          busy = 1'b1;
          need_lr = (i_start.cells > ccnt_t'(1));
          last_pend = (i_start.cells == ccnt_t'(1));
        end else if (busy && !need_lr && !in_flight && !fr_pend && !last_pend && !leak_pend) begin
          busy = 1'b0;
        end
        busy_r[i] <= busy;
        need_lr_r[i] <= need_lr;
        in_flight_r[i] <= in_flight;
        fr_pend_r[i] <= fr_pend;
        last_pend_r[i] <= last_pend;
        leak_pend_r[i] <= leak_pend;
      end
    end
  end

  // Context data: not control state
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NCTX; i++) begin
      for (int l = 0; l < 2; l++) begin
        if (i_lr_rsp_valid[l] && (i_lr_rsp[l].ctx == ctx_t'(i))) begin
          fr_ptr_r[i] <= cur_r[i];
          cur_r[i] <= i_lr_rsp[l].link;
          // After an error, left is the number of cells leaked
          left_r[i] <= left_r[i] - 1'b1;
        end
      end
      if (i_start_valid && (start_ctx == ctx_t'(i))) begin
        cur_r[i]  <= i_start.head;
        left_r[i] <= i_start.cells;
      end
    end
  end

  // Lane registers: a request is held until accepted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lr_valid_r   <= '0;
      fr_valid_r   <= '0;
      leak_valid_r <= 1'b0;
      leak_cells_r <= '0;
    end else begin
      for (int l = 0; l < 2; l++) begin
        if (lr_open[l]) lr_valid_r[l] <= lr_load[l];
        if (fr_open[l]) fr_valid_r[l] <= fr_load[l];
      end
      leak_valid_r <= leak_any;
      leak_cells_r <= leak_any ? cnt_t'(left_r[leak_idx]) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < 2; l++) begin
      if (lr_load[l]) begin
        lr_r[l].ptr <= cur_r[lr_load_ctx[l]];
        lr_r[l].ctx <= lr_load_ctx[l];
      end
      if (fr_load[l]) begin
        fr_cell_r[l] <= fr_pend_r[fr_load_ctx[l]] ? fr_ptr_r[fr_load_ctx[l]] :
                                                    cur_r[fr_load_ctx[l]];
      end
    end
  end

  assign o_lr_valid = lr_valid_r;
  assign o_lr = lr_r;
  assign o_free_valid = fr_valid_r;
  assign o_free_cell = fr_cell_r;

  assign o_leak_valid = leak_valid_r;
  assign o_leak_cells = leak_cells_r;
  assign o_held_dec = cnt_t'(fr_fire[0]) + cnt_t'(fr_fire[1]) + leak_cells_r;

`ifndef SYNTHESIS
  for (genvar l = 0; l < 2; l++) begin : g_lane_chk
    a_lr_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lr_valid[l] && !i_lr_ready[l] |=> o_lr_valid[l] && $stable(
        o_lr[l]
    ));
    a_free_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_free_valid[l] && !i_free_ready[l] |=> o_free_valid[l] && $stable(
        o_free_cell[l]
    ));
    a_rsp_in_flight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lr_rsp_valid[l] |-> in_flight_r[i_lr_rsp[l].ctx] && busy_r[i_lr_rsp[l].ctx]);
    // The context's one free register is empty when its link returns
    a_rsp_free_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lr_rsp_valid[l] |-> !fr_pend_r[i_lr_rsp[l].ctx]);
  end
  a_grants_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((lr_gnt & ~lr_req) == '0) && ((fr_gnt & ~fr_req) == '0));
  a_one_lr_per_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(lr_valid_r[0] && lr_valid_r[1] && (lr_r[0].ctx == lr_r[1].ctx)));
  a_lr_only_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (lr_req & in_flight_r) == '0);
  a_rsp_two_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_lr_rsp_valid[0] && i_lr_rsp_valid[1] && (i_lr_rsp[0].ctx == i_lr_rsp[1].ctx)));
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start_valid |-> !busy_r[start_ctx] && (i_start.cells != '0));
  // A leak is the unread rest of a chain: at least the cell after the bad link
  a_leak_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_leak_valid |-> (o_leak_cells != '0) && (o_leak_cells < cnt_t'(MAX_FRAME_CELLS)));
  a_leak_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_leak_valid |-> (o_leak_cells == '0));
`endif

endmodule
