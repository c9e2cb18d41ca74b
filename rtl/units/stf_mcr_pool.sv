// Pool of free indices for stf_mcr: a never-used counter (FRESH), a return buffer, a
// pop buffer and a single-port RAM stack of four-index words for the overflow.

module stf_mcr_pool #(
    parameter int ENTRIES = 1024,
    parameter bit FRESH = 1'b1,  // starts full: indices 0..ENTRIES-1 minted on demand
    parameter int PUSH_N = 2,
    parameter int POP_N = 2,
    parameter int AVAIL_N = POP_N,  // o_avail[l]: more than l indices ready
    localparam int ID_W = $clog2(ENTRIES)
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic [ PUSH_N-1:0]           i_push_valid,
    input  logic [ PUSH_N-1:0][ID_W-1:0] i_push_id,
    output logic [AVAIL_N-1:0]           o_avail,
    output logic [  POP_N-1:0][ID_W-1:0] o_id,
    input  logic [  POP_N-1:0]           i_pop          // in lane order: pop[1] needs pop[0]
);

  localparam int WORD_N = 4;  // indices per RAM word: one RAM op moves four
  localparam int WORDS = ENTRIES / WORD_N;
  localparam int SP_W = $clog2(WORDS + 1);
  localparam int ADDR_W = $clog2(WORDS);
  localparam int Q_DEPTH = 8;
  localparam int QPTR_W = $clog2(Q_DEPTH);
  localparam int P_DEPTH = (PUSH_N + WORD_N + 1 <= 8) ? 8 : 16;
  localparam int PPTR_W = $clog2(P_DEPTH);
  localparam int BCNT_W = PPTR_W + 1;
  localparam int MOVE_N = 2;  // return buffer or never-used counter into the pop buffer
  localparam int SPILL_MARK = P_DEPTH - PUSH_N - 1;
  localparam int FILL_MARK = Q_DEPTH - WORD_N - MOVE_N;
  localparam int FRESH_W = ID_W + 1;

  typedef enum logic [1:0] {
    SRC_NONE,
    SRC_FILL,
    SRC_RET,
    SRC_FRESH
  } qsrc_e;

  // Return buffer (P) and pop buffer (Q), circular
  logic  [       ID_W-1:0]             p_mem_r                                          [P_DEPTH];
  logic  [     PPTR_W-1:0]             p_rd_r;
  logic  [     PPTR_W-1:0]             p_wr_r;
  logic  [     BCNT_W-1:0]             p_cnt_r;
  logic  [       ID_W-1:0]             q_mem_r                                          [Q_DEPTH];
  logic  [     QPTR_W-1:0]             q_rd_r;
  logic  [     QPTR_W-1:0]             q_wr_r;
  logic  [     BCNT_W-1:0]             q_cnt_r;
  logic  [       SP_W-1:0]             sp_r;  // words in the RAM stack
  logic                                fill_pend_r;  // RAM read data arrives this cycle
  logic  [    FRESH_W-1:0]             fresh_r;  // indices minted so far

  logic                                spill;
  logic                                fill;
  qsrc_e                               q_src;
  logic  [     BCNT_W-1:0]             q_in_n;
  logic  [     WORD_N-1:0][  ID_W-1:0] q_in;
  logic  [     BCNT_W-1:0]             q_room;
  logic  [     BCNT_W-1:0]             move_n;
  logic  [     BCNT_W-1:0]             pop_n;
  logic  [     BCNT_W-1:0]             push_n;
  logic  [     PUSH_N-1:0][BCNT_W-1:0] push_off;
  logic  [     BCNT_W-1:0]             p_out_n;
  logic  [WORD_N*ID_W-1:0]             ram_wdata;
  logic  [WORD_N*ID_W-1:0]             ram_rdata;
  logic  [     ADDR_W-1:0]             ram_addr;
  logic  [    FRESH_W-1:0]             fresh_left;
  logic                                fresh_two;

  // Lane offsets of the pushes, packed in lane order
  always_comb begin
    push_n = '0;
    for (int l = 0; l < PUSH_N; l++) begin
      push_off[l] = push_n;
      push_n = push_n + BCNT_W'(i_push_valid[l]);
    end
  end

  always_comb begin
    pop_n = '0;
    for (int l = 0; l < POP_N; l++) pop_n = pop_n + BCNT_W'(i_pop[l]);
  end

  // One RAM op a cycle: a spill keeps the return buffer from overflowing and wins
  assign spill = (int'(p_cnt_r) >= SPILL_MARK);
  assign fill = !spill && !fill_pend_r && (sp_r != '0) && (int'(q_cnt_r) <= FILL_MARK);
  assign q_room = BCNT_W'(Q_DEPTH) - q_cnt_r;
  assign fresh_left = FRESH_W'(ENTRIES) - fresh_r;
  // Never-used indices fill in while fewer than MOVE_N came back, so the pop buffer
  // keeps up with two pops a cycle
  assign fresh_two = FRESH && (fresh_left >= FRESH_W'(MOVE_N));

  always_comb begin
    q_src  = SRC_NONE;
    move_n = '0;
    if (fill_pend_r) begin
      q_src = SRC_FILL;
    end else if (!spill && (p_cnt_r != '0) && (!fresh_two || (p_cnt_r >= BCNT_W'(MOVE_N)))) begin
      q_src  = SRC_RET;
      move_n = (p_cnt_r < BCNT_W'(MOVE_N)) ? p_cnt_r : BCNT_W'(MOVE_N);
    end else if (FRESH && (fresh_left != '0)) begin
      q_src  = SRC_FRESH;
      move_n = (fresh_left < FRESH_W'(MOVE_N)) ? BCNT_W'(fresh_left) : BCNT_W'(MOVE_N);
    end
    if (move_n > q_room) move_n = q_room;
  end

  always_comb begin
    q_in   = ram_rdata;
    q_in_n = '0;
    unique case (q_src)
      SRC_FILL: q_in_n = BCNT_W'(WORD_N);
      SRC_RET: begin
        q_in_n = move_n;
        for (int j = 0; j < WORD_N; j++) q_in[j] = p_mem_r[PPTR_W'(p_rd_r+PPTR_W'(j))];
      end
      SRC_FRESH: begin
        q_in_n = move_n;
        for (int j = 0; j < WORD_N; j++) q_in[j] = ID_W'(fresh_r + FRESH_W'(j));
      end
      default:  ;
    endcase
  end

  assign p_out_n = spill ? BCNT_W'(WORD_N) : ((q_src == SRC_RET) ? move_n : '0);

  always_comb begin
    for (int j = 0; j < WORD_N; j++) begin
      ram_wdata[j*ID_W+:ID_W] = p_mem_r[PPTR_W'(p_rd_r+PPTR_W'(j))];
    end
  end

  assign ram_addr = ADDR_W'(spill ? sp_r : sp_r - 1'b1);

  stf_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH(WORD_N * ID_W)
  ) u_stack (
      .i_clk  (i_clk),
      .i_en   (spill || fill),
      .i_we   (spill),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_rd_r <= '0;
      p_wr_r <= '0;
      p_cnt_r <= '0;
      q_rd_r <= '0;
      q_wr_r <= '0;
      q_cnt_r <= '0;
      sp_r <= '0;
      fill_pend_r <= 1'b0;
      fresh_r <= '0;
    end else begin
      p_wr_r  <= p_wr_r + PPTR_W'(push_n);
      p_rd_r  <= p_rd_r + PPTR_W'(p_out_n);
      p_cnt_r <= p_cnt_r + push_n - p_out_n;
      q_wr_r  <= q_wr_r + QPTR_W'(q_in_n);
      q_rd_r  <= q_rd_r + QPTR_W'(pop_n);
      q_cnt_r <= q_cnt_r + q_in_n - pop_n;
      if (spill) sp_r <= sp_r + 1'b1;
      else if (fill) sp_r <= sp_r - 1'b1;
      fill_pend_r <= fill;
      if (q_src == SRC_FRESH) fresh_r <= fresh_r + FRESH_W'(move_n);
    end
  end

  // Buffer storage: data only
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < PUSH_N; l++) begin
      if (i_push_valid[l]) p_mem_r[PPTR_W'(p_wr_r+PPTR_W'(push_off[l]))] <= i_push_id[l];
    end
    for (int j = 0; j < WORD_N; j++) begin
      if (BCNT_W'(j) < q_in_n) q_mem_r[QPTR_W'(q_wr_r+QPTR_W'(j))] <= q_in[j];
    end
  end

  always_comb begin
    for (int l = 0; l < AVAIL_N; l++) o_avail[l] = (q_cnt_r > BCNT_W'(l));
    for (int l = 0; l < POP_N; l++) o_id[l] = q_mem_r[QPTR_W'(q_rd_r+QPTR_W'(l))];
  end

`ifndef SYNTHESIS
  // Shadow of which indices sit in the pool, to catch double frees and bad pops
  logic [ENTRIES-1:0] in_pool_r;
  logic               dup_push;
  logic               bad_pop;

  always_comb begin
    dup_push = 1'b0;
    bad_pop  = 1'b0;
    for (int l = 0; l < PUSH_N; l++) begin
      if (i_push_valid[l] && in_pool_r[i_push_id[l]]) dup_push = 1'b1;
      if (FRESH && i_push_valid[l] && (FRESH_W'(i_push_id[l]) >= fresh_r)) dup_push = 1'b1;
      for (int m = 0; m < l; m++) begin
        if (i_push_valid[l] && i_push_valid[m] && (i_push_id[l] == i_push_id[m])) begin
          dup_push = 1'b1;
        end
      end
    end
    for (int l = 0; l < POP_N; l++) begin
      if (i_pop[l] && o_avail[l] && !in_pool_r[o_id[l]]) bad_pop = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_pool_r <= '0;
    end else begin
      if (q_src == SRC_FRESH) begin
        for (int j = 0; j < MOVE_N; j++) begin
          if (BCNT_W'(j) < move_n) in_pool_r[ID_W'(fresh_r+FRESH_W'(j))] <= 1'b1;
        end
      end
      for (int l = 0; l < POP_N; l++) begin
        if (i_pop[l]) in_pool_r[o_id[l]] <= 1'b0;
      end
      for (int l = 0; l < PUSH_N; l++) begin
        if (i_push_valid[l]) in_pool_r[i_push_id[l]] <= 1'b1;
      end
    end
  end

  a_no_double_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !dup_push)
  else
    $error(
        "pool %m: push %p valid %b fresh %0d inpool %b",
        i_push_id,
        i_push_valid,
        fresh_r,
        in_pool_r[i_push_id[0]]
    );
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_pop);
  a_pop_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_n <= q_cnt_r);
  a_pop_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    POP_N < 2 || !i_pop[POP_N-1] || i_pop[0]);
  a_ret_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(p_cnt_r) <= P_DEPTH - 2);
  a_pop_buf_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(q_cnt_r) <= Q_DEPTH);
  a_stack_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(spill && (int'(sp_r) >= WORDS)));
  a_fill_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_pend_r |-> (int'(q_cnt_r) <= Q_DEPTH - WORD_N));
`endif

endmodule
