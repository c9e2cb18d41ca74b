// Random legal stimulus for the stf_fcm property harness under Verilator: frames that
// hold and pop cells, frees mostly of held cells, some repeated or of free cells, read
// steering noise, resets under traffic.

module tb_stf_fcm_fv;
  import stf_pkg::*;

  localparam int RESET_EVERY = 2500;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cell_ptr_t sym;
  logic [NUM_PIPES-1:0] pop_req;
  logic [NUM_PIPES-1:0] hold;
  logic [NUM_PIPES-1:0] rd_req;
  cell_ptr_t [NUM_PIPES-1:0] rd_ptr;
  logic [NUM_PIPES-1:0] ing_req;
  cell_ptr_t [NUM_PIPES-1:0] ing_ptr;
  logic [NUM_PIPES-1:0] mcr_req;
  cell_ptr_t [NUM_PIPES-1:0] mcr_ptr;
  logic [NUM_BANKS-1:0] rq_busy;
  logic [NUM_CELLS-1:0] held;

  stf_fcm_fv u_fv (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_sym    (sym),
      .i_pop_req(pop_req),
      .i_hold   (hold),
      .i_rd_req (rd_req),
      .i_rd_ptr (rd_ptr),
      .i_ing_req(ing_req),
      .i_ing_ptr(ing_ptr),
      .i_mcr_req(mcr_req),
      .i_mcr_ptr(mcr_ptr),
      .i_rq_busy(rq_busy),
      .o_held   (held)
  );

  always #5 clk = ~clk;

  int cycles;

  // A held cell from a random start, else any cell (a free of a free cell)
  function automatic cell_ptr_t pick_cell(input int held_pct);
    int start;
    start = $urandom_range(NUM_CELLS - 1);
    if ($urandom_range(99) < held_pct) begin
      for (int i = 0; i < NUM_CELLS; i++) begin
        if (held[(start+i)%NUM_CELLS]) return cell_ptr_t'((start + i) % NUM_CELLS);
      end
    end
    return cell_ptr_t'(start);
  endfunction

  int n_pop;
  int n_ok;
  int n_refused;
  int n_sym_out;
  int free_pct;

  initial begin
    pop_req = '0;
    hold = '0;
    rd_req = '0;
    ing_req = '0;
    mcr_req = '0;
    rd_ptr = '0;
    ing_ptr = '0;
    mcr_ptr = '0;
    rq_busy = '0;
    sym = '0;
    free_pct = 30;
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 20000;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      rst_n = !(cycle % RESET_EVERY < 2);
      if (!rst_n) sym = cell_ptr_t'($urandom);
      // Phases of light and heavy freeing so the lists both drain and refill
      if (cycle % 500 == 0) free_pct = $urandom_range(10, 60);
      for (int p = 0; p < NUM_PIPES; p++) begin
        if ($urandom_range(19) == 0) hold[p] = !hold[p];
        pop_req[p] = ($urandom_range(99) < 45);
        rd_req[p]  = ($urandom_range(99) < free_pct);
        ing_req[p] = ($urandom_range(99) < free_pct / 2);
        mcr_req[p] = ($urandom_range(99) < free_pct / 2);
        rd_ptr[p]  = pick_cell(92);
        ing_ptr[p] = pick_cell(85);
        mcr_ptr[p] = pick_cell(92);
      end
      rq_busy = NUM_BANKS'($urandom);
    end
    @(negedge clk);
    $display("tb_stf_fcm_fv: %0d cycles, %0d pops, %0d frees taken, %0d refused, %0d cycles with the symbolic cell held",
             cycles, n_pop, n_ok, n_refused, n_sym_out);
    if (n_ok == 0 || n_refused == 0 || n_sym_out == 0) begin
      $fatal(1, "tb_stf_fcm_fv: stimulus missed a case");
    end
    $finish;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      n_pop <= n_pop + $countones(u_fv.pop);
      n_ok <= n_ok + $countones(u_fv.ok);
      n_refused <= n_refused + $countones(u_fv.refused);
      n_sym_out <= n_sym_out + int'(u_fv.held_r[u_fv.sym_r]);
    end
  end

endmodule
