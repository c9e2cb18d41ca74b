// Copy node -> multicast queue map of stf_mcr. One copy per completion lane, so reads
// never meet; each copy is banked by node low bit with posted writes and forwarding.

module stf_mcr_map
  import stf_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // Writes at copy enqueue
    input  logic     [          1:0] i_wr_valid,
    input  mc_node_t [          1:0] i_wr_node,
    input  mcq_t     [          1:0] i_wr_mcq,
    // Reads at completion, answered the next cycle
    input  logic     [NUM_PIPES-1:0] i_rd_valid,
    input  mc_node_t [NUM_PIPES-1:0] i_rd_node,
    output mcq_t     [NUM_PIPES-1:0] o_rd_mcq,
    // Write queues filling: replication pauses
    output logic                     o_busy
);

  localparam int MAP_BANK_W = $clog2(MC_MAP_BANKS);
  localparam int ROWS = MC_NODES / MC_MAP_BANKS;
  localparam int MAP_ROW_W = $clog2(ROWS);
  localparam int WB_PTR_W = $clog2(MC_MAP_WB_DEPTH);
  localparam int WB_CNT_W = WB_PTR_W + 1;

  typedef struct packed {
    logic [MAP_ROW_W-1:0] row;
    mcq_t mcq;
  } wb_entry_t;

  logic [NUM_PIPES-1:0][MC_MAP_BANKS-1:0] bank_busy;

  for (genvar c = 0; c < NUM_PIPES; c++) begin : g_copy
    logic [  MAP_BANK_W-1:0] rd_bank;
    logic [   MAP_ROW_W-1:0] rd_row;
    logic                    fwd_hit_r;
    mcq_t                    fwd_mcq_r;
    logic [  MAP_BANK_W-1:0] rd_bank_r;
    mcq_t [MC_MAP_BANKS-1:0] ram_rdata;
    logic [MC_MAP_BANKS-1:0] fwd_hit;
    mcq_t [MC_MAP_BANKS-1:0] fwd_mcq;

    assign rd_bank = i_rd_node[c][MAP_BANK_W-1:0];
    assign rd_row  = i_rd_node[c][MCN_W-1:MAP_BANK_W];

    for (genvar b = 0; b < MC_MAP_BANKS; b++) begin : g_bank
      wb_entry_t                wb_mem_r [MC_MAP_WB_DEPTH];
      logic      [WB_PTR_W-1:0] wb_rd_r;
      logic      [WB_PTR_W-1:0] wb_wr_r;
      logic      [WB_CNT_W-1:0] wb_cnt_r;
      logic      [         1:0] wr_hit;
      logic      [WB_CNT_W-1:0] push_n;
      logic                     rd_here;
      logic                     drain;
      wb_entry_t                head;

      always_comb begin
        for (int l = 0; l < 2; l++) begin
          wr_hit[l] = i_wr_valid[l] && (i_wr_node[l][MAP_BANK_W-1:0] == MAP_BANK_W'(b));
        end
      end
      assign push_n = WB_CNT_W'(wr_hit[0]) + WB_CNT_W'(wr_hit[1]);
      assign rd_here = i_rd_valid[c] && (rd_bank == MAP_BANK_W'(b));
      assign drain = !rd_here && (wb_cnt_r != '0);  // reads first: they never wait
      assign head = wb_mem_r[wb_rd_r];

      // Forward a write still queued; a held node has at most one
      always_comb begin
        logic [WB_PTR_W-1:0] idx;
        fwd_hit[b] = 1'b0;
        fwd_mcq[b] = '0;
        for (int j = 0; j < MC_MAP_WB_DEPTH; j++) begin
          idx = wb_rd_r + WB_PTR_W'(j);
          if ((WB_CNT_W'(j) < wb_cnt_r) && (wb_mem_r[idx].row == rd_row)) begin
            fwd_hit[b] = 1'b1;
            fwd_mcq[b] = wb_mem_r[idx].mcq;
          end
        end
      end

      stf_ram_sp #(
          .DEPTH(ROWS),
          .WIDTH(MCQ_W)
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (rd_here || drain),
          .i_we   (drain),
          .i_addr (drain ? head.row : rd_row),
          .i_wdata(head.mcq),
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
        if (wr_hit[0]) begin
          wb_mem_r[wb_wr_r] <= '{row: i_wr_node[0][MCN_W-1:MAP_BANK_W], mcq: i_wr_mcq[0]};
        end
        if (wr_hit[1]) begin
          wb_mem_r[WB_PTR_W'(wb_wr_r+WB_PTR_W'(wr_hit[0]))] <= '{
              row: i_wr_node[1][MCN_W-1:MAP_BANK_W],
              mcq: i_wr_mcq[1]
          };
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
        fwd_hit_r <= 1'b0;
        fwd_mcq_r <= '0;
        rd_bank_r <= '0;
      end else begin
        fwd_hit_r <= fwd_hit[rd_bank];
        fwd_mcq_r <= fwd_mcq[rd_bank];
        rd_bank_r <= rd_bank;
      end
    end

    assign o_rd_mcq[c] = fwd_hit_r ? fwd_mcq_r : ram_rdata[rd_bank_r];
  end : g_copy

  assign o_busy = |bank_busy;

`ifndef SYNTHESIS
  // A node is read at its completion, long after its write was posted
  for (genvar c = 0; c < NUM_PIPES; c++) begin : g_chk
    for (genvar l = 0; l < 2; l++) begin : g_lane
      a_no_rd_wr_same :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(i_rd_valid[c] && i_wr_valid[l] && (i_rd_node[c] == i_wr_node[l])));
    end
  end
`endif

endmodule
