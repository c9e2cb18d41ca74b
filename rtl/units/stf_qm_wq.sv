// Posted writes of one node memory: one single-push ring per enqueue source, drained
// from its two oldest entries; lookups search every ring, one live entry per node.

module stf_qm_wq
  import stf_pkg::*;
#(
    parameter int RINGS = QM_ENQ_SRC,
    parameter int DEPTH = QM_WQ_DEPTH,
    parameter int WIDTH = NODE_W,
    parameter int LOOKUP_N = NUM_PIPES,
    // Rings below NODE_DATA_RINGS do not store the top NODE_DATA_W data bits: they equal
    // the low bits of the node id (unicast INFO.head)
    parameter int NODE_DATA_RINGS = 0,
    parameter int NODE_DATA_W = 0,
    localparam int LEVEL_W = $clog2(DEPTH + 1),
    localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic  [   RINGS-1:0]                         i_push_valid,
    input  node_t [   RINGS-1:0]                         i_push_node,
    input  logic  [   RINGS-1:0][  WIDTH-1:0]            i_push_data,
    // The two oldest entries of each ring (slot 0 the head) may drain, in any order;
    // dead entries (drained or superseded) at the front leave, up to two a cycle
    input  logic  [   RINGS-1:0][        1:0]            i_drain,
    output logic  [   RINGS-1:0][        1:0]            o_front_live,
    output node_t [   RINGS-1:0][        1:0]            o_front_node,
    output logic  [   RINGS-1:0][        1:0][WIDTH-1:0] o_front_data,
    output logic  [   RINGS-1:0][LEVEL_W-1:0]            o_count,
    output logic  [   RINGS-1:0][LEVEL_W-1:0]            o_count_nxt,
    input  node_t [LOOKUP_N-1:0]                         i_lookup_node,
    output logic  [LOOKUP_N-1:0]                         o_lookup_hit,
    output logic  [LOOKUP_N-1:0][  WIDTH-1:0]            o_lookup_data
);

  localparam int STORE_W = WIDTH - NODE_DATA_W;
  localparam int REBUILT_RINGS = (NODE_DATA_W > 0) ? NODE_DATA_RINGS : 0;

  node_t [RINGS-1:0][  DEPTH-1:0]            node_r;
  logic  [RINGS-1:0][  DEPTH-1:0]            live_r;
  logic  [RINGS-1:0][  DEPTH-1:0][WIDTH-1:0] entry_data;
  logic  [RINGS-1:0][  PTR_W-1:0]            rd_ptr_r;
  logic  [RINGS-1:0][  PTR_W-1:0]            wr_ptr_r;
  logic  [RINGS-1:0][LEVEL_W-1:0]            count_r;
  logic  [RINGS-1:0][  DEPTH-1:0]            kill;
  logic  [RINGS-1:0][  DEPTH-1:0]            live_nxt;
  logic  [RINGS-1:0][  PTR_W-1:0]            rd_ptr_nxt;
  logic  [RINGS-1:0][        1:0]            pop_count;
  logic  [RINGS-1:0][  PTR_W-1:0]            second_slot;
  logic  [RINGS-1:0][        1:0]            in_ring;

  function automatic logic [PTR_W-1:0] ptr_inc(input logic [PTR_W-1:0] ptr);
    return (int'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  // A push supersedes any live entry of the same node in every ring
  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      for (int i = 0; i < DEPTH; i++) begin
        kill[r][i] = 1'b0;
        for (int k = 0; k < RINGS; k++) begin
          if (i_push_valid[k] && (node_r[r][i] == i_push_node[k])) kill[r][i] = 1'b1;
        end
      end
    end
  end

  // The two front slots, from registered state only (the drain choice depends on them)
  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      second_slot[r] = ptr_inc(rd_ptr_r[r]);
      in_ring[r][0]  = (count_r[r] != '0);
      in_ring[r][1]  = (int'(count_r[r]) >= 2);
      for (int k = 0; k < 2; k++) begin
        logic [PTR_W-1:0] slot;
        slot = (k == 0) ? rd_ptr_r[r] : second_slot[r];
        o_front_live[r][k] = in_ring[r][k] && live_r[r][slot];
        o_front_node[r][k] = node_r[r][slot];
        o_front_data[r][k] = entry_data[r][slot];
      end
      o_count[r] = count_r[r];
    end
  end

  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      logic [1:0] gone;
      for (int k = 0; k < 2; k++) begin
        gone[k] = in_ring[r][k] && (!o_front_live[r][k] || i_drain[r][k]);
      end
      pop_count[r] = gone[0] ? (gone[1] ? 2'd2 : 2'd1) : 2'd0;
      live_nxt[r]  = live_r[r] & ~kill[r];
      if (i_drain[r][0]) live_nxt[r][rd_ptr_r[r]] = 1'b0;
      if (i_drain[r][1]) live_nxt[r][second_slot[r]] = 1'b0;
      if (i_push_valid[r]) live_nxt[r][wr_ptr_r[r]] = 1'b1;
      rd_ptr_nxt[r] = rd_ptr_r[r];
      if (pop_count[r] != '0) rd_ptr_nxt[r] = second_slot[r];
      if (pop_count[r] == 2'd2) rd_ptr_nxt[r] = ptr_inc(second_slot[r]);
      o_count_nxt[r] = count_r[r] + LEVEL_W'(i_push_valid[r]) - LEVEL_W'(pop_count[r]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r   <= '0;
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      live_r   <= live_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      for (int r = 0; r < RINGS; r++) begin
        if (i_push_valid[r]) wr_ptr_r[r] <= ptr_inc(wr_ptr_r[r]);
      end
      count_r <= o_count_nxt;
    end
  end

  // Node ids and data are qualified by live_r: not reset
  always_ff @(posedge i_clk) begin
    for (int r = 0; r < RINGS; r++) begin
      if (i_push_valid[r]) node_r[r][wr_ptr_r[r]] <= i_push_node[r];
    end
  end

  for (genvar r = 0; r < RINGS; r++) begin : g_ring
    localparam int RING_W = (r < REBUILT_RINGS) ? STORE_W : WIDTH;
    logic [RING_W-1:0] data_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_push_valid[r]) data_r[wr_ptr_r[r]] <= i_push_data[r][RING_W-1:0];
    end

    for (genvar i = 0; i < DEPTH; i++) begin : g_entry
      if (r < REBUILT_RINGS) begin : g_rebuilt
        assign entry_data[r][i] = {node_r[r][i][NODE_DATA_W-1:0], data_r[i]};
      end else begin : g_stored
        assign entry_data[r][i] = data_r[i];
      end
    end
  end

  // Forwarding: at most one live entry per node, so an AND-OR picks it
  always_comb begin
    for (int l = 0; l < LOOKUP_N; l++) begin
      o_lookup_hit[l]  = 1'b0;
      o_lookup_data[l] = '0;
      for (int r = 0; r < RINGS; r++) begin
        for (int i = 0; i < DEPTH; i++) begin
          if (live_r[r][i] && (node_r[r][i] == i_lookup_node[l])) begin
            o_lookup_hit[l]  = 1'b1;
            o_lookup_data[l] = o_lookup_data[l] | entry_data[r][i];
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  logic [RINGS-1:0][DEPTH-1:0] occupied;

  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      for (int i = 0; i < DEPTH; i++) begin
        // slot i holds an entry (live or dead) when it lies in [rd_ptr, rd_ptr + count)
        occupied[r][i] = ((i - int'(rd_ptr_r[r]) + DEPTH) % DEPTH) < int'(count_r[r]);
      end
    end
  end

  for (genvar r = 0; r < RINGS; r++) begin : g_assert_ring
    a_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push_valid[r] && (pop_count[r] == '0) |-> (int'(count_r[r]) < DEPTH))
    else $error("stf_qm_wq: ring %0d overflow", r);
    a_drain_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_drain[r] & ~o_front_live[r]) == '0);
    a_live_occupied :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (live_r[r] & ~occupied[r]) == '0);
    if (r < REBUILT_RINGS) begin : g_assert_rebuilt
      a_node_data :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push_valid[r] |->
        (i_push_data[r][WIDTH-1-:NODE_DATA_W] == i_push_node[r][NODE_DATA_W-1:0]))
      else $error("stf_qm_wq: ring %0d data does not carry its node id", r);
    end
    for (genvar k = 0; k < r; k++) begin : g_assert_pair
      a_push_distinct :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_push_valid[r] && i_push_valid[k] |-> (i_push_node[r] != i_push_node[k]));
    end
  end
  for (genvar l = 0; l < LOOKUP_N; l++) begin : g_assert_lookup
    logic [RINGS*DEPTH-1:0] hits;
    always_comb begin
      for (int r = 0; r < RINGS; r++) begin
        for (int i = 0; i < DEPTH; i++) begin
          hits[r*DEPTH+i] = live_r[r][i] && (node_r[r][i] == i_lookup_node[l]);
        end
      end
    end
    a_one_live_match :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(hits));
  end
`endif

endmodule
