// Random legal stimulus for the stf_qm property harness under Verilator: unicast and copy
// enqueues of free nodes (often the symbolic one into the symbolic queue), dequeues of
// ready queues, resets under traffic.

module tb_stf_qm_fv;
  import stf_pkg::*;

  localparam int RESET_EVERY = 2500;
  localparam int UC_NODE_W = 5;
  localparam int MC_NODE_W = 3;
  localparam int MCQ_W = $clog2(NUM_MC_QUEUES);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  queue_t sym_queue;
  node_t sym_node;
  logic track;
  logic [NUM_PIPES-1:0] enq_req;
  logic [NUM_PIPES-1:0][UCQ_W-1:0] enq_queue;
  logic [NUM_PIPES-1:0][UC_NODE_W-1:0] enq_node;
  info_t [NUM_PIPES-1:0] enq_info;
  logic [1:0] cpy_req;
  logic [1:0][MCQ_W-1:0] cpy_queue;
  logic [1:0][MC_NODE_W-1:0] cpy_node;
  info_t [1:0] cpy_info;
  logic [NUM_PIPES-1:0] deq_req;
  queue_t [NUM_PIPES-1:0] deq_queue;
  logic [NUM_QUEUES-1:0] q_ready;
  logic [2**UC_NODE_W+2**MC_NODE_W-1:0] busy;

  stf_qm_fv u_fv (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_sym_queue(sym_queue),
      .i_sym_node (sym_node),
      .i_track    (track),
      .i_enq_req  (enq_req),
      .i_enq_queue(enq_queue),
      .i_enq_node (enq_node),
      .i_enq_info (enq_info),
      .i_cpy_req  (cpy_req),
      .i_cpy_queue(cpy_queue),
      .i_cpy_node (cpy_node),
      .i_cpy_info (cpy_info),
      .i_deq_req  (deq_req),
      .i_deq_queue(deq_queue),
      .o_q_ready  (q_ready),
      .o_busy     (busy)
  );

  always #5 clk = ~clk;

  // A random info word; the harness fixes head, length range, mc and cnt_a
  function automatic info_t rand_info();
    logic [63:0] bits;
    bits = {$urandom, $urandom};
    return info_t'(bits);
  endfunction

  // A ready queue of pipe p from a random start, else any queue of the pipe
  function automatic queue_t pick_ready(input int p);
    int start;
    start = $urandom_range(NUM_QUEUES - 1);
    for (int i = 0; i < NUM_QUEUES; i++) begin
      queue_t q;
      q = queue_t'((start + i) % NUM_QUEUES);
      if (q_ready[q] && (port_pipe(queue_port(q)) == PIPE_W'(p))) return q;
    end
    return queue_t'(start);
  endfunction

  int   cycles;
  int   enq_pct;
  int   n_jobs;
  int   n_done;
  logic done_d;

  initial begin
    {sym_queue, sym_node, track, enq_req, enq_queue, enq_node, enq_info} = '0;
    {cpy_req, cpy_queue, cpy_node, cpy_info, deq_req, deq_queue} = '0;
    enq_pct = 40;
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 20000;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      rst_n = !(cycle % RESET_EVERY < 2);
      if (!rst_n) begin
        sym_queue = queue_t'($urandom);
        if (int'(sym_queue) >= NUM_UC_QUEUES) begin
          sym_node = node_t'(NUM_CELLS) + node_t'($urandom_range(2 ** MC_NODE_W - 1));
        end else begin
          sym_node = node_t'($urandom_range(2 ** UC_NODE_W - 1));
        end
      end
      // Phases of heavy enqueueing (deep queues, near full) and draining
      if (cycle % 300 == 0) enq_pct = $urandom_range(10, 90);
      track = ($urandom_range(99) < 20);
      for (int p = 0; p < NUM_PIPES; p++) begin
        enq_req[p]   = ($urandom_range(99) < enq_pct);
        enq_queue[p] = UCQ_W'($urandom);
        enq_node[p]  = UC_NODE_W'($urandom);
        if ((int'(u_fv.sym_queue_r) < NUM_UC_QUEUES) && ($urandom_range(99) < 10)) begin
          enq_queue[p] = UCQ_W'(u_fv.sym_queue_r);
          enq_node[p]  = UC_NODE_W'(u_fv.sym_node_r);
        end
        enq_info[p]  = rand_info();
        deq_req[p]   = ($urandom_range(99) < 60);
        deq_queue[p] = pick_ready(p);
      end
      for (int c = 0; c < 2; c++) begin
        cpy_req[c]   = ($urandom_range(99) < enq_pct);
        cpy_queue[c] = MCQ_W'($urandom);
        cpy_node[c]  = MC_NODE_W'($urandom);
        if ((int'(u_fv.sym_queue_r) >= NUM_UC_QUEUES) && ($urandom_range(99) < 10)) begin
          cpy_queue[c] = MCQ_W'(int'(u_fv.sym_queue_r) - NUM_UC_QUEUES);
          cpy_node[c]  = MC_NODE_W'(int'(u_fv.sym_node_r) - NUM_CELLS);
        end
        cpy_info[c] = rand_info();
      end
    end
    @(negedge clk);
    $display("tb_stf_qm_fv: %0d cycles, %0d jobs, %0d tracked entries out in order", cycles,
             n_jobs, n_done);
    if (n_jobs == 0 || n_done < cycles / RESET_EVERY / 4) begin
      $fatal(1, "tb_stf_qm_fv: stimulus missed a case");
    end
    $finish;
  end

  always @(posedge clk) begin
    done_d <= u_fv.done_r;
    if (rst_n) begin
      n_jobs <= n_jobs + $countones(u_fv.job_valid);
      if (u_fv.done_r && !done_d) n_done <= n_done + 1;
    end
  end

endmodule
