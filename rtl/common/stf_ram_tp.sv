// Two-port RAM wrapper (one read port, one write port): a read and a write each cycle,
// read data one cycle later. A read of the row written in the same cycle returns the old
// word. Contents are not reset. Simulation model, and under SYNTHESIS a tiling of the ASAP7
// fakeregfile_128x64 (1R1W) for arrays over FLOP_MAX_BITS (flops below).

module stf_ram_tp #(
  parameter int DEPTH = 128,
  parameter int WIDTH = 64,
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
  localparam int FLOP_MAX_BITS = 4096;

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
    localparam int M_DEPTH = 128;
    localparam int M_WIDTH = 64;
    localparam int M_ADDR_W = 7;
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

    // Full-word writes: the write mask is tied on
    for (genvar d = 0; d < N_DEEP; d++) begin : g_row
      for (genvar w = 0; w < N_WIDE; w++) begin : g_col
        fakeregfile_128x64 u_mem (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .ren_in   (i_re && (tile_rsel == SEL_W'(d))),
            .raddr_in (tile_raddr),
            .rdata_out(tile_rdata[d][w*M_WIDTH+:M_WIDTH]),
            .wen_in   (i_we && (tile_wsel == SEL_W'(d))),
            .waddr_in (tile_waddr),
            .wdata_in (tile_wdata[w*M_WIDTH+:M_WIDTH]),
            .wmask_in ({M_WIDTH{1'b1}})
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
