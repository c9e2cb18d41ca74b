// Statistics counter bank of one event lane: FIELDS 64-bit counters per row in a two-port
// RAM, one read-modify-write a cycle with forwarding of same-row updates, and a mirror RAM
// written alongside whose read port serves register reads. Rows clear after reset.

module stf_csr_ctr
  import stf_pkg::*;
#(
    parameter  int ROWS   = 128,
    parameter  int FIELDS = 4,
    parameter  int INC_W  = LEN_W,
    localparam int IDX_W  = (ROWS > 1) ? $clog2(ROWS) : 1,
    localparam int WORD_W = FIELDS * STAT_W
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    output logic                          o_clear_done,
    // Event: add i_evt_inc[f] to field f of row i_evt_row
    input  logic                          i_evt_valid,
    input  logic [ IDX_W-1:0]             i_evt_row,
    input  logic [FIELDS-1:0][ INC_W-1:0] i_evt_inc,
    // Register read: the row as written up to this cycle, the next cycle
    input  logic                          i_rd_valid,
    input  logic [ IDX_W-1:0]             i_rd_row,
    output logic [FIELDS-1:0][STAT_W-1:0] o_rd_data
);

  typedef logic [FIELDS-1:0][STAT_W-1:0] word_t;
  typedef logic [FIELDS-1:0][INC_W-1:0] inc_t;

  // Stages: S0 event in, main RAM read; S1 read data, forwarding; S2 add, write both RAMs
  logic              clear_done_r;
  logic  [IDX_W-1:0] clear_row_r;
  logic              s1_valid_r;
  logic  [IDX_W-1:0] s1_row_r;
  inc_t              s1_inc_r;
  logic              s2_valid_r;
  logic  [IDX_W-1:0] s2_row_r;
  inc_t              s2_inc_r;
  word_t             s2_base_r;
  word_t             s2_sum;
  logic              last_valid_r;  // the write of the previous cycle
  logic  [IDX_W-1:0] last_row_r;
  word_t             last_word_r;
  word_t             main_rdata;
  word_t             s1_base;
  logic              ram_we;
  logic  [IDX_W-1:0] ram_waddr;
  word_t             ram_wdata;

  stf_ram_tp #(
      .DEPTH(ROWS),
      .WIDTH(WORD_W)
  ) u_main (
      .i_clk  (i_clk),
      .i_re   (i_evt_valid),
      .i_raddr(i_evt_row),
      .o_rdata(main_rdata),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata)
  );

  stf_ram_tp #(
      .DEPTH(ROWS),
      .WIDTH(WORD_W)
  ) u_mirror (
      .i_clk  (i_clk),
      .i_re   (i_rd_valid),
      .i_raddr(i_rd_row),
      .o_rdata(o_rd_data),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata)
  );

  // S1: the RAM word misses the writes of the two cycles before; take the newest of them
  always_comb begin
    s1_base = main_rdata;
    if (last_valid_r && last_row_r == s1_row_r) s1_base = last_word_r;
    if (s2_valid_r && s2_row_r == s1_row_r) s1_base = s2_sum;
  end

  // S2: a narrow increment into each 64-bit field
  always_comb begin
    for (int f = 0; f < FIELDS; f++) s2_sum[f] = s2_base_r[f] + STAT_W'(s2_inc_r[f]);
  end

  assign ram_we = !clear_done_r || s2_valid_r;
  assign ram_waddr = clear_done_r ? s2_row_r : clear_row_r;
  assign ram_wdata = clear_done_r ? s2_sum : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_done_r <= 1'b0;
      clear_row_r  <= '0;
      s1_valid_r   <= 1'b0;
      s2_valid_r   <= 1'b0;
      last_valid_r <= 1'b0;
    end else begin
      if (!clear_done_r) begin
        clear_row_r  <= clear_row_r + 1'b1;
        clear_done_r <= (int'(clear_row_r) == ROWS - 1);
      end
      s1_valid_r   <= i_evt_valid;
      s2_valid_r   <= s1_valid_r;
      last_valid_r <= s2_valid_r;
    end
  end

  // Datapath: qualified by the valid bits
  always_ff @(posedge i_clk) begin
    s1_row_r <= i_evt_row;
    s1_inc_r <= i_evt_inc;
    s2_row_r <= s1_row_r;
    s2_inc_r <= s1_inc_r;
    s2_base_r <= s1_base;
    last_row_r <= s2_row_r;
    last_word_r <= s2_sum;
  end

  assign o_clear_done = clear_done_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Events wait for the clear (the block holds o_init_done low until then)
  a_no_event_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_evt_valid |-> clear_done_r);
  // Lane event never dropped: each event is written two cycles later, to its row
  a_event_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_evt_valid |-> ##2 ram_we && ram_waddr == $past(
      i_evt_row, 2
  ));

  // RMW hazard: a reference copy of the counters, updated in event order, must equal
  // every word written (forwarding from the two writes in flight)
  word_t ref_mem  [ROWS];
  word_t ref_s1_r;
  word_t ref_s2_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < ROWS; r++) ref_mem[r] <= '0;
    end else if (i_evt_valid) begin
      for (int f = 0; f < FIELDS; f++) begin
        ref_mem[i_evt_row][f] <= ref_mem[i_evt_row][f] + STAT_W'(i_evt_inc[f]);
        ref_s1_r[f] <= ref_mem[i_evt_row][f] + STAT_W'(i_evt_inc[f]);
      end
    end
    ref_s2_r <= ref_s1_r;
  end
  a_rmw_hazard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r |-> s2_sum == ref_s2_r);
`endif

endmodule
