// -----------------------------------------------------------------------------
// mvd_couple_formal.sv
// Issue-order harness of the front end and coupling control
// -----------------------------------------------------------------------------

// Every SU packet and every kernel packet must issue exactly once and in
// order across start_l, wait, vrel, ibpf and interrupts with their handler
// and rti. The lane array and memories play no part in issue and are left
// out, so the harness has no lane count.
module mvd_couple_formal
  import mvd_pkg::*;
  import mvd_couple_formal_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_irq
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

  logic di_clean, op_start_l, op_wait, op_vrel, op_ibpf, op_rti;
  kdesc_t       di_kernel;
  logic   [1:0] di_pushes;
  logic   [2:0] di_pops;
  logic loose, cpl_hold, bcq_short, coupling_trap, overwrite_trap, handler_trap;
  logic [    WORD_W-1:0] bcq_word   [BCQ_HEAD_WORDS];
  logic [SREG_IDX_W-1:0] seq_rd_idx [             2];
  logic [    WORD_W-1:0] seq_rd_data[             2];
  logic seq_dec_trap_valid, seq_busy, seq_suspended, flush, suspend, handler, estatus_mode;
  trap_cause_e seq_dec_trap_cause;
  logic [ESEQ_W-1:0] eseq_now, eseq;
  vec_issue_t seq_vec;
  csr_wr_t bpop_wr_spec, bpop_wr;
  trig_cmd_t trig_cmd;
  trig_rsp_t trig_rsp;
  logic pf_valid, pf_grant, pf_rvalid;
  logic [HOLD_CAUSES-1:0] hold_cause;
  pc_t                    pf_pc;
  logic [   PACKET_W-1:0] pf_rdata;

  // ===========================================================================
  // Environment
  // ===========================================================================

  // The proof starts with one reset cycle, and the core runs from the cycle
  // after it
  logic                   first_r = 1'b1;
  logic                   run_sent_r;
  logic                   irq_pending_r;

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

  // Scalar register file stub: r1 enables interrupts
  for (genvar k = 0; k < 4; k++) begin : g_rd
    assign rd_data[k] = (rd_idx[k] == SREG_IDX_W'(REG_ONE)) ? WORD_W'(1) : '0;
  end

  assign seq_rd_data[0] = rd_data[2];
  assign seq_rd_data[1] = rd_data[3];

  // Programs whose packets trap are outside the property
  always_comb begin
    if (i_rst_n) assume (!dec_trap_valid && !seq_dec_trap_valid);
  end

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
      .i_rti_commit        (rti_commit),
      .o_block             (block),
      .o_epc               (epc),
      .i_csr_rd_addr       (csr_rd_addr),
      .o_csr_rd_data       (core_csr_rd_data),
      .i_csr_wr            (csr_wr),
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
      .o_trace_trap        (trace_trap)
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
      .i_bpush_valid       (1'b0),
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
      .i_trig_req          ('0),
      .o_trig_rsp          (trig_rsp),
      .i_trig_armed        (1'b0),
      .i_trig_prefetch     ('0),
      .o_hold_cause        (hold_cause)
  );

  // ===========================================================================
  // Reference streams
  // ===========================================================================

  // The SU reference follows straight-line code, the spin branch, interrupt
  // entry and rti. The kernel reference starts at a start_l and steps one
  // packet per issue up to the kernel's last packet.
  pc_t                        su_expect_r;
  pc_t                        su_resume_r;
  logic                       kernel_active_r;
  pc_t                        kernel_expect_r;
  pc_t                        kernel_last_r;
  logic [START_L_LATENCY-1:0] start_age_r;
  logic [                2:0] entry_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      su_expect_r     <= PC_W'(START_PC);
      su_resume_r     <= '0;
      kernel_active_r <= 1'b0;
      kernel_expect_r <= '0;
      kernel_last_r   <= '0;
      start_age_r     <= '0;
      entry_age_r     <= '0;
    end else begin
      start_age_r <= {start_age_r[START_L_LATENCY-2:0], issue && op_start_l};
      entry_age_r <= {entry_age_r[1:0], irq_ack};
      if (irq_ack) begin
        su_resume_r <= su_expect_r;
        su_expect_r <= PC_W'(HANDLER_PC);
      end else if (issue) begin
        if (op_rti) su_expect_r <= su_resume_r;
        else if (branch_valid) su_expect_r <= branch_pc;
        else su_expect_r <= di_pc + PC_W'(1);
      end
      if (issue && op_start_l) begin
        kernel_active_r <= 1'b1;
        kernel_expect_r <= di_kernel.start;
        kernel_last_r   <= di_kernel.start + PC_W'(kernel_size(di_kernel.count)) - PC_W'(1);
      end else if (trace_seq.valid) begin
        if (trace_seq.pc == kernel_last_r) kernel_active_r <= 1'b0;
        kernel_expect_r <= kernel_expect_r + PC_W'(1);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic su_in_order;
  logic kernel_in_order;
  logic kernel_state_agrees;
  logic epc_is_next;
  logic rti_returns;
  logic start_latency;
  logic handler_latency;

  assign su_in_order = !issue || di_pc == su_expect_r;
  assign kernel_in_order = !trace_seq.valid || (kernel_active_r && trace_seq.pc == kernel_expect_r);
  assign kernel_state_agrees = kernel_active_r == (seq_busy || seq_suspended);
  assign epc_is_next = !irq_ack || trace_trap.pc == su_expect_r;
  assign rti_returns = !(issue && op_rti) || branch_pc == su_resume_r;
  assign start_latency = !start_age_r[START_L_LATENCY-1] || block || trace_seq.valid;
  assign handler_latency = !entry_age_r[2] || (issue && di_pc == PC_W'(HANDLER_PC));

  a_su_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) su_in_order);

  a_kernel_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) kernel_in_order);

  a_kernel_state_agrees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) kernel_state_agrees);

  a_epc_is_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) epc_is_next);

  a_rti_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rti_returns);

  a_start_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_latency);

  a_handler_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) handler_latency);

endmodule
