// -----------------------------------------------------------------------------
// mvd_couple_progress_formal.sv
// Progress harness of the prefetch engine and sequencer
// -----------------------------------------------------------------------------

// The coupling control alone, with dispatch, trap control, fetch and the
// trigger unit reduced to free inputs under their rules. Kernels are small and
// start in the first eight I-Buff entries, so that requests overlap often and
// the bound of the Coupling Control datasheet, section 3.5, falls within the
// depth. Kernel packets read as NOP packets.
module mvd_couple_progress_formal
  import mvd_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_new_valid,
    input logic [2:0] i_new_op,
    input logic [3:0] i_new_kernel,
    input logic       i_new_vector,
    input logic       i_irq,
    input logic       i_fetch_busy,
    input logic       i_trig_start,
    input logic [3:0] i_trig_kernel,
    input logic       i_trig_prefetch,
    input logic [3:0] i_prefetch_kernel,
    input logic       i_trig_armed
);

  // ===========================================================================
  // Limits
  // ===========================================================================

  localparam int MAX_PACKETS = 2;
  localparam int BOUND = (PREFETCH_QUEUE + 2) * MAX_PACKETS + PREFETCH_QUEUE + 6;

  localparam logic [2:0] OP_OTHER = 3'd0;
  localparam logic [2:0] OP_START_L = 3'd1;
  localparam logic [2:0] OP_WAIT = 3'd2;
  localparam logic [2:0] OP_VREL = 3'd3;
  localparam logic [2:0] OP_IBPF = 3'd4;
  localparam logic [2:0] OP_RTI = 3'd5;

  // A kernel of 1 or 2 packets starting in one of the first eight entries
  function automatic kdesc_t small_kernel(logic [3:0] code);
    kdesc_t kernel;
    kernel.start = PC_W'(code[2:0]);
    kernel.count = 7'(code[3]) + 7'd1;
    return kernel;
  endfunction

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r)
      assume (!i_rst_n);
      else assume (i_rst_n);
  end

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  // One packet waits in DI until it issues. An interrupt entry cancels it.
  logic                               di_valid_r;
  logic         [                2:0] di_op_r;
  kdesc_t                             di_kernel_r;
  logic                               di_vector_r;
  logic                               di_clean;
  logic                               su_issue;
  logic                               block;
  logic                               suspend;
  logic                               handler_r;
  logic                               estatus_mode_r;
  logic         [         ESEQ_W-1:0] eseq_r;
  logic         [                2:0] irq_age_r;
  logic         [     COMMIT_AGE-1:0] rti_age_r;
  logic         [IMEM_RD_LATENCY-1:0] grant_age_r;

  logic                               loose;
  logic                               hold;
  logic                               bcq_short;
  logic                               coupling_trap;
  logic                               overwrite_trap;
  logic                               handler_trap;
  logic         [         WORD_W-1:0] bcq_word           [BCQ_HEAD_WORDS];
  logic         [     SREG_IDX_W-1:0] seq_rd_idx         [             2];
  logic         [         WORD_W-1:0] seq_rd_data        [             2];
  logic         [         WORD_W-1:0] csr_rd_data;
  logic                               seq_dec_trap_valid;
  trap_cause_e                        seq_dec_trap_cause;
  logic                               running;
  logic                               suspended;
  logic         [         ESEQ_W-1:0] eseq_now;
  vec_issue_t                         seq_vec;
  csr_wr_t                            bpop_wr_spec;
  csr_wr_t                            bpop_wr;
  trace_issue_t                       trace_issue;
  logic                               imem_valid;
  pc_t                                imem_pc;
  logic                               imem_grant;
  trig_req_t                          trig_req;
  trig_rsp_t                          trig_rsp;
  trig_req_t                          trig_prefetch;
  logic         [    HOLD_CAUSES-1:0] hold_cause;
  logic                               seq_head_valid;
  pc_t                                seq_head_pc;
  logic                               su_trap;

  assign block    = irq_age_r != '0;
  assign suspend  = irq_age_r[2];
  assign di_clean = di_valid_r && !block;
  assign su_issue = di_clean && !hold && !coupling_trap && !overwrite_trap && !handler_trap;
  assign su_trap  = di_clean && (coupling_trap || overwrite_trap || handler_trap);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      di_valid_r     <= 1'b0;
      di_op_r        <= OP_OTHER;
      di_kernel_r    <= '0;
      di_vector_r    <= 1'b0;
      handler_r      <= 1'b0;
      estatus_mode_r <= 1'b0;
      eseq_r         <= '0;
      irq_age_r      <= '0;
      rti_age_r      <= '0;
    end else begin
      irq_age_r <= {irq_age_r[1:0], i_irq};
      rti_age_r <= {rti_age_r[COMMIT_AGE-2:0], su_issue && di_op_r == OP_RTI};
      if (suspend) begin
        di_valid_r     <= 1'b0;
        handler_r      <= 1'b1;
        estatus_mode_r <= loose;
        eseq_r         <= eseq_now;
      end else if (!di_valid_r || su_issue) begin
        di_valid_r  <= i_new_valid;
        di_op_r     <= i_new_op;
        di_kernel_r <= small_kernel(i_new_kernel);
        di_vector_r <= i_new_vector;
      end
      if (rti_age_r[COMMIT_AGE-1]) handler_r <= 1'b0;
    end
  end

  // ===========================================================================
  // Program and environment rules
  // ===========================================================================

  // No packet traps, an interrupt is taken only outside a handler and away
  // from an rti, an rti issues only in a handler with its state saved, and an
  // ibpf never finds four requests queued. A vector slot issues in tight mode.
  always_comb begin
    if (i_rst_n) begin
      assume (!(di_clean && (coupling_trap || overwrite_trap || handler_trap || bcq_short)));
      assume (!seq_dec_trap_valid);
      assume (!i_irq || (!handler_r && irq_age_r == '0 && rti_age_r == '0));
      assume (!(di_valid_r && di_op_r == OP_RTI && (!handler_r || rti_age_r != '0)));
      assume (!(di_valid_r && di_vector_r && loose));
      assume (!(su_issue && di_op_r == OP_IBPF
          && u_couple.u_ibuf.queue_count_r >= 3'(PREFETCH_QUEUE)));
      assume (i_new_op <= OP_RTI);
    end
  end

  // Fetch takes the block of the engine's packet in any cycle it chooses
  assign imem_grant = imem_valid && !i_fetch_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) grant_age_r <= '0;
    else grant_age_r <= {grant_age_r[IMEM_RD_LATENCY-2:0], imem_grant};
  end

  always_comb begin
    trig_req             = '0;
    trig_req.valid       = i_trig_start;
    trig_req.kernel      = small_kernel(i_trig_kernel);
    trig_prefetch        = '0;
    trig_prefetch.valid  = i_trig_prefetch;
    trig_prefetch.kernel = small_kernel(i_prefetch_kernel);
  end

  assign seq_rd_data[0] = '0;
  assign seq_rd_data[1] = '0;

  // ===========================================================================
  // Design
  // ===========================================================================

  mvd_couple #(
      .LANES(4)
  ) u_couple (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_di_clean          (di_clean),
      .i_op_start_l        (di_valid_r && di_op_r == OP_START_L),
      .i_op_wait           (di_valid_r && di_op_r == OP_WAIT),
      .i_op_vrel           (di_valid_r && di_op_r == OP_VREL),
      .i_op_ibpf           (di_valid_r && di_op_r == OP_IBPF),
      .i_op_rti            (di_valid_r && di_op_r == OP_RTI),
      .i_di_kernel         (di_kernel_r),
      .i_di_pushes         (2'd0),
      .i_di_pops           (3'd0),
      .i_su_issue          (su_issue),
      .i_su_vec_issue      (su_issue && di_vector_r),
      .i_su_dec_trap       (su_trap),
      .o_loose             (loose),
      .o_hold              (hold),
      .o_bcq_short         (bcq_short),
      .o_coupling_trap     (coupling_trap),
      .o_overwrite_trap    (overwrite_trap),
      .o_handler_trap      (handler_trap),
      .o_bcq_word          (bcq_word),
      .o_seq_rd_idx        (seq_rd_idx),
      .i_seq_rd_data       (seq_rd_data),
      .i_va_half           (8'h0F),
      .i_mcfg              (MCFG_16X16),
      .i_bpush_valid       (1'b0),
      .i_bpush_data        ('0),
      .i_csr_wr            ('0),
      .i_csr_rd_addr       ('0),
      .o_csr_rd_data       (csr_rd_data),
      .i_block             (block),
      .i_flush             (1'b0),
      .i_suspend           (suspend),
      .i_kill              (1'b0),
      .i_rti_commit        (rti_age_r[COMMIT_AGE-1]),
      .i_handler           (handler_r),
      .i_estatus_mode      (estatus_mode_r),
      .i_eseq              (eseq_r),
      .o_seq_dec_trap_valid(seq_dec_trap_valid),
      .o_seq_dec_trap_cause(seq_dec_trap_cause),
      .o_running           (running),
      .o_suspended         (suspended),
      .o_eseq_now          (eseq_now),
      .o_seq_vec           (seq_vec),
      .o_bpop_wr_spec      (bpop_wr_spec),
      .o_bpop_wr           (bpop_wr),
      .o_trace_issue       (trace_issue),
      .o_imem_valid        (imem_valid),
      .o_imem_pc           (imem_pc),
      .i_imem_grant        (imem_grant),
      .i_imem_rvalid       (grant_age_r[IMEM_RD_LATENCY-1]),
      .i_imem_rdata        ('0),
      .i_trig_req          (trig_req),
      .o_trig_rsp          (trig_rsp),
      .i_trig_armed        (i_trig_armed),
      .i_trig_prefetch     (trig_prefetch),
      .o_hold_cause        (hold_cause),
      .o_seq_head_valid    (seq_head_valid),
      .o_seq_head_pc       (seq_head_pc)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================

  // Section 3.5: the kernel of a held start_l or a resumed kernel waits for
  // its copy in at most BOUND free cycles, counted while trap control blocks
  // no issue and no ibpf or trigger prefetch is accepted
  logic             held_wait;
  logic             resume_wait;
  logic             free;
  logic             restart;
  logic [BOUND-1:0] wait_r;

  assign held_wait = di_clean && di_op_r == OP_START_L && !u_couple.resident[LOOKUP_DISPATCH]
      && !running && !suspended && !trig_rsp.start_ok;
  assign resume_wait = running && u_couple.u_seq.need_resident_r
      && !u_couple.resident[LOOKUP_SEQUENCER];
  assign free = !(imem_valid && i_fetch_busy);
  assign restart = !(held_wait || resume_wait) || block || (su_issue && di_op_r == OP_IBPF)
      || u_couple.req_accept[PF_TRIGGER];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) wait_r <= '0;
    else if (free) wait_r <= {wait_r[BOUND-2:0], 1'b1};
  end

  a_wait_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restart || !free || !wait_r[BOUND-1]);

  // A resumed kernel issues its next packet 2 cycles after the first cycle in
  // which it is resident, unless trap control blocks issue in between
  logic       resident_again;
  logic [1:0] resident_age_r;

  assign resident_again = running && u_couple.u_seq.need_resident_r
      && u_couple.resident[LOOKUP_SEQUENCER] && !suspend;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) resident_age_r <= '0;
    else resident_age_r <= {resident_age_r[0] && !block, resident_again};
  end

  a_resume_when_resident :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !resident_age_r[1] || block || trace_issue.valid);

  // A held start_l issues in the first cycle in which its kernel is resident
  a_start_l_when_resident :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(di_clean && di_op_r == OP_START_L && u_couple.resident[LOOKUP_DISPATCH] && !running
      && !suspended && !trig_rsp.start_ok) || su_issue);

  // The waits that the bound covers are reached
  c_resume_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) resume_wait && wait_r[3]);

  c_held_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) held_wait && wait_r[3]);

endmodule
