// Single-port RAM wrapper: one read or write per cycle, read data one cycle later.
// Contents are not reset. Simulation model, and under SYNTHESIS a tiling of the ASAP7
// one-port macros for arrays over FLOP_MAX_BITS (flops below).

module stf_ram_sp #(
  parameter int DEPTH = 1024,
  parameter int WIDTH = 32,
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_en,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [WIDTH-1:0]  i_wdata,
  output logic [WIDTH-1:0]  o_rdata
);

`ifdef SYNTHESIS
  localparam int FLOP_MAX_BITS = 4096;

  // One-port macros of the platform: rows, bits, and placement cost in um2, i.e. the
  // LEF outline grown by the 2 um macro halo, plus 1,000 for the macro's power ring,
  // pin escape and placement (an estimate). The read mux of a depth tiling costs about
  // 0.1 um2 a bit per extra tile. Index order is stf_ram_macro's.
  localparam int NUM_MACROS = 15;
  localparam int MACRO_DEPTH[NUM_MACROS] = '{
      256, 2048, 64, 256, 256, 128, 64, 64, 64, 256, 256, 32, 512, 64, 64
  };
  localparam int MACRO_WIDTH[NUM_MACROS] = '{
      256, 39, 256, 32, 34, 64, 21, 25, 28, 128, 64, 46, 8, 20, 22
  };
  localparam int MACRO_COST[NUM_MACROS] = '{
      4278, 5151, 2892, 1569, 1595, 1530, 1145, 1171, 1186, 2823, 1953, 1153, 1376, 1142, 1150
  };

  function automatic int macro_tiles(int m);
    return ((DEPTH + MACRO_DEPTH[m] - 1) / MACRO_DEPTH[m]) *
        ((WIDTH + MACRO_WIDTH[m] - 1) / MACRO_WIDTH[m]);
  endfunction

  function automatic int macro_cost(int m);
    int n_deep = (DEPTH + MACRO_DEPTH[m] - 1) / MACRO_DEPTH[m];
    return macro_tiles(m) * MACRO_COST[m] + (n_deep - 1) * WIDTH / 10;
  endfunction

  // Fewest tiles (a layout block's macro count drives its placement and routing), among
  // the types within COST_SLACK_PCT of the cheapest tiling; then least placement cost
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
      if (i_en) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end else begin
          rdata_r <= mem_r[i_addr];
        end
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

    logic [M_ADDR_W-1:0] tile_addr;
    logic [SEL_W-1:0] tile_sel;
    logic [N_DEEP-1:0] tile_hit;
    logic [N_DEEP-1:0] rd_hit_r;  // one-hot: an AND-OR read mux, no decode behind the flop
    logic [N_WIDE*M_WIDTH-1:0] tile_wdata;
    logic [N_WIDE*M_WIDTH-1:0] tile_rdata[N_DEEP];

    if (N_DEEP > 1) begin : g_deep
      assign tile_addr = i_addr[M_ADDR_W-1:0];
      assign tile_sel  = SEL_W'(i_addr >> M_ADDR_W);
    end else begin : g_single
      assign tile_addr = M_ADDR_W'(i_addr);
      assign tile_sel  = '0;
    end
    assign tile_wdata = (N_WIDE * M_WIDTH)'(i_wdata);

    for (genvar d = 0; d < N_DEEP; d++) begin : g_hit
      assign tile_hit[d] = (tile_sel == SEL_W'(d));
    end

    // Depth tile of the last read; the macros' outputs change only on an access
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) rd_hit_r <= tile_hit;
    end

    for (genvar d = 0; d < N_DEEP; d++) begin : g_row
      for (genvar w = 0; w < N_WIDE; w++) begin : g_col
        stf_ram_macro #(
            .MACRO  (MACRO),
            .M_DEPTH(M_DEPTH),
            .M_WIDTH(M_WIDTH)
        ) u_macro (
            .i_clk  (i_clk),
            .i_ce   (i_en && tile_hit[d]),
            .i_we   (i_we),
            .i_addr (tile_addr),
            .i_wdata(tile_wdata[w*M_WIDTH+:M_WIDTH]),
            .o_rdata(tile_rdata[d][w*M_WIDTH+:M_WIDTH])
        );
      end
    end

    always_comb begin
      logic [N_WIDE*M_WIDTH-1:0] rdata;
      rdata = '0;
      for (int d = 0; d < N_DEEP; d++) begin
        rdata = rdata | (tile_rdata[d] & {(N_WIDE * M_WIDTH) {rd_hit_r[d]}});
      end
      o_rdata = rdata[WIDTH-1:0];
    end
  end
`else
  logic [WIDTH-1:0] mem_r [DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        mem_r[i_addr] <= i_wdata;
      end else begin
        rdata_r <= mem_r[i_addr];
      end
    end
  end

  assign o_rdata = rdata_r;
`endif

`ifndef SYNTHESIS
  // An address past DEPTH is a caller bug (DEPTH need not be a power of two). The
  // wrapper has no reset, so the check starts after the first edge, when the callers'
  // control flops have taken their reset values.
  logic check_armed;
  initial check_armed = 1'b0;
  always @(posedge i_clk) check_armed <= 1'b1;
  a_addr_range : assert property (@(posedge i_clk) disable iff (!check_armed)
    i_en |-> (int'(i_addr) < DEPTH))
    else $error("stf_ram_sp: address %0d out of range %0d", i_addr, DEPTH);
`endif

endmodule
