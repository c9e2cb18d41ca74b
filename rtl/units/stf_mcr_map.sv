// Copy node -> queue map of stf_mcr: WR_N writes and RD_N reads a cycle. An array within
// the flop line is a plain array with decoded writes; a larger one is one copy per reader,
// banked by address low bits onto single-port RAMs, with posted writes and forwarding.

module stf_mcr_map
  import stf_pkg::*;
#(
    parameter int ENTRIES = MC_NODES,
    parameter int WIDTH = MCQ_W,
    parameter int BANKS = MC_MAP_BANKS,
    parameter int WR_N = 2,
    parameter int RD_N = NUM_PIPES,
    localparam int ADDR_W = $clog2(ENTRIES)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // Writes, posted
    input  logic [WR_N-1:0]             i_wr_valid,
    input  logic [WR_N-1:0][ADDR_W-1:0] i_wr_addr,
    input  logic [WR_N-1:0][ WIDTH-1:0] i_wr_data,
    // Reads, answered the next cycle
    input  logic [RD_N-1:0]             i_rd_valid,
    input  logic [RD_N-1:0][ADDR_W-1:0] i_rd_addr,
    output logic [RD_N-1:0][ WIDTH-1:0] o_rd_data,
    // Write queues filling: the writer pauses
    output logic                        o_busy
);

  localparam int SEL_W = $clog2(BANKS);
  localparam int ROWS = ENTRIES / BANKS;
  localparam int TROW_W = $clog2(ROWS);
  localparam int WB_PTR_W = $clog2(MC_MAP_WB_DEPTH);
  localparam int WB_CNT_W = WB_PTR_W + 1;

  typedef struct packed {
    logic [TROW_W-1:0] row;
    logic [WIDTH-1:0]  data;
  } wb_entry_t;

  localparam int FLOP_MAX_BITS = 4096;  // the RAM wrappers' flop line

  if (ENTRIES * WIDTH <= FLOP_MAX_BITS) begin : g_array
    logic [WIDTH-1:0] mem_r    [ENTRIES];
    logic [WIDTH-1:0] rd_data_r[   RD_N];

    always_ff @(posedge i_clk) begin
      for (int l = 0; l < WR_N; l++) begin
        if (i_wr_valid[l]) mem_r[i_wr_addr[l]] <= i_wr_data[l];
      end
      for (int c = 0; c < RD_N; c++) begin
        if (i_rd_valid[c]) rd_data_r[c] <= mem_r[i_rd_addr[c]];
      end
    end

    always_comb begin
      for (int c = 0; c < RD_N; c++) o_rd_data[c] = rd_data_r[c];
    end
    assign o_busy = 1'b0;
  end else begin : g_banked
    logic [RD_N-1:0][BANKS-1:0] bank_busy;

    for (genvar c = 0; c < RD_N; c++) begin : g_copy
      logic [ SEL_W-1:0]            rd_bank;
      logic [TROW_W-1:0]            rd_row;
      logic                         fwd_hit_r;
      logic [ WIDTH-1:0]            fwd_data_r;
      logic [ SEL_W-1:0]            rd_bank_r;
      logic [ BANKS-1:0][WIDTH-1:0] ram_rdata;
      logic [ BANKS-1:0]            fwd_hit;
      logic [ BANKS-1:0][WIDTH-1:0] fwd_data;

      assign rd_bank = i_rd_addr[c][SEL_W-1:0];
      assign rd_row  = i_rd_addr[c][ADDR_W-1:SEL_W];

      for (genvar b = 0; b < BANKS; b++) begin : g_bank
        wb_entry_t                              wb_mem_r [MC_MAP_WB_DEPTH];
        logic      [WB_PTR_W-1:0]               wb_rd_r;
        logic      [WB_PTR_W-1:0]               wb_wr_r;
        logic      [WB_CNT_W-1:0]               wb_cnt_r;
        logic      [    WR_N-1:0]               wr_hit;
        logic      [    WR_N-1:0][WB_CNT_W-1:0] wr_off;
        logic      [WB_CNT_W-1:0]               push_n;
        logic                                   rd_here;
        logic                                   drain;
        wb_entry_t                              head;

        // Writes to this bank, packed in lane order
        always_comb begin
          push_n = '0;
          for (int l = 0; l < WR_N; l++) begin
            wr_hit[l] = i_wr_valid[l] && (i_wr_addr[l][SEL_W-1:0] == SEL_W'(b));
            wr_off[l] = push_n;
            push_n = push_n + WB_CNT_W'(wr_hit[l]);
          end
        end
        assign rd_here = i_rd_valid[c] && (rd_bank == SEL_W'(b));
        assign drain = !rd_here && (wb_cnt_r != '0);  // reads first: they never wait
        assign head = wb_mem_r[wb_rd_r];

        // Forward a write still queued, the newest one
        always_comb begin
          logic [WB_PTR_W-1:0] idx;
          fwd_hit[b]  = 1'b0;
          fwd_data[b] = '0;
          for (int j = 0; j < MC_MAP_WB_DEPTH; j++) begin
            idx = wb_rd_r + WB_PTR_W'(j);
            if ((WB_CNT_W'(j) < wb_cnt_r) && (wb_mem_r[idx].row == rd_row)) begin
              fwd_hit[b]  = 1'b1;
              fwd_data[b] = wb_mem_r[idx].data;
            end
          end
        end

        stf_ram_sp #(
            .DEPTH(ROWS),
            .WIDTH(WIDTH)
        ) u_ram (
            .i_clk  (i_clk),
            .i_en   (rd_here || drain),
            .i_we   (drain),
            .i_addr (drain ? head.row : rd_row),
            .i_wdata(head.data),
            .o_rdata(ram_rdata[b])
        );

        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            wb_rd_r  <= '0;
            wb_wr_r  <= '0;
            wb_cnt_r <= '0;
          end else begin
            wb_wr_r <= wb_wr_r + WB_PTR_W'(push_n);
            if (drain) wb_rd_r <= wb_rd_r + 1'b1;
            wb_cnt_r <= wb_cnt_r + push_n - WB_CNT_W'(drain);
          end
        end

        always_ff @(posedge i_clk) begin
          for (int l = 0; l < WR_N; l++) begin
            if (wr_hit[l]) begin
              wb_mem_r[WB_PTR_W'(wb_wr_r+WB_PTR_W'(wr_off[l]))] <= '{
                  row: i_wr_addr[l][ADDR_W-1:SEL_W],
                  data: i_wr_data[l]
              };
            end
          end
        end

        assign bank_busy[c][b] = (int'(wb_cnt_r) >= MC_MAP_WB_MARK);

`ifndef SYNTHESIS
        a_wb_overflow :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          int'(wb_cnt_r) + int'(push_n) <= MC_MAP_WB_DEPTH);
`endif
      end : g_bank

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          fwd_hit_r  <= 1'b0;
          fwd_data_r <= '0;
          rd_bank_r  <= '0;
        end else begin
          fwd_hit_r  <= fwd_hit[rd_bank];
          fwd_data_r <= fwd_data[rd_bank];
          rd_bank_r  <= rd_bank;
        end
      end

      assign o_rd_data[c] = fwd_hit_r ? fwd_data_r : ram_rdata[rd_bank_r];
    end : g_copy

    assign o_busy = |bank_busy;
  end

`ifndef SYNTHESIS
  initial begin
    assert ((ENTRIES * WIDTH <= FLOP_MAX_BITS) || (ROWS * BANKS == ENTRIES))
    else $fatal(1, "stf_mcr_map: ENTRIES must be a multiple of BANKS");
  end

  // An entry is read long after its write was posted
  for (genvar c = 0; c < RD_N; c++) begin : g_chk
    for (genvar l = 0; l < WR_N; l++) begin : g_lane
      a_no_rd_wr_same :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(i_rd_valid[c] && i_wr_valid[l] && (i_rd_addr[c] == i_wr_addr[l])));
    end
  end
`endif

endmodule
