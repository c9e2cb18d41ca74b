// Posted write queue of one node RAM bank: up to PUSH_N writes in, one drained out
// a cycle, oldest first; LOOKUP_N reads search it and take the youngest match.

module stf_qm_wq #(
    parameter int DEPTH = 16,
    parameter int ADDR_W = 8,
    parameter int WIDTH = 16,
    parameter int PUSH_N = 4,
    parameter int LOOKUP_N = 2,
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic [  PUSH_N-1:0]             i_push_valid,
    input  logic [  PUSH_N-1:0][ADDR_W-1:0] i_push_addr,
    input  logic [  PUSH_N-1:0][ WIDTH-1:0] i_push_data,
    input  logic                            i_pop,
    output logic                            o_head_valid,
    output logic [  ADDR_W-1:0]             o_head_addr,
    output logic [   WIDTH-1:0]             o_head_data,
    output logic [   CNT_W-1:0]             o_count,
    output logic [   CNT_W-1:0]             o_count_nxt,
    input  logic [LOOKUP_N-1:0][ADDR_W-1:0] i_lookup_addr,
    output logic [LOOKUP_N-1:0]             o_lookup_hit,
    output logic [LOOKUP_N-1:0][ WIDTH-1:0] o_lookup_data
);

  localparam int SUM_W = $clog2(DEPTH + PUSH_N + 1);

  // Shift-register queue: entry 0 is the oldest
  logic [ADDR_W-1:0] addr_r[DEPTH];
  logic [WIDTH-1:0] data_r[DEPTH];
  logic [CNT_W-1:0] count_r;
  logic [ADDR_W-1:0] addr_nxt[DEPTH];
  logic [WIDTH-1:0] data_nxt[DEPTH];
  logic [SUM_W-1:0] level_after_pop;
  logic [SUM_W-1:0] level_total;
  logic [SUM_W-1:0] push_pos[PUSH_N];

  assign o_head_valid = (count_r != '0);
  assign o_head_addr = addr_r[0];
  assign o_head_data = data_r[0];
  assign o_count = count_r;
  assign level_after_pop = SUM_W'(count_r) - SUM_W'(i_pop && o_head_valid);

  always_comb begin
    logic [SUM_W-1:0] pos;
    pos = level_after_pop;
    for (int k = 0; k < PUSH_N; k++) begin
      push_pos[k] = pos;
      pos = pos + SUM_W'(i_push_valid[k]);
    end
    level_total = pos;
  end

  assign o_count_nxt = CNT_W'(level_total);

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      if (i_pop && o_head_valid && (i < DEPTH - 1)) begin
        addr_nxt[i] = addr_r[(i<DEPTH-1)?i+1 : i];
        data_nxt[i] = data_r[(i<DEPTH-1)?i+1 : i];
      end else begin
        addr_nxt[i] = addr_r[i];
        data_nxt[i] = data_r[i];
      end
      for (int k = 0; k < PUSH_N; k++) begin
        if (i_push_valid[k] && (push_pos[k] == SUM_W'(i))) begin
          addr_nxt[i] = i_push_addr[k];
          data_nxt[i] = i_push_data[k];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= CNT_W'(level_total);
    end
  end

  // Entries are data, qualified by count_r: not reset
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      addr_r[i] <= addr_nxt[i];
      data_r[i] <= data_nxt[i];
    end
  end

  // Forwarding: the youngest queued write to the address wins
  always_comb begin
    for (int r = 0; r < LOOKUP_N; r++) begin
      o_lookup_hit[r]  = 1'b0;
      o_lookup_data[r] = data_r[0];
      for (int i = 0; i < DEPTH; i++) begin
        if ((CNT_W'(i) < count_r) && (addr_r[i] == i_lookup_addr[r])) begin
          o_lookup_hit[r]  = 1'b1;
          o_lookup_data[r] = data_r[i];
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(level_total) <= DEPTH)
  else $error("stf_qm_wq: write queue overflow");
  a_pop_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_valid);
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= DEPTH);
`endif

endmodule
