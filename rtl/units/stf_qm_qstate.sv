// Per-queue state of stf_qm for queues FIRST .. FIRST + COUNT - 1: head, successor and
// tail nodes, their tags, cached head INFO, fetch states and the next-state logic. Each instance
// takes every event and keeps those of its queues; its reads are zero for other queues.

module stf_qm_qstate
  import stf_pkg::*;
#(
    parameter int FIRST = 0,
    parameter int COUNT = NUM_QUEUES
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    // Enqueues of this cycle, in source order (unicast pipe 0, pipe 1, copy 0, copy 1)
    input  logic     [QM_ENQ_SRC-1:0]            i_src_valid,
    input  qentry_t  [QM_ENQ_SRC-1:0]            i_src,
    input  qm_tag_t  [QM_ENQ_SRC-1:0]            i_src_tag,
    // Dequeues and the cut taking effect this cycle
    input  logic     [ NUM_PIPES-1:0]            i_deq_valid,
    input  queue_t   [ NUM_PIPES-1:0]            i_deq_queue,
    input  logic                                 i_cut_now,
    input  queue_t                               i_cut_queue,
    // Fetch channels: loads from the pick (this half's grant bits) or the dequeue
    input  logic     [ NUM_PIPES-1:0]            i_nx_load_pick,
    input  logic     [ NUM_PIPES-1:0][COUNT-1:0] i_nx_pick_gnt,
    input  logic     [ NUM_PIPES-1:0]            i_nx_load_deq,
    input  logic     [ NUM_PIPES-1:0]            i_nf_load_pick,
    input  logic     [ NUM_PIPES-1:0][COUNT-1:0] i_nf_pick_gnt,
    input  logic     [ NUM_PIPES-1:0]            i_nf_load_deq,
    // Fetch returns, tagged with the queue
    input  logic     [ NUM_PIPES-1:0]            i_nx_ret_valid,
    input  queue_t   [ NUM_PIPES-1:0]            i_nx_ret_tag,
    input  qm_next_t [ NUM_PIPES-1:0]            i_nx_ret_data,
    input  logic     [ NUM_PIPES-1:0]            i_nx_ret_err,
    input  logic     [ NUM_PIPES-1:0]            i_nf_ret_valid,
    input  queue_t   [ NUM_PIPES-1:0]            i_nf_ret_tag,
    input  info_t    [ NUM_PIPES-1:0]            i_nf_ret_data,
    input  logic     [ NUM_PIPES-1:0]            i_nf_ret_err,
    // Queue state
    output logic     [     COUNT-1:0]            o_ready,
    output logic     [     COUNT-1:0]            o_nonempty,
    output info_t    [     COUNT-1:0]            o_head,
    output logic     [ NUM_PIPES-1:0][COUNT-1:0] o_nx_pend,        // NEXT read waits
    output logic     [ NUM_PIPES-1:0][COUNT-1:0] o_nf_pend,        // INFO read waits
    output logic     [     COUNT-1:0]            o_broken,         // ready for the cut
    // Reads, zero unless the queue is one of this half's
    output logic     [QM_ENQ_SRC-1:0]            o_src_empty,      // empty after this cycle
    output node_t    [QM_ENQ_SRC-1:0]            o_src_tail,
    output logic     [ NUM_PIPES-1:0]            o_deq_one,
    output logic     [ NUM_PIPES-1:0]            o_deq_two,
    output node_t    [ NUM_PIPES-1:0]            o_deq_head_node,
    output info_t    [ NUM_PIPES-1:0]            o_deq_head_info,
    output node_t    [ NUM_PIPES-1:0]            o_deq_next_node,
    output node_t    [ NUM_PIPES-1:0]            o_nx_pick_node,
    output node_t    [ NUM_PIPES-1:0]            o_nf_pick_node,
    // The queue cut this cycle: head node and tag, tail
    output node_t                                o_cut_head_node,
    output qm_tag_t                              o_cut_head_tag,
    output node_t                                o_cut_tail
);

  function automatic logic src_is_mc(input int s);
    return s >= NUM_PIPES;
  endfunction

  function automatic logic queue_is_mc(input int q);
    return q >= NUM_UC_QUEUES;
  endfunction

  function automatic logic [PIPE_W-1:0] queue_pipe(input queue_t queue);
    return port_pipe(queue_port(queue));
  endfunction

  function automatic queue_t queue_id(input int i);
    return queue_t'(FIRST + i);
  endfunction

  // ---------------------------------------------------------------------------
  // Per-queue state (flops)
  // ---------------------------------------------------------------------------
  node_t      [COUNT-1:0] head_node_r;
  node_t      [COUNT-1:0] tail_r;
  info_t      [COUNT-1:0] head_info_r;
  logic       [COUNT-1:0] nonempty_r;
  logic       [COUNT-1:0] ready_r;
  node_t      [COUNT-1:0] next_node_r;  // successor of the head (nstate_r)
  qm_tag_t    [COUNT-1:0] head_tag_r;
  qm_tag_t    [COUNT-1:0] next_tag_r;
  qm_hstate_e [COUNT-1:0] hstate_r;
  qm_nstate_e [COUNT-1:0] nstate_r;
  logic       [COUNT-1:0] broken_r;  // uncorrectable NEXT or INFO: waits for the cut

  node_t      [COUNT-1:0] head_node_nxt;
  node_t      [COUNT-1:0] tail_nxt;
  info_t      [COUNT-1:0] head_info_nxt;
  logic       [COUNT-1:0] nonempty_nxt;
  logic       [COUNT-1:0] ready_nxt;
  node_t      [COUNT-1:0] next_node_nxt;
  qm_tag_t    [COUNT-1:0] head_tag_nxt;
  qm_tag_t    [COUNT-1:0] next_tag_nxt;
  qm_hstate_e [COUNT-1:0] hstate_nxt;
  qm_nstate_e [COUNT-1:0] nstate_nxt;
  logic       [COUNT-1:0] broken_nxt;

  // One frame: the head is the tail, which has no successor. Two: the successor is
  // the tail (queued node ids are distinct); exact whenever the queue is ready, the
  // only time a dequeue uses it.
  logic       [COUNT-1:0] one_r;
  logic       [COUNT-1:0] two_r;
  logic       [COUNT-1:0] deq_hit;
  logic       [COUNT-1:0] cut_hit;
  logic       [COUNT-1:0] empty_after;  // cut, empty, or its last frame dequeued

  always_comb begin
    for (int q = 0; q < COUNT; q++) begin
      one_r[q] = nonempty_r[q] && (nstate_r[q] == NS_NONE);
      two_r[q] = nonempty_r[q] && (nstate_r[q] == NS_VALID) && (next_node_r[q] == tail_r[q]);
      deq_hit[q] = 1'b0;
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (i_deq_valid[p] && (i_deq_queue[p] == queue_id(q))) deq_hit[q] = 1'b1;
      end
      cut_hit[q] = i_cut_now && (i_cut_queue == queue_id(q));
      empty_after[q] = cut_hit[q] || !nonempty_r[q] || (one_r[q] && deq_hit[q]);
    end
  end

  // ---------------------------------------------------------------------------
  // Reads for the link stage, the dequeue decode, the fetch requests and the jobs:
  // AND-OR over this half's queues, joined with the other half's in stf_qm
  // ---------------------------------------------------------------------------
  always_comb begin
    o_src_empty = '0;
    o_src_tail = '0;
    o_deq_one = '0;
    o_deq_two = '0;
    o_deq_head_node = '0;
    o_deq_head_info = '0;
    o_deq_next_node = '0;
    o_nx_pick_node = '0;
    o_nf_pick_node = '0;
    o_cut_head_node = '0;
    o_cut_head_tag = '0;
    o_cut_tail = '0;
    for (int q = 0; q < COUNT; q++) begin
      if (cut_hit[q]) begin
        o_cut_head_node = o_cut_head_node | head_node_r[q];
        o_cut_head_tag  = o_cut_head_tag | head_tag_r[q];
        o_cut_tail      = o_cut_tail | tail_r[q];
      end
      for (int s = 0; s < QM_ENQ_SRC; s++) begin
        if (i_src[s].queue == queue_id(q)) begin
          o_src_empty[s] = o_src_empty[s] | empty_after[q];
          o_src_tail[s]  = o_src_tail[s] | tail_r[q];
        end
      end
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (i_deq_queue[p] == queue_id(q)) begin
          o_deq_one[p] = o_deq_one[p] | one_r[q];
          o_deq_two[p] = o_deq_two[p] | two_r[q];
          o_deq_head_node[p] = o_deq_head_node[p] | head_node_r[q];
          o_deq_head_info[p] = info_t'(o_deq_head_info[p] | head_info_r[q]);
          o_deq_next_node[p] = o_deq_next_node[p] | next_node_r[q];
        end
        // the pick's grant is one-hot over both halves
        if (i_nx_pick_gnt[p][q]) o_nx_pick_node[p] = o_nx_pick_node[p] | head_node_r[q];
        if (i_nf_pick_gnt[p][q]) o_nf_pick_node[p] = o_nf_pick_node[p] | head_node_r[q];
      end
    end
  end

  // Waiting fetches for the channel of the queue's pipe, and broken queues whose
  // reads are all back
  always_comb begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      for (int q = FIRST; q < FIRST + COUNT; q++) begin
        o_nx_pend[p][q-FIRST] = (nstate_r[q-FIRST] == NS_PEND) && !broken_r[q-FIRST] &&
            (queue_pipe(queue_t'(q)) == PIPE_W'(p));
        o_nf_pend[p][q-FIRST] = (hstate_r[q-FIRST] == HS_PEND) && !broken_r[q-FIRST] &&
            (queue_pipe(queue_t'(q)) == PIPE_W'(p));
      end
    end
    for (int q = 0; q < COUNT; q++) begin
      o_broken[q] = broken_r[q] && (hstate_r[q] != HS_BUSY) && (nstate_r[q] != NS_BUSY);
    end
  end

  // ---------------------------------------------------------------------------
  // Per-queue next state
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int q = 0; q < COUNT; q++) begin
      logic remain_one;  // one frame left after the dequeue: the tail
      logic enq_any;
      logic enq_head;  // the first enqueue of this cycle heads the queue

      head_node_nxt[q] = head_node_r[q];
      next_node_nxt[q] = next_node_r[q];
      head_tag_nxt[q] = head_tag_r[q];
      next_tag_nxt[q] = next_tag_r[q];
      tail_nxt[q] = tail_r[q];
      head_info_nxt[q] = head_info_r[q];
      hstate_nxt[q] = hstate_r[q];
      nstate_nxt[q] = nstate_r[q];
      broken_nxt[q] = broken_r[q];
      remain_one = !cut_hit[q] && ((one_r[q] && !deq_hit[q]) || (two_r[q] && deq_hit[q]));

      // Fetch returns; a queue has at most one NEXT and one INFO read at a time.
      // A broken queue drops its returns and waits for the cut.
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (i_nx_load_pick[p] && i_nx_pick_gnt[p][q]) nstate_nxt[q] = NS_BUSY;
        if (i_nf_load_pick[p] && i_nf_pick_gnt[p][q]) hstate_nxt[q] = HS_BUSY;
        if (i_nx_ret_valid[p] && (i_nx_ret_tag[p] == queue_id(q))) begin
          nstate_nxt[q] = NS_VALID;
          next_node_nxt[q] = i_nx_ret_data[p].node;
          next_tag_nxt[q] = i_nx_ret_data[p].tag;
          if (i_nx_ret_err[p]) broken_nxt[q] = 1'b1;
        end
        if (i_nf_ret_valid[p] && (i_nf_ret_tag[p] == queue_id(q))) begin
          hstate_nxt[q] = HS_VALID;
          head_info_nxt[q] = i_nf_ret_data[p];
          if (i_nf_ret_err[p]) broken_nxt[q] = 1'b1;
        end
      end

      // Dequeue with frames left: the successor is the new head
      if (deq_hit[q] && !empty_after[q]) begin
        head_node_nxt[q] = next_node_r[q];
        head_tag_nxt[q] = next_tag_r[q];
        hstate_nxt[q] = HS_PEND;
        nstate_nxt[q] = remain_one ? NS_NONE : NS_PEND;
        for (int p = 0; p < NUM_PIPES; p++) begin
          if (i_nf_load_deq[p] && (i_deq_queue[p] == queue_id(q))) hstate_nxt[q] = HS_BUSY;
          if (i_nx_load_deq[p] && (i_deq_queue[p] == queue_id(q))) nstate_nxt[q] = NS_BUSY;
        end
      end
      if (empty_after[q]) begin
        hstate_nxt[q] = HS_VALID;
        nstate_nxt[q] = NS_NONE;
      end
      if (cut_hit[q]) broken_nxt[q] = 1'b0;

      // Enqueues, in source order: the first heads an empty queue, or becomes the
      // successor of a head that is the tail
      enq_any  = 1'b0;
      enq_head = 1'b0;
      for (int s = 0; s < QM_ENQ_SRC; s++) begin
        if ((src_is_mc(s) == queue_is_mc(FIRST + q)) && i_src_valid[s] &&
            (i_src[s].queue == queue_id(q))) begin
          if (!enq_any && empty_after[q]) begin
            head_node_nxt[q] = i_src[s].node;
            head_tag_nxt[q] = i_src_tag[s];
            head_info_nxt[q] = i_src[s].info;
            enq_head = 1'b1;
          end else if ((!enq_any && remain_one)
              || (enq_any && enq_head && (nstate_nxt[q] == NS_NONE))) begin
            next_node_nxt[q] = i_src[s].node;
            next_tag_nxt[q] = i_src_tag[s];
            nstate_nxt[q] = NS_VALID;
          end
          enq_any = 1'b1;
          tail_nxt[q] = i_src[s].node;
        end
      end

      // One frame left is the only state without a successor (NS_NONE)
      nonempty_nxt[q] = !empty_after[q] || enq_any;
      ready_nxt[q] = nonempty_nxt[q] && !broken_nxt[q] && (hstate_nxt[q] == HS_VALID)
          && ((nstate_nxt[q] == NS_NONE) || (nstate_nxt[q] == NS_VALID));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_node_r <= '0;
      next_node_r <= '0;
      head_tag_r <= '0;
      next_tag_r <= '0;
      tail_r <= '0;
      for (int q = 0; q < COUNT; q++) head_info_r[q] <= '0;
      nonempty_r <= '0;
      ready_r <= '0;
      broken_r <= '0;
      for (int q = 0; q < COUNT; q++) begin
        hstate_r[q] <= HS_VALID;
        nstate_r[q] <= NS_NONE;
      end
    end else begin
      head_node_r <= head_node_nxt;
      next_node_r <= next_node_nxt;
      head_tag_r <= head_tag_nxt;
      next_tag_r <= next_tag_nxt;
      tail_r <= tail_nxt;
      head_info_r <= head_info_nxt;
      nonempty_r <= nonempty_nxt;
      ready_r <= ready_nxt;
      broken_r <= broken_nxt;
      hstate_r <= hstate_nxt;
      nstate_r <= nstate_nxt;
    end
  end

  assign o_ready = ready_r;
  assign o_nonempty = nonempty_r;
  assign o_head = head_info_r;

`ifndef SYNTHESIS
  initial begin
    if ((FIRST < 0) || (COUNT < 1) || (FIRST + COUNT > NUM_QUEUES))
      $fatal(1, "stf_qm_qstate: queues %0d + %0d outside 0 .. %0d", FIRST, COUNT, NUM_QUEUES);
  end
  // The cut's reads (head, tag, tail) come from one queue at most
  a_cut_one_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(cut_hit));
  for (genvar q = 0; q < COUNT; q++) begin : g_assert_queue
    a_empty_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !nonempty_r[q] |-> (hstate_r[q] == HS_VALID) && (nstate_r[q] == NS_NONE) && !broken_r[q]);
    a_one_frame :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      one_r[q] |-> (head_node_r[q] == tail_r[q]));
    a_ready_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ready_r[q] |-> nonempty_r[q] && (hstate_r[q] == HS_VALID) && !broken_r[q]
        && (one_r[q] || (nstate_r[q] == NS_VALID)));
    a_successor_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      nonempty_r[q] && !one_r[q] |-> (nstate_r[q] != NS_NONE));
    a_many_not_tail :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      nonempty_r[q] && !one_r[q] |-> (head_node_r[q] != tail_r[q]));
  end
`endif

endmodule
