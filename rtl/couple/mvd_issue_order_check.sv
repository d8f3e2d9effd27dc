// -----------------------------------------------------------------------------
// mvd_issue_order_check.sv
// Simulation check of kernel and SU issue order
// -----------------------------------------------------------------------------

// The property of the issue-order proof, checked on every simulated program.
// A kernel whose packets set up sequencer loops is followed only to its first
// loop, because the reference steps one packet at a time. A write of ESEQ,
// from its commit cycle, stops the following of the kernel, and a write of
// EPC the check of the SU's return, because a handler may move either resume
// point.
module mvd_issue_order_check
  import mvd_pkg::*;
(
    input logic         i_clk,
    input logic         i_rst_n,
    input trace_issue_t i_seq,
    input logic         i_seq_loop,
    input logic         i_start_l,
    input kdesc_t       i_start_kernel,
    input logic         i_trig_start,
    input kdesc_t       i_trig_kernel,
    input logic         i_resume,
    input pc_t          i_resume_pc,
    input logic         i_eseq_written,
    input logic         i_flush,
    input logic         i_running,
    input logic         i_block,
    input logic         i_seq_held,
    input logic         i_seq_cause,
    input logic         i_su_issue,
    input pc_t          i_su_pc,
    input logic         i_irq_entry,
    input pc_t          i_epc,
    input logic         i_rti,
    input logic         i_rti_ends,
    input pc_t          i_rti_target,
    input logic         i_epc_written
);

  // ===========================================================================
  // Kernel stream
  // ===========================================================================

  logic                         following_r;
  pc_t                          expect_r;
  pc_t                          last_r;
  logic   [START_L_LATENCY-1:0] claim_age_r;
  logic                         claim;
  kdesc_t                       claim_kernel;
  logic                         rti_end;

  // A kernel that a trigger claims in the rti's cycle counts as running
  assign claim        = i_start_l || i_trig_start;
  assign claim_kernel = i_trig_start ? i_trig_kernel : i_start_kernel;
  assign rti_end      = i_rti_ends && (i_running || i_trig_start);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      following_r <= 1'b0;
      expect_r    <= '0;
      last_r      <= '0;
      claim_age_r <= '0;
    end else begin
      claim_age_r <= (i_flush || rti_end) ? '0 : {claim_age_r[START_L_LATENCY-2:0], claim};
      // An ended kernel is no longer followed, nor is the ESEQ kernel that
      // the rti resumes in its place
      if (rti_end) begin
        following_r <= 1'b0;
      end else if (claim) begin
        following_r <= 1'b1;
        expect_r    <= claim_kernel.start;
        last_r      <= claim_kernel.start + PC_W'(kernel_size(claim_kernel.count)) - PC_W'(1);
      end else if ((i_flush && i_running) || i_eseq_written) begin
        following_r <= 1'b0;
      end else if (i_seq.valid) begin
        expect_r <= i_seq.pc + PC_W'(1);
        if (i_seq_loop || i_seq.pc == last_r) following_r <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // SU stream across an interrupt
  // ===========================================================================

  logic saved_r;
  pc_t  saved_epc_r;
  logic returning_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      saved_r     <= 1'b0;
      saved_epc_r <= '0;
      returning_r <= 1'b0;
    end else begin
      if (i_irq_entry) begin
        saved_r     <= 1'b1;
        saved_epc_r <= i_epc;
      end else if (i_epc_written || i_rti || i_flush) begin
        saved_r <= 1'b0;
      end
      // A trap boundary in the rti's own cycle cancels it
      if (i_rti && !i_flush) returning_r <= saved_r && i_rti_target == saved_epc_r;
      else if (i_su_issue || i_flush || i_irq_entry) returning_r <= 1'b0;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_kernel_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_seq.valid && following_r && !claim |-> i_seq.pc == expect_r);

  a_kernel_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_seq.valid && following_r |-> i_seq.pc <= last_r);

  a_resume_at_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_resume && following_r && !i_eseq_written && !rti_end |-> i_resume_pc == expect_r);

  // A first packet with a decode cause is discarded without a trap when an
  // rti ends its kernel in the due cycle
  a_start_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      claim_age_r[START_L_LATENCY-1] && !i_block && !i_flush && !i_seq_held
      && !(rti_end && i_seq_cause) |-> i_seq.valid);

  // A write of EPC that commits in the rti's own cycle gives the target
  a_rti_returns_to_epc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rti && saved_r && !i_epc_written |-> i_rti_target == saved_epc_r);

  a_first_after_rti :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      returning_r && i_su_issue |-> i_su_pc == saved_epc_r);

endmodule

bind mvd_top mvd_issue_order_check u_issue_order_check (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_seq         (trace_issue[1]),
    .i_seq_loop    (u_couple.u_seq.issue && u_couple.u_seq.is_loop),
    .i_start_l     (issue && op_start_l),
    .i_start_kernel(di_kernel),
    .i_trig_start  (trig_rsp.start_ok),
    .i_trig_kernel (trig_req.kernel),
    .i_resume      (u_couple.resume),
    .i_resume_pc   (u_couple.eseq_pc),
    .i_eseq_written(csr_wr.valid && csr_wr.addr == mvd_pkg::CSR_ESEQ),
    .i_flush       (flush),
    .i_running     (seq_busy),
    .i_block       (block),
    .i_seq_held    (u_couple.seq_pop_hold || seq_dec_trap_valid),
    .i_seq_cause   (u_couple.u_seq.sdi_valid_r && u_couple.u_seq.cause != mvd_pkg::TRAP_NONE),
    .i_su_issue    (issue),
    .i_su_pc       (di_pc),
    .i_irq_entry   (irq_ack),
    .i_epc         (trace_trap.pc),
    .i_rti         (issue && op_rti),
    .i_rti_ends    (issue && op_rti && !(estatus_mode && !u_couple.eseq_valid)),
    .i_rti_target  (branch_pc),
    .i_epc_written (csr_wr.valid && csr_wr.addr == mvd_pkg::CSR_EPC)
);
