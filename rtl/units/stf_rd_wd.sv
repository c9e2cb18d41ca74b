// PFC watchdog drain context of stf_rd: one frame of a stormed queue at a time, read one
// cell at a time along its chain, no credit, no ROB slot; data dropped at the bank.

module stf_rd_wd
  import stf_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Job from stf_qm, dequeued by stf_sch's storm picker
    input  logic                      i_job_valid,
    input  qentry_t                   i_job,
    // To stf_sch; the grant comes in a cycle without a normal grant
    output logic                      o_need_job,
    output logic                      o_can_issue,
    output logic         [BANK_W-1:0] o_bank,
    input  logic                      i_room,          // free and drain-release FIFO room
    input  logic                      i_grant,
    output cell_ptr_t                 o_rd_ptr,
    output logic                      o_rd_last,       // the granted read is the frame's last
    // Return of this context's read (cell_rsp_t.wd)
    input  logic                      i_rsp_valid,
    input  cell_ptr_t                 i_rsp_link,
    input  logic                      i_rsp_link_err,
    output logic                      o_rsp_ends,      // last cell, or cut by a bad link word
    output logic                      o_rsp_cut,
    output ccnt_t                     o_left,          // cells not yet issued (leaked on a cut)
    output rd_wd_frame_t              o_frame
);

  logic         valid_r;  // a frame from its job to its last return
  logic         valid_nxt;
  rd_wd_frame_t frame_r;
  rd_wd_frame_t frame_nxt;
  cell_ptr_t    ptr_r;
  cell_ptr_t    ptr_nxt;
  logic         ptr_valid_r;  // low while its read is in flight
  logic         ptr_valid_nxt;
  ccnt_t        left_r;  // cells still to issue
  ccnt_t        left_nxt;
  logic         rsp_last;
  logic         rsp_cut;

  // One read in flight: the return of the read issued with nothing left is the last
  assign rsp_last = (left_r == '0);
  assign rsp_cut  = i_rsp_link_err && !rsp_last;

  always_comb begin
    valid_nxt = valid_r;
    frame_nxt = frame_r;
    ptr_nxt = ptr_r;
    ptr_valid_nxt = ptr_valid_r;
    left_nxt = left_r;
    if (i_job_valid) begin
      valid_nxt = 1'b1;
      frame_nxt.queue = i_job.queue;
      frame_nxt.info = i_job.info;
      frame_nxt.ncells = frame_cells(i_job.info.len);
      ptr_nxt = i_job.info.head;
      ptr_valid_nxt = 1'b1;
      left_nxt = frame_cells(i_job.info.len);
    end
    if (i_grant) begin
      left_nxt = left_r - 1'b1;
      ptr_valid_nxt = 1'b0;
    end
    if (i_rsp_valid && (rsp_last || rsp_cut)) begin
      valid_nxt = 1'b0;
    end else if (i_rsp_valid) begin
      ptr_nxt = i_rsp_link;
      ptr_valid_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      ptr_valid_r <= 1'b0;
      left_r <= '0;
    end else begin
      valid_r <= valid_nxt;
      ptr_valid_r <= ptr_valid_nxt;
      left_r <= left_nxt;
    end
  end

  // Frame and pointer are qualified by valid_r and ptr_valid_r: not reset
  always_ff @(posedge i_clk) begin
    frame_r <= frame_nxt;
    ptr_r   <= ptr_nxt;
  end

  assign o_need_job  = !valid_r;
  assign o_can_issue = valid_r && ptr_valid_r && (left_r != '0) && i_room;
  assign o_bank      = ptr_r.bank;
  assign o_rd_ptr    = ptr_r;
  assign o_rd_last   = (left_r == ccnt_t'(1));
  assign o_rsp_ends  = i_rsp_valid && (rsp_last || rsp_cut);
  assign o_rsp_cut   = i_rsp_valid && rsp_cut;
  assign o_left      = left_r;
  assign o_frame     = frame_r;

  // The node id is the head cell for unicast: the chain starts at info.head
  logic unused_node;
  assign unused_node = ^i_job.node;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // A job only when idle, a unicast frame with cells
  a_job_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_job_valid |-> !valid_r && !i_job.info.mc && (frame_cells(
      i_job.info.len
  ) != '0) && (int'(i_job.queue) < NUM_UC_QUEUES));
  // Grants only when asked for; one read in flight, its return while it waits for one
  a_grant_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> o_can_issue);
  a_rsp_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsp_valid |-> valid_r && !ptr_valid_r);
  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |=> !i_grant);
  a_no_job_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_valid |-> !i_grant && !i_rsp_valid);
`endif

endmodule
