// Two-port RAM wrapper (one read port, one write port): a read and a write each cycle,
// read data one cycle later. A read of the row written in the same cycle returns the old
// word. Contents are not reset. o_rdata holds until the next read. Simulation model, and
// under SYNTHESIS a tiling of the ASAP7 fakeregfile macros (1R1W) for arrays over
// FLOP_MAX_BITS (flops below; a caller may lower it to put a small array on a macro).

module stf_ram_tp #(
  parameter int DEPTH = 128,
  parameter int WIDTH = 64,
  parameter int FLOP_MAX_BITS = 4096,
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_re,
  input  logic [ADDR_W-1:0] i_raddr,
  output logic [WIDTH-1:0]  o_rdata,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_waddr,
  input  logic [WIDTH-1:0]  i_wdata
);

`ifdef SYNTHESIS
  // fakeregfile macros: rows, bits, placement cost in um2 (LEF outline grown by the 2 um
  // halo, plus 1,000 a macro, as in stf_ram_sp). Index order is stf_ram_rf's.
  localparam int NUM_MACROS = 3;
  localparam int MACRO_DEPTH[NUM_MACROS] = '{128, 64, 32};
  localparam int MACRO_WIDTH[NUM_MACROS] = '{64, 64, 46};
  localparam int MACRO_COST[NUM_MACROS] = '{1465, 1396, 1210};

  function automatic int macro_tiles(int m);
    return ((DEPTH + MACRO_DEPTH[m] - 1) / MACRO_DEPTH[m]) *
        ((WIDTH + MACRO_WIDTH[m] - 1) / MACRO_WIDTH[m]);
  endfunction

  function automatic int macro_cost(int m);
    int n_deep = (DEPTH + MACRO_DEPTH[m] - 1) / MACRO_DEPTH[m];
    return macro_tiles(m) * MACRO_COST[m] + (n_deep - 1) * WIDTH / 10;
  endfunction

  // Fewest tiles among the types within COST_SLACK_PCT of the cheapest tiling, then least
  // placement cost (the rule of stf_ram_sp)
  localparam int COST_SLACK_PCT = 200;

  function automatic int pick_macro();
    int cheapest = 0;
    int best = -1;
    for (int m = 1; m < NUM_MACROS; m++) begin
      if (macro_cost(m) < macro_cost(cheapest)) cheapest = m;
    end
    for (int m = 0; m < NUM_MACROS; m++) begin
      if (macro_cost(m) * 100 <= macro_cost(cheapest) * COST_SLACK_PCT) begin
        if ((best < 0) || (macro_tiles(m) < macro_tiles(best)) ||
            ((macro_tiles(m) == macro_tiles(best)) && (macro_cost(m) < macro_cost(best)))) begin
          best = m;
        end
      end
    end
    return best;
  endfunction

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] mem_r [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
    end

    assign o_rdata = rdata_r;
  end else begin : g_macros
    localparam int MACRO = pick_macro();
    localparam int M_DEPTH = MACRO_DEPTH[MACRO];
    localparam int M_WIDTH = MACRO_WIDTH[MACRO];
    localparam int M_ADDR_W = $clog2(M_DEPTH);
    localparam int N_DEEP = (DEPTH + M_DEPTH - 1) / M_DEPTH;
    localparam int N_WIDE = (WIDTH + M_WIDTH - 1) / M_WIDTH;
    localparam int SEL_W = (N_DEEP > 1) ? $clog2(N_DEEP) : 1;

    logic [M_ADDR_W-1:0] tile_raddr;
    logic [M_ADDR_W-1:0] tile_waddr;
    logic [SEL_W-1:0] tile_rsel;
    logic [SEL_W-1:0] tile_wsel;
    logic [SEL_W-1:0] rd_sel_r;
    logic [N_WIDE*M_WIDTH-1:0] tile_wdata;
    logic [N_WIDE*M_WIDTH-1:0] tile_rdata[N_DEEP];

    if (N_DEEP > 1) begin : g_deep
      assign tile_raddr = i_raddr[M_ADDR_W-1:0];
      assign tile_waddr = i_waddr[M_ADDR_W-1:0];
      assign tile_rsel  = SEL_W'(i_raddr >> M_ADDR_W);
      assign tile_wsel  = SEL_W'(i_waddr >> M_ADDR_W);
    end else begin : g_single
      assign tile_raddr = M_ADDR_W'(i_raddr);
      assign tile_waddr = M_ADDR_W'(i_waddr);
      assign tile_rsel  = '0;
      assign tile_wsel  = '0;
    end
    assign tile_wdata = (N_WIDE * M_WIDTH)'(i_wdata);

    always_ff @(posedge i_clk) begin
      if (i_re) rd_sel_r <= tile_rsel;
    end

    for (genvar d = 0; d < N_DEEP; d++) begin : g_row
      for (genvar w = 0; w < N_WIDE; w++) begin : g_col
        stf_ram_rf #(
            .MACRO  (MACRO),
            .M_DEPTH(M_DEPTH),
            .M_WIDTH(M_WIDTH)
        ) u_macro (
            .i_clk  (i_clk),
            .i_re   (i_re && (tile_rsel == SEL_W'(d))),
            .i_raddr(tile_raddr),
            .o_rdata(tile_rdata[d][w*M_WIDTH+:M_WIDTH]),
            .i_we   (i_we && (tile_wsel == SEL_W'(d))),
            .i_waddr(tile_waddr),
            .i_wdata(tile_wdata[w*M_WIDTH+:M_WIDTH])
        );
      end
    end

    assign o_rdata = tile_rdata[rd_sel_r][WIDTH-1:0];
  end
`else
  logic [WIDTH-1:0] mem_r [DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_re) begin
      rdata_r <= mem_r[i_raddr];
    end
    if (i_we) begin
      mem_r[i_waddr] <= i_wdata;
    end
  end

  assign o_rdata = rdata_r;
`endif

`ifndef SYNTHESIS
  logic check_armed;
  initial check_armed = 1'b0;
  always @(posedge i_clk) check_armed <= 1'b1;
  a_raddr_range : assert property (@(posedge i_clk) disable iff (!check_armed)
    i_re |-> (int'(i_raddr) < DEPTH))
    else $error("stf_ram_tp: read address %0d out of range %0d", i_raddr, DEPTH);
  a_waddr_range : assert property (@(posedge i_clk) disable iff (!check_armed)
    i_we |-> (int'(i_waddr) < DEPTH))
    else $error("stf_ram_tp: write address %0d out of range %0d", i_waddr, DEPTH);
`endif

endmodule
