// Statistics counter lane: FIELDS 64-bit counters per row in a two-port RAM, one
// read-modify-write a cycle with forwarding of same-row updates. A register access takes
// the lane's slot as an operation; the event that meets it waits in a one-entry skid.
// Fields past ADDERS are alternates (an event adds to field a or to a + ADDERS, never both)
// and share adder a.

module stf_csr_ctr
  import stf_pkg::*;
#(
    parameter int ROWS = 128,
    parameter int FIELDS = 4,
    parameter int ADDERS = FIELDS,
    parameter int INC_W = LEN_W,
    parameter bit SKID = 1'b1,  // 0: the caller never drives an event with an operation
    localparam int IDX_W = (ROWS > 1) ? $clog2(ROWS) : 1,
    localparam int WORD_W = FIELDS * STAT_W
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    output logic                          o_clear_done,
    // Event: add i_evt_inc[a] to field a of row i_evt_row, or to field a + ADDERS if
    // i_evt_alt (where that field exists)
    input  logic                          i_evt_valid,
    input  logic [ IDX_W-1:0]             i_evt_row,
    input  logic [ADDERS-1:0][ INC_W-1:0] i_evt_inc,
    input  logic                          i_evt_alt,
    // Operation (register read or write): takes the slot when o_op_ready. Fields in
    // i_op_force are set to i_op_force_val (held to the next cycle), the others get
    // i_op_inc added. The row as updated by the operation is on o_op_word two cycles later.
    output logic                          o_op_ready,
    input  logic                          i_op_valid,
    input  logic [ IDX_W-1:0]             i_op_row,
    input  logic [ADDERS-1:0][ INC_W-1:0] i_op_inc,
    input  logic [FIELDS-1:0]             i_op_force,
    input  logic [STAT_W-1:0]             i_op_force_val,
    output logic [FIELDS-1:0][STAT_W-1:0] o_op_word
);

  typedef logic [FIELDS-1:0][STAT_W-1:0] word_t;
  typedef logic [ADDERS-1:0][INC_W-1:0] inc_t;

  // Stages: S0 slot (operation, else skid, else event), RAM read; S1 read data, forwarding
  // of the write of the cycle before, add or force, RAM write; S2 the word registered
  logic                           clear_done_r;
  logic  [ IDX_W-1:0]             clear_row_r;
  logic                           skid_valid_r;
  logic  [ IDX_W-1:0]             skid_row_r;
  inc_t                           skid_inc_r;
  logic                           skid_alt_r;
  logic                           s0_valid;
  logic                           s0_alt;
  logic  [ IDX_W-1:0]             s0_row;
  inc_t                           s0_inc;
  logic  [FIELDS-1:0]             s0_force;
  logic                           s1_valid_r;
  logic  [ IDX_W-1:0]             s1_row_r;
  inc_t                           s1_inc_r;
  logic  [FIELDS-1:0]             s1_force_r;
  logic                           s1_alt_r;
  word_t                          s1_base;
  logic  [ADDERS-1:0][STAT_W-1:0] s1_add;
  word_t                          s1_sum;
  logic                           last_valid_r;  // the write of the previous cycle
  logic  [ IDX_W-1:0]             last_row_r;
  word_t                          last_word_r;
  word_t                          main_rdata;
  logic                           ram_we;
  logic  [ IDX_W-1:0]             ram_waddr;
  word_t                          ram_wdata;

  // S0: an operation first; the skid holds the event it displaces, and drains in the first
  // cycle without an event (a skid event and a new one: the older to the RAM)
  always_comb begin
    s0_valid = 1'b1;
    s0_row   = i_op_row;
    s0_inc   = i_op_inc;
    s0_force = i_op_force;
    s0_alt   = 1'b0;
    if (!i_op_valid) begin
      s0_force = '0;
      if (SKID && skid_valid_r) begin
        s0_row = skid_row_r;
        s0_inc = skid_inc_r;
        s0_alt = skid_alt_r;
      end else begin
        s0_valid = i_evt_valid;
        s0_row   = i_evt_row;
        s0_inc   = i_evt_inc;
        s0_alt   = i_evt_alt;
      end
    end
  end

  if (SKID) begin : g_skid
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        skid_valid_r <= 1'b0;
      end else begin
        skid_valid_r <= (i_op_valid || skid_valid_r) && i_evt_valid;
      end
    end
    always_ff @(posedge i_clk) begin
      if (i_evt_valid) begin
        skid_row_r <= i_evt_row;
        skid_inc_r <= i_evt_inc;
        skid_alt_r <= i_evt_alt;
      end
    end
  end else begin : g_no_skid
    assign skid_valid_r = 1'b0;
    assign skid_row_r   = '0;
    assign skid_inc_r   = '0;
    assign skid_alt_r   = 1'b0;
  end

  assign o_op_ready = clear_done_r && !skid_valid_r;

  stf_ram_tp #(
      .DEPTH(ROWS),
      .WIDTH(WORD_W)
  ) u_main (
      .i_clk  (i_clk),
      .i_re   (s0_valid),
      .i_raddr(s0_row),
      .o_rdata(main_rdata),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata)
  );

  // S1: the RAM word misses the write of the cycle of its read (old word); a narrow
  // increment into each 64-bit field, or the forced value (held by the caller since S0)
  assign s1_base = (last_valid_r && last_row_r == s1_row_r) ? last_word_r : main_rdata;

  for (genvar a = 0; a < ADDERS; a++) begin : g_adder
    if (a + ADDERS < FIELDS) begin : g_alt
      assign s1_add[a] = (s1_alt_r ? s1_base[a+ADDERS] : s1_base[a]) + STAT_W'(s1_inc_r[a]);
    end else begin : g_one
      assign s1_add[a] = s1_base[a] + STAT_W'(s1_inc_r[a]);
    end
  end

  for (genvar f = 0; f < FIELDS; f++) begin : g_field
    logic [STAT_W-1:0] upd;
    if (f >= ADDERS) begin : g_alt
      assign upd = s1_alt_r ? s1_add[f-ADDERS] : s1_base[f];
    end else if (f + ADDERS < FIELDS) begin : g_primary
      assign upd = s1_alt_r ? s1_base[f] : s1_add[f];
    end else begin : g_single
      assign upd = s1_add[f];
    end
    assign s1_sum[f] = s1_force_r[f] ? i_op_force_val : upd;
  end

  assign ram_we = !clear_done_r || s1_valid_r;
  assign ram_waddr = clear_done_r ? s1_row_r : clear_row_r;
  assign ram_wdata = clear_done_r ? s1_sum : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_done_r <= 1'b0;
      clear_row_r  <= '0;
      s1_valid_r   <= 1'b0;
      last_valid_r <= 1'b0;
    end else begin
      if (!clear_done_r) begin
        clear_row_r  <= clear_row_r + 1'b1;
        clear_done_r <= (int'(clear_row_r) == ROWS - 1);
      end
      s1_valid_r   <= s0_valid;
      last_valid_r <= s1_valid_r;
    end
  end

  // Datapath: qualified by the valid bits
  always_ff @(posedge i_clk) begin
    s1_row_r <= s0_row;
    s1_inc_r <= s0_inc;
    s1_force_r <= s0_force;
    s1_alt_r <= s0_alt;
    last_row_r <= s1_row_r;
    last_word_r <= s1_sum;
  end

  // Lanes without alternate fields do not use the alternate select
  logic unused_alt;
  assign unused_alt = s1_alt_r;

  assign o_clear_done = clear_done_r;
  assign o_op_word = last_word_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Events wait for the clear (the block holds o_init_done low until then); an operation
  // only when the lane is ready
  a_no_event_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_evt_valid |-> clear_done_r);
  a_op_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_valid |-> o_op_ready);
  if (!SKID) begin : g_no_skid_check
    a_no_event_with_op :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_op_valid && i_evt_valid));
  end
  // Skid: an event that meets an operation or a full skid is held, never dropped
  a_skid_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_evt_valid && (i_op_valid || skid_valid_r) |=> skid_valid_r && skid_row_r == $past(
      i_evt_row
  ));
  // Every slot is written the next cycle, to its row
  a_slot_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s0_valid |=> ram_we && ram_waddr == $past(
      s0_row
  ));
  // The forced value holds from the slot to its write
  a_force_val_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_op_valid && i_op_force != '0 |=> $stable(
      i_op_force_val
  ));

  // RMW hazard: a reference copy of the counters, updated in slot order, must equal every
  // word written (forwarding from the write in flight)
  word_t ref_mem  [ROWS];
  word_t ref_s1_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < ROWS; r++) ref_mem[r] <= '0;
    end else if (s0_valid) begin
      for (int f = 0; f < FIELDS; f++) begin
        logic [STAT_W-1:0] v, inc;
        inc = '0;
        for (int a = 0; a < ADDERS; a++) begin
          if (a == f && !(a + ADDERS < FIELDS && s0_alt)) inc = STAT_W'(s0_inc[a]);
          if (a + ADDERS == f && s0_alt) inc = STAT_W'(s0_inc[a]);
        end
        v = s0_force[f] ? i_op_force_val : ref_mem[s0_row][f] + inc;
        ref_mem[s0_row][f] <= v;
        ref_s1_r[f] <= v;
      end
    end
  end
  a_rmw_hazard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r |-> s1_sum == ref_s1_r);
`endif

endmodule
