// -----------------------------------------------------------------------------
// mvd_couple_formal.sv
// Issue-order harness of the front end and coupling control
// -----------------------------------------------------------------------------

// Every SU packet and every kernel packet must issue once and in order, for
// any program of the free IMEM rows, with an interrupt line and a trigger
// start free in every cycle. The reference streams follow the programming
// model alone. The lane array and memories play no part in issue and are
// left out, so the harness has no lane count.
module mvd_couple_formal
  import mvd_pkg::*;
  import mvd_couple_formal_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_irq,
    input logic i_trig_start,
    input logic i_trig_prefetch,
    input logic i_trig_armed
);

  // ===========================================================================
  // Nets
  // ===========================================================================

  logic start, stop, entry_valid, restore, kill;
  pc_t entry_pc;
  logic issue, branch_valid, halt_stop, setup_valid, setup_lid;
  pc_t branch_pc, setup_start, setup_end;
  logic [LOOP_COUNT_W-1:0] setup_count;
  logic                    di_valid;
  pc_t di_pc, di_next_pc, next_pc;
  logic [PACKET_W-1:0] di_packet;
  logic [WORD_W-1:0] loop_csr_rd_data, core_csr_rd_data, couple_csr_rd_data;
  csr_addr_t csr_rd_addr;
  csr_wr_t csr_wr, csr_wr_spec;
  logic imem_grant, imem_rvalid;
  logic [PACKET_W-1:0] imem_rdata;
  logic                block;
  pc_t                 epc;
  logic dec_trap_valid, rti_commit;
  trap_cause_e dec_trap_cause;
  logic        su_valid;
  pc_t         su_pc;
  slot_word_t su_s0, su_s1, su_sls;
  logic                          ctl_wr_valid;
  logic         [SREG_IDX_W-1:0] ctl_wr_idx;
  logic         [    WORD_W-1:0] ctl_wr_data;
  logic         [SREG_IDX_W-1:0] rd_idx       [4];
  logic         [    WORD_W-1:0] rd_data      [4];
  vec_issue_t                    vec_issue;
  trace_issue_t                  trace_su;
  trace_issue_t                  trace_seq;
  trace_csr_t                    trace_csr0;
  trace_trap_t                   trace_trap;
  logic halted, running, halt_pc_valid, trap_valid;
  pc_t halt_pc, trap_pc;
  logic [TRAP_CAUSE_W-1:0] trap_cause;
  logic [      WORD_W-1:0] trap_tval;
  logic                    irq_ack;
  logic [TRAP_CAUSE_W-1:0] irq_ack_line;
  logic csr_active, csr_window, csr_precise;

  logic di_clean, op_start_l, op_wait, op_vrel, op_ibpf, op_rti;
  kdesc_t       di_kernel;
  logic   [1:0] di_pushes;
  logic   [2:0] di_pops;
  logic loose, cpl_hold, bcq_short, coupling_trap, overwrite_trap, handler_trap;
  logic [    WORD_W-1:0] bcq_word   [BCQ_HEAD_WORDS];
  logic [SREG_IDX_W-1:0] seq_rd_idx [             2];
  logic [    WORD_W-1:0] seq_rd_data[             2];
  logic seq_dec_trap_valid, seq_busy, seq_suspended, flush, suspend, handler, estatus_mode;
  logic        seq_change;
  trap_cause_e seq_dec_trap_cause;
  logic [ESEQ_W-1:0] eseq_now, eseq;
  vec_issue_t seq_vec;
  csr_wr_t bpop_wr_spec, bpop_wr;
  trig_cmd_t trig_cmd;
  trig_req_t trig_req;
  trig_req_t trig_prefetch;
  trig_rsp_t trig_rsp;
  logic pf_valid, pf_grant, pf_rvalid;
  logic [HOLD_CAUSES-1:0] hold_cause;
  pc_t                    pf_pc;
  logic [   PACKET_W-1:0] pf_rdata;
  logic                   seq_head_valid;
  pc_t                    seq_head_pc;

  // ===========================================================================
  // Program
  // ===========================================================================

  // The rows and the trigger kernel hold their initial value, which the
  // solver chooses, for the whole proof. The IMEM and I-Buff stand-ins read
  // the rows by name.
  logic [     KIND_W-1:0] program_kind_r [ROWS];
  arg_t                   program_arg_r  [ROWS];
  arg_t                   program_trig_r;

  always_ff @(posedge i_clk) begin
    program_kind_r <= program_kind_r;
    program_arg_r  <= program_arg_r;
    program_trig_r <= program_trig_r;
  end

  function automatic kind_e kind_at(pc_t pc);
    return kind_e'(program_kind_r[pc[ROW_W-1:0]]);
  endfunction

  function automatic arg_t arg_at(pc_t pc);
    return program_arg_r[pc[ROW_W-1:0]];
  endfunction

`ifdef RESUME_PROGRAM
  // A program of fixed shape that reaches a kernel's suspension and resume
  // within the depth: a start_l of a one-packet kernel in row 4 of block 1,
  // which the trigger unit may also prefetch and start, two free rows, a
  // wait, and a handler that is a single rti. The interrupt and the trigger
  // inputs stay free.
  localparam arg_t RESUME_KERNEL = {1'b1, 2'd0, 4'd4};

  always_comb begin
    assume (program_trig_r == RESUME_KERNEL);
    for (int row = 0; row < ROWS; row++) begin
      case (row)
        0: assume (program_kind_r[row] == KIND_RTI);
        4: assume (program_kind_r[row] == KIND_VECTOR);
        8: assume (program_kind_r[row] == KIND_START_L && program_arg_r[row] == RESUME_KERNEL);
        9, 10: ;
        11: assume (program_kind_r[row] == KIND_WAIT);
        default: assume (program_kind_r[row] == KIND_SCALAR);
      endcase
    end
  end
`endif

  // ===========================================================================
  // Environment
  // ===========================================================================

  // The proof starts with one reset cycle, and the core runs from the cycle
  // after it
  logic                  first_r = 1'b1;
  logic                  run_sent_r;
  logic                  irq_pending_r;
  logic [COMMIT_AGE-1:0] bpush_age_r;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r)
      assume (!i_rst_n);
      else assume (i_rst_n);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_sent_r    <= 1'b0;
      irq_pending_r <= 1'b0;
    end else begin
      run_sent_r <= 1'b1;
      if (irq_ack) irq_pending_r <= 1'b0;
      else if (i_irq) irq_pending_r <= 1'b1;
    end
  end

  // A bpush commits 4 cycles after it issues, as the scalar unit does it.
  // The word itself plays no part in issue.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || kill) bpush_age_r <= '0;
    else bpush_age_r <= {bpush_age_r[COMMIT_AGE-2:0], issue && di_pushes != '0};
  end

  // A due trigger entry and an arming prefetch may come in any cycle
  always_comb begin
    trig_req             = '0;
    trig_req.valid       = i_trig_start;
    trig_req.kernel      = kernel_of(program_trig_r);
    trig_prefetch        = '0;
    trig_prefetch.valid  = i_trig_prefetch;
    trig_prefetch.kernel = kernel_of(program_trig_r);
  end

  // No packet of the program reads a scalar register
  for (genvar k = 0; k < 4; k++) begin : g_rd
    assign rd_data[k] = '0;
  end

  // The core starts with IE set, as after an earlier run that set IE and
  // halted, so that an interrupt can be taken from the first packet on. The
  // write takes the CSR port in the cycle of the run request, in which
  // nothing commits.
  csr_wr_t csr_wr_core;

  always_comb begin
    csr_wr_core = csr_wr;
    if (i_rst_n && !run_sent_r) begin
      csr_wr_core       = '0;
      csr_wr_core.valid = 1'b1;
      csr_wr_core.addr  = CSR_STATUS;
      csr_wr_core.data  = WORD_W'(1) << STATUS_IE;
    end
  end

  assign seq_rd_data[0] = rd_data[2];
  assign seq_rd_data[1] = rd_data[3];

  // ===========================================================================
  // Design
  // ===========================================================================

  mvd_fetch u_fetch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (start),
      .i_start_pc    (PC_W'(START_PC)),
      .i_stop        (stop),
      .i_entry_valid (entry_valid),
      .i_entry_pc    (entry_pc),
      .i_restore     (restore),
      .i_kill        (kill),
      .i_issue       (issue),
      .i_branch_valid(branch_valid),
      .i_branch_pc   (branch_pc),
      .i_halt_stop   (halt_stop),
      .i_setup_valid (setup_valid),
      .i_setup_lid   (setup_lid),
      .i_setup_start (setup_start),
      .i_setup_end   (setup_end),
      .i_setup_count (setup_count),
      .o_di_valid    (di_valid),
      .o_di_pc       (di_pc),
      .o_di_packet   (di_packet),
      .o_di_next_pc  (di_next_pc),
      .o_next_pc     (next_pc),
      .i_csr_rd_addr (csr_rd_addr),
      .o_csr_rd_data (loop_csr_rd_data),
      .i_csr_wr      (csr_wr),
      .i_pf_valid    (pf_valid),
      .i_pf_pc       (pf_pc),
      .o_pf_grant    (pf_grant),
      .o_pf_rvalid   (pf_rvalid),
      .o_pf_rdata    (pf_rdata),
      .i_imem_req    ('0),
      .o_imem_grant  (imem_grant),
      .o_imem_rvalid (imem_rvalid),
      .o_imem_rdata  (imem_rdata)
  );

  mvd_dispatch u_dispatch (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_di_valid        (di_valid),
      .i_di_pc           (di_pc),
      .i_di_packet       (di_packet),
      .o_issue           (issue),
      .o_branch_valid    (branch_valid),
      .o_branch_pc       (branch_pc),
      .o_halt_stop       (halt_stop),
      .o_setup_valid     (setup_valid),
      .o_setup_lid       (setup_lid),
      .o_setup_start     (setup_start),
      .o_setup_end       (setup_end),
      .o_setup_count     (setup_count),
      .i_block           (block),
      .i_epc             (epc),
      .i_kill            (kill),
      .o_dec_trap_valid  (dec_trap_valid),
      .o_dec_trap_cause  (dec_trap_cause),
      .o_rti_commit      (rti_commit),
      .o_su_valid        (su_valid),
      .o_su_pc           (su_pc),
      .o_su_s0           (su_s0),
      .o_su_s1           (su_s1),
      .o_su_sls          (su_sls),
      .o_ctl_wr_valid    (ctl_wr_valid),
      .o_ctl_wr_idx      (ctl_wr_idx),
      .o_ctl_wr_data     (ctl_wr_data),
      .o_rd_idx          (rd_idx),
      .i_rd_data         (rd_data),
      .i_pred            (8'h01),
      .o_vec_issue       (vec_issue),
      .i_va_half         (8'h0F),
      .i_mcfg            (MCFG_16X16),
      .o_di_clean        (di_clean),
      .o_op_start_l      (op_start_l),
      .o_op_wait         (op_wait),
      .o_op_vrel         (op_vrel),
      .o_op_ibpf         (op_ibpf),
      .o_op_rti          (op_rti),
      .o_di_kernel       (di_kernel),
      .o_di_pushes       (di_pushes),
      .o_di_pops         (di_pops),
      .i_loose           (loose),
      .i_cpl_hold        (cpl_hold),
      .i_bcq_short       (bcq_short),
      .i_coupling_trap   (coupling_trap),
      .i_overwrite_trap  (overwrite_trap),
      .i_handler_trap    (handler_trap),
      .i_bcq_word        (bcq_word),
      .i_seq_rd_idx      (seq_rd_idx),
      .o_trig_cmd        (trig_cmd),
      .o_csr_rd_addr     (csr_rd_addr),
      .i_csr_rd_data     (couple_csr_rd_data),
      .i_core_csr_rd_data(core_csr_rd_data),
      .i_loop_csr_rd_data(loop_csr_rd_data),
      .o_csr_wr_spec     (csr_wr_spec),
      .o_csr_wr          (csr_wr),
      .o_trace_issue     (trace_su),
      .o_trace_csr0      (trace_csr0)
  );

  mvd_csr u_csr (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_issue             (issue),
      .i_issue_pc          (di_pc),
      .i_dec_trap_valid    (dec_trap_valid),
      .i_dec_trap_cause    (dec_trap_cause),
      .i_halt_op           (halt_stop),
      .i_rti_issue         (issue && op_rti),
      .i_rti_commit        (rti_commit),
      .o_block             (block),
      .o_epc               (epc),
      .i_csr_rd_addr       (csr_rd_addr),
      .o_csr_rd_data       (core_csr_rd_data),
      .i_csr_wr_spec       (csr_wr_spec),
      .i_csr_wr            (csr_wr_core),
      .i_next_pc           (next_pc),
      .o_start             (start),
      .o_stop              (stop),
      .o_entry_valid       (entry_valid),
      .o_entry_pc          (entry_pc),
      .o_restore           (restore),
      .o_kill              (kill),
      .i_trap_su           ('0),
      .i_trap_vmem         ('0),
      .i_run_req           (i_rst_n && !run_sent_r),
      .i_step_req          (1'b0),
      .i_halt_req          (1'b0),
      .i_break_req         (1'b0),
      .i_watch_req         (1'b0),
      .i_trap_halt         (1'b1),
      .o_halted            (halted),
      .o_running           (running),
      .o_halt_pc_valid     (halt_pc_valid),
      .o_halt_pc           (halt_pc),
      .o_trap_valid        (trap_valid),
      .o_trap_cause        (trap_cause),
      .o_trap_pc           (trap_pc),
      .o_trap_tval         (trap_tval),
      .i_seq_dec_trap_valid(seq_dec_trap_valid),
      .i_seq_dec_trap_cause(seq_dec_trap_cause),
      .i_vec_issue         (vec_issue.valid || seq_vec.valid),
      .i_mode              (loose),
      .i_seq_busy          (seq_busy),
      .i_suspended         (seq_suspended),
      .i_seq_change        (seq_change),
      .i_trig_claim        (trig_rsp.start_ok),
      .i_trig_cancelled    (trig_rsp.cancelled),
      .i_eseq_now          (eseq_now),
      .o_flush             (flush),
      .o_suspend           (suspend),
      .o_handler           (handler),
      .o_estatus_mode      (estatus_mode),
      .o_eseq              (eseq),
      .i_irq_req           (irq_pending_r),
      .i_irq_line          ('0),
      .o_irq_ack           (irq_ack),
      .o_irq_ack_line      (irq_ack_line),
      .o_trace_trap        (trace_trap),
      .o_active            (csr_active),
      .o_window            (csr_window),
      .o_precise           (csr_precise)
  );

  mvd_couple u_couple (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_di_clean          (di_clean),
      .i_op_start_l        (op_start_l),
      .i_op_wait           (op_wait),
      .i_op_vrel           (op_vrel),
      .i_op_ibpf           (op_ibpf),
      .i_op_rti            (op_rti),
      .i_di_kernel         (di_kernel),
      .i_di_pushes         (di_pushes),
      .i_di_pops           (di_pops),
      .i_su_issue          (issue),
      .i_su_vec_issue      (vec_issue.valid),
      .i_su_dec_trap       (dec_trap_valid),
      .o_loose             (loose),
      .o_hold              (cpl_hold),
      .o_bcq_short         (bcq_short),
      .o_coupling_trap     (coupling_trap),
      .o_overwrite_trap    (overwrite_trap),
      .o_handler_trap      (handler_trap),
      .o_bcq_word          (bcq_word),
      .o_seq_rd_idx        (seq_rd_idx),
      .i_seq_rd_data       (seq_rd_data),
      .i_va_half           (8'h0F),
      .i_mcfg              (MCFG_16X16),
      .i_bpush_valid       (bpush_age_r[COMMIT_AGE-1]),
      .i_bpush_data        ('0),
      .i_csr_wr            (csr_wr),
      .i_csr_rd_addr       (csr_rd_addr),
      .o_csr_rd_data       (couple_csr_rd_data),
      .i_block             (block),
      .i_flush             (flush),
      .i_suspend           (suspend),
      .i_kill              (kill),
      .i_rti_commit        (rti_commit),
      .i_handler           (handler),
      .i_estatus_mode      (estatus_mode),
      .i_eseq              (eseq),
      .o_seq_dec_trap_valid(seq_dec_trap_valid),
      .o_seq_dec_trap_cause(seq_dec_trap_cause),
      .o_running           (seq_busy),
      .o_suspended         (seq_suspended),
      .o_seq_change        (seq_change),
      .o_eseq_now          (eseq_now),
      .o_seq_vec           (seq_vec),
      .o_bpop_wr_spec      (bpop_wr_spec),
      .o_bpop_wr           (bpop_wr),
      .o_trace_issue       (trace_seq),
      .o_imem_valid        (pf_valid),
      .o_imem_pc           (pf_pc),
      .i_imem_grant        (pf_grant),
      .i_imem_rvalid       (pf_rvalid),
      .i_imem_rdata        (pf_rdata),
      .i_trig_req          (trig_req),
      .o_trig_rsp          (trig_rsp),
      .i_trig_armed        (i_trig_armed),
      .i_trig_prefetch     (trig_prefetch),
      .o_hold_cause        (hold_cause),
      .o_seq_head_valid    (seq_head_valid),
      .o_seq_head_pc       (seq_head_pc)
  );

  // ===========================================================================
  // Reference streams
  // ===========================================================================

  // Written from the programming model, sections 4.5, 5 and 6.2: the SU
  // follows its loops, rti and interrupt entry, and the kernel stream starts
  // at a start_l or trigger claim, follows the sequencer loops, and is
  // suspended at an entry and resumed by rti from ESEQ. The reference's ESEQ
  // is the one that the entry wrote, because no packet kind writes ESEQ
  // (a_eseq_from_entry).
  localparam logic [1:0] K_IDLE = 2'd0;
  localparam logic [1:0] K_RUN = 2'd1;
  localparam logic [1:0] K_SUSPEND = 2'd2;

  logic                             loose_r;
  pc_t                              su_expect_r;
  loop_ref_t                        lp_inner_r;
  loop_ref_t                        lp_outer_r;
  pc_t                              epc_r;
  logic                             estatus_loose_r;
  logic                             eseq_valid_r;
  kdesc_t                           eseq_kernel_r;
  pc_t                              eseq_pc_r;
  logic       [                1:0] kernel_state_r;
  kdesc_t                           kernel_r;
  pc_t                              kernel_expect_r;
  pc_t                              kernel_last_r;
  loop_ref_t                        slp_inner_r;
  loop_ref_t                        slp_outer_r;
  logic       [START_L_LATENCY-1:0] trig_age_r;
  logic       [START_L_LATENCY-1:0] claim_age_r;
  logic       [                2:0] entry_age_r;

  kind_e                            su_kind;
  arg_t                             su_arg;
  kind_e                            kernel_kind;
  arg_t                             kernel_arg;
  loop_step_t                       su_step;
  loop_step_t                       kernel_step;
  logic                             trig_claim;
  logic                             trig_cancel;
  logic                             su_start_l;
  logic                             su_rti;
  logic                             rti_ends_kernel;

  assign su_kind = kind_at(su_expect_r);
  assign su_arg = arg_at(su_expect_r);
  assign kernel_kind = kind_at(kernel_expect_r);
  assign kernel_arg = arg_at(kernel_expect_r);
  assign su_step = loop_issue(
      lp_inner_r, lp_outer_r, su_expect_r, su_kind == KIND_RTI, su_kind == KIND_LOOP, su_arg
  );
  assign kernel_step = loop_issue(
      slp_inner_r, slp_outer_r, kernel_expect_r, 1'b0, kernel_kind == KIND_LOOP, kernel_arg
  );
  assign su_start_l = issue && su_kind == KIND_START_L;
  assign su_rti = issue && su_kind == KIND_RTI;

  // Programming model, section 6.2: a running kernel survives only an rti
  // into loose mode with the ESEQ valid bit clear. A kernel that a trigger
  // claims in the rti's cycle counts as running.
  assign rti_ends_kernel = su_rti && (kernel_state_r == K_RUN || trig_claim)
      && (!estatus_loose_r || eseq_valid_r);

  // The claim of a due trigger is the design's decision, because residency
  // depends on the copy timing. Its first packet is due 2 cycles later, and
  // the start is cancelled if issue is blocked then.
  assign trig_claim = trig_rsp.start_ok;
  assign trig_cancel = trig_age_r[START_L_LATENCY-1] && block;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loose_r         <= 1'b0;
      su_expect_r     <= PC_W'(START_PC);
      lp_inner_r      <= '0;
      lp_outer_r      <= '0;
      epc_r           <= '0;
      estatus_loose_r <= 1'b0;
      eseq_valid_r    <= 1'b0;
      eseq_kernel_r   <= '0;
      eseq_pc_r       <= '0;
      kernel_state_r  <= K_IDLE;
      kernel_r        <= '0;
      kernel_expect_r <= '0;
      kernel_last_r   <= '0;
      slp_inner_r     <= '0;
      slp_outer_r     <= '0;
      trig_age_r      <= '0;
      claim_age_r     <= '0;
      entry_age_r     <= '0;
    end else begin
      trig_age_r <= rti_ends_kernel ? '0 : {trig_age_r[START_L_LATENCY-2:0], trig_claim};
      claim_age_r <= rti_ends_kernel ? '0 : {claim_age_r[START_L_LATENCY-2:0], trig_claim || su_start_l};
      entry_age_r <= {entry_age_r[1:0], irq_ack};

      // Interrupt entry between packets
      if (irq_ack) begin
        epc_r           <= su_expect_r;
        estatus_loose_r <= loose_r;
        eseq_valid_r    <= kernel_state_r != K_IDLE;
        eseq_kernel_r   <= kernel_r;
        eseq_pc_r       <= kernel_expect_r;
        loose_r         <= 1'b0;
        su_expect_r     <= PC_W'(HANDLER_PC);
        if (kernel_state_r == K_RUN) kernel_state_r <= K_SUSPEND;
      end

      // Kernel packet
      if (trace_seq.valid) begin
        kernel_expect_r <= kernel_step.next;
        slp_inner_r     <= kernel_step.inner;
        slp_outer_r     <= kernel_step.outer;
        if (kernel_expect_r == kernel_last_r && kernel_step.next == kernel_expect_r + PC_W'(1)) begin
          kernel_state_r <= K_IDLE;
        end
      end

      if (trig_cancel) kernel_state_r <= K_IDLE;

      // Trigger claim
      if (trig_claim) begin
        kernel_state_r  <= K_RUN;
        kernel_r        <= kernel_of(program_trig_r);
        kernel_expect_r <= kernel_of(program_trig_r).start;
        kernel_last_r   <= kernel_last(kernel_of(program_trig_r));
      end

      // SU packet
      if (issue) begin
        su_expect_r <= su_step.next;
        lp_inner_r  <= su_step.inner;
        lp_outer_r  <= su_step.outer;
        case (su_kind)
          KIND_START_L: begin
            loose_r         <= 1'b1;
            kernel_state_r  <= K_RUN;
            kernel_r        <= kernel_of(su_arg);
            kernel_expect_r <= kernel_of(su_arg).start;
            kernel_last_r   <= kernel_last(kernel_of(su_arg));
          end
          KIND_VREL: loose_r <= 1'b1;
          KIND_WAIT: loose_r <= 1'b0;
          KIND_RTI: begin
            su_expect_r <= epc_r;
            loose_r     <= estatus_loose_r;
            if (estatus_loose_r && eseq_valid_r) begin
              kernel_state_r  <= K_RUN;
              kernel_r        <= eseq_kernel_r;
              kernel_expect_r <= eseq_pc_r;
              kernel_last_r   <= kernel_last(eseq_kernel_r);
            end else if (estatus_loose_r && kernel_state_r == K_SUSPEND) begin
              kernel_state_r <= K_IDLE;
            end else if (rti_ends_kernel) begin
              kernel_state_r <= K_IDLE;
            end
          end
          default:   ;
        endcase
      end
    end
  end

  // ===========================================================================
  // Program rules
  // ===========================================================================

  // Packets that trap are outside the property, because the trap cancels
  // packets that have issued and the core then halts
  always_comb begin
    if (i_rst_n) assume (!dec_trap_valid && !seq_dec_trap_valid);
  end

  // Programming model, section 4.5: a loop must not rewrite an active loop
  // whose END is one of its next two packets. Coupling datasheet, section
  // 4.4: a sequencer loop lies inside its kernel. Section 3.2: an ibpf must
  // not issue while four requests are queued.
  always_comb begin
    if (i_rst_n && issue && su_kind == KIND_LOOP) begin
      assume (loop_rule_ok(lp_inner_r, lp_outer_r, su_expect_r, su_arg));
    end
    if (i_rst_n && trace_seq.valid && kernel_kind == KIND_LOOP) begin
      assume (loop_rule_ok(slp_inner_r, slp_outer_r, kernel_expect_r, kernel_arg));
      assume (kernel_expect_r + PC_W'(loop_end_offset(kernel_arg)) <= kernel_last_r);
    end
    if (i_rst_n && issue && su_kind == KIND_IBPF) begin
      assume (u_couple.u_ibuf.queue_count_r < 3'(PREFETCH_QUEUE));
    end
  end

  // Programming model, section 6.2: an rti must issue with IE clear. A line
  // taken before its commit would write the ESTATUS that it restores.
  always_comb begin
    if (i_rst_n && issue && su_kind == KIND_RTI) assume (!u_csr.status_ie_r);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic su_in_order;
  logic kernel_in_order;
  logic kernel_state_agrees;
  logic mode_agrees;
  logic epc_is_next;
  logic rti_returns;
  logic trigger_when_idle;
  logic start_latency;
  logic handler_latency;
  logic head_stuck;
  logic head_on_running;
  logic eseq_from_entry;

  assign su_in_order = !issue || di_pc == su_expect_r;
  assign kernel_in_order = !trace_seq.valid || (kernel_state_r == K_RUN
      && trace_seq.pc == kernel_expect_r);
  assign kernel_state_agrees = seq_busy == (kernel_state_r == K_RUN)
      && seq_suspended == (kernel_state_r == K_SUSPEND);
  assign mode_agrees = loose == loose_r;
  assign epc_is_next = !irq_ack || trace_trap.pc == su_expect_r;
  assign rti_returns = !su_rti || branch_pc == epc_r;
  assign trigger_when_idle = !trig_claim || (loose_r && kernel_state_r == K_IDLE);

  // A first packet that pops an empty queue is held, so it is not timed. An
  // rti that ends the kernel in the due cycle discards a packet that has a
  // decode cause, which no trap then excludes from the proof.
  assign start_latency = !claim_age_r[START_L_LATENCY-1] || block || trace_seq.valid
      || kernel_kind == KIND_BPOP
      || (rti_ends_kernel && !(kernel_kind inside {KIND_NOP, KIND_VECTOR, KIND_LOOP}));
  // The handler's first packet reaches DI unblocked 3 cycles after the entry,
  // and issues then unless it is a start_l or wait that holds
  assign handler_latency = !entry_age_r[2] || (di_valid && di_pc == PC_W'(HANDLER_PC) && !block
      && (issue || su_kind inside {KIND_START_L, KIND_WAIT}));

  // Coupling datasheet, section 3.5: a request at the head that neither reads
  // nor is dropped waits only on a running kernel that has its copy
  assign head_stuck = u_couple.u_ibuf.queue_count_r != '0 && !pf_valid
      && !u_couple.u_ibuf.head_drop;
  assign head_on_running = !head_stuck || (seq_busy && !u_couple.seq_refill);

  assign eseq_from_entry = !(csr_wr.valid && csr_wr.addr == CSR_ESEQ);

  a_su_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) su_in_order);

  a_kernel_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) kernel_in_order);

  a_kernel_state_agrees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) kernel_state_agrees);

  a_mode_agrees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mode_agrees);

  a_epc_is_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) epc_is_next);

  a_rti_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rti_returns);

  a_trigger_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trigger_when_idle);

  a_start_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_latency);

  a_handler_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) handler_latency);

  a_head_on_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_on_running);

  a_eseq_from_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) eseq_from_entry);

endmodule
