// Random legal stimulus for the stf_sch property harness under Verilator: queue traffic,
// pause phases, port-enable and storm changes, stf_rd demand, resets under traffic.

module tb_stf_sch_fv;
  import stf_pkg::*;

  localparam int RESET_EVERY = 2500;
  localparam int QA = QUEUES_PER_PORT_ALL;
  localparam int LEN_SPAN_W = 4;
  localparam int QUANT_SPAN_W = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [PORTS_PER_PIPE-1:0][QA-1:0] sp;
  logic [PORTS_PER_PIPE-1:0][QA-1:0][QUANT_SPAN_W-1:0] quant_sel;
  logic [CAL_SLOTS-1:0][PPORT_W-1:0] cal;
  logic [PORTS_PER_PIPE-1:0][CREDIT_W-1:0] credit_init;
  logic [PORTS_PER_PIPE-1:0] port_en;
  logic [PORTS_PER_PIPE-1:0][QA-1:0] arrive;
  logic [PORTS_PER_PIPE-1:0][QA-1:0] last;
  logic [PORTS_PER_PIPE-1:0][QA-1:0] load;
  logic [PORTS_PER_PIPE-1:0][QA-1:0][LEN_SPAN_W-1:0] len_sel;
  tc_t [PORTS_PER_PIPE-1:0][QA-1:0] tc;
  logic [PORTS_PER_PIPE-1:0][NUM_TC-1:0] pause;
  logic [PORTS_PER_PIPE-1:0][QUEUES_PER_PORT-1:0] storm;
  logic [PORTS_PER_PIPE-1:0] credit;
  logic [PORTS_PER_PIPE-1:0] rd_need_job;
  logic [PORTS_PER_PIPE-1:0] rd_can_issue;
  logic [PORTS_PER_PIPE-1:0][BANK_W-1:0] rd_bank;
  logic [PORTS_PER_PIPE-1:0] rd_drain;
  logic [PORTS_PER_PIPE-1:0] rd_stop;
  logic [ROB_W:0] rob_free;
  logic [NUM_BANKS-1:0][RQC_W-1:0] rq_used;
  logic wd_need_job;
  logic wd_can_issue;
  logic [BANK_W-1:0] wd_bank;
  logic [PORTS_PER_PIPE-1:0][QA-1:0] nonempty;

  stf_sch_fv u_fv (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_sp          (sp),
      .i_quant_sel   (quant_sel),
      .i_cal         (cal),
      .i_credit_init (credit_init),
      .i_port_en_nxt (port_en),
      .i_arrive      (arrive),
      .i_last        (last),
      .i_load        (load),
      .i_len_sel     (len_sel),
      .i_tc          (tc),
      .i_pause       (pause),
      .i_storm       (storm),
      .i_credit      (credit),
      .i_rd_need_job (rd_need_job),
      .i_rd_can_issue(rd_can_issue),
      .i_rd_bank     (rd_bank),
      .i_rd_drain    (rd_drain),
      .i_rd_stop     (rd_stop),
      .i_rob_free    (rob_free),
      .i_rq_used     (rq_used),
      .i_wd_need_job (wd_need_job),
      .i_wd_can_issue(wd_can_issue),
      .i_wd_bank     (wd_bank),
      .o_nonempty    (nonempty)
  );

  always #5 clk = ~clk;

  int cycles;
  int pause_pct;  // chance a cycle that a TC's pause toggles
  int n_deq;
  int n_paused_held;
  int max_wait;

  initial begin
    {sp, quant_sel, cal, credit_init, port_en, arrive, last, load, len_sel, tc} = '0;
    {pause, storm, credit, rd_need_job, rd_can_issue, rd_bank, rd_drain, rd_stop} = '0;
    {rob_free, rq_used, wd_need_job, wd_can_issue, wd_bank} = '0;
    pause_pct = 2;
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 20000;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      rst_n = !(cycle % RESET_EVERY < 2);
      if (!rst_n) begin
        // Configuration of the next run: some SP queues, any quanta and calendar
        for (int p = 0; p < PORTS_PER_PIPE; p++) begin
          for (int k = 0; k < QA; k++) begin
            sp[p][k] = ($urandom_range(99) < 15);
            quant_sel[p][k] = QUANT_SPAN_W'($urandom);
          end
          credit_init[p] = CREDIT_W'($urandom_range(3, 12));
          port_en[p] = 1'b1;
        end
        for (int s = 0; s < CAL_SLOTS; s++) cal[s] = PPORT_W'($urandom);
      end
      // Phases: quiet pause (progress), heavy pause toggling (the bound)
      if (cycle % 400 == 0) pause_pct = ($urandom_range(1) == 0) ? 1 : 20;
      for (int p = 0; p < PORTS_PER_PIPE; p++) begin
        if ($urandom_range(999) == 0) port_en[p] = !port_en[p];
        if (!port_en[p] && ($urandom_range(49) == 0)) port_en[p] = 1'b1;
        for (int t = 0; t < NUM_TC; t++) begin
          if ($urandom_range(99) < pause_pct) pause[p][t] = !pause[p][t];
        end
        for (int k = 0; k < QUEUES_PER_PORT; k++) begin
          if ($urandom_range(1999) == 0) storm[p][k] = !storm[p][k];
          if (storm[p][k] && ($urandom_range(99) == 0)) storm[p][k] = 1'b0;
        end
        for (int k = 0; k < QA; k++) begin
          arrive[p][k] = ($urandom_range(99) < 40);
          last[p][k] = ($urandom_range(99) < 15);
          load[p][k] = ($urandom_range(99) < 50);
          len_sel[p][k] = LEN_SPAN_W'($urandom);
          tc[p][k] = tc_t'($urandom);
        end
        credit[p] = ($urandom_range(99) < 30);
        rd_need_job[p] = ($urandom_range(99) < 70);
        rd_can_issue[p] = ($urandom_range(99) < 60);
        rd_bank[p] = BANK_W'($urandom);
        rd_drain[p] = ($urandom_range(99) < 5);
        rd_stop[p] = ($urandom_range(99) < 5);
      end
      rob_free = (ROB_W + 1)'($urandom_range(ROB_SLOTS));
      for (int b = 0; b < NUM_BANKS; b++) rq_used[b] = RQC_W'($urandom_range(RQ_PER_PIPE));
      wd_need_job = ($urandom_range(99) < 50);
      wd_can_issue = ($urandom_range(99) < 50);
      wd_bank = BANK_W'($urandom);
    end
    @(negedge clk);
    $display(
        "tb_stf_sch_fv: %0d cycles, %0d dequeues, %0d cycles a paused ready head held, longest wait %0d of %0d",
        cycles, n_deq, n_paused_held, max_wait, u_fv.PROGRESS_BOUND);
    if (n_deq == 0 || n_paused_held == 0 || max_wait < u_fv.PROGRESS_BOUND / 8) begin
      $fatal(1, "tb_stf_sch_fv: stimulus missed a case");
    end
    $finish;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      n_deq <= n_deq + int'(u_fv.deq_valid);
      n_paused_held <= n_paused_held + int'(u_fv.q_ready[0][0] &&
          u_fv.i_pause[0][u_fv.tc_r[0][0]] && u_fv.pause_hist_r[1][0][u_fv.tc_r[0][0]] &&
          u_fv.i_rd_need_job[0] && u_fv.port_en_r[0]);
      for (int p = 0; p < PORTS_PER_PIPE; p++) begin
        for (int k = 0; k < QA; k++) begin
          if (int'(u_fv.wait_r[p][k]) > max_wait) max_wait <= int'(u_fv.wait_r[p][k]);
        end
      end
    end
  end

endmodule
