// -----------------------------------------------------------------------------
// mvd_couple.sv
// Coupling control: modes, holds, sequencer, queue, I-Buff
// -----------------------------------------------------------------------------

module mvd_couple
  import mvd_pkg::*;
  import mvd_trace_pkg::*;
#(
    parameter int LANES = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // DI packet of dispatch
    input  logic                i_di_clean,
    input  logic                i_op_start_l,
    input  logic                i_op_wait,
    input  logic                i_op_vrel,
    input  logic                i_op_ibpf,
    input  logic                i_op_rti,
    input  kdesc_t              i_di_kernel,
    input  logic   [       1:0] i_di_pushes,
    input  logic   [       2:0] i_di_pops,
    input  logic                i_su_issue,
    input  logic                i_su_vec_issue,
    input  logic                i_su_dec_trap,
    output logic                o_loose,
    output logic                o_hold,
    output logic                o_bcq_short,
    output logic                o_coupling_trap,
    output logic                o_overwrite_trap,
    output logic                o_handler_trap,
    output logic   [WORD_W-1:0] o_bcq_word      [BCQ_HEAD_WORDS],

    // SRF reads of kernel packets through the V0 and V1 ports
    output logic  [SREG_IDX_W-1:0] o_seq_rd_idx [2],
    input  logic  [    WORD_W-1:0] i_seq_rd_data[2],
    input  logic  [  VA_COUNT-1:0] i_va_half,
    input  mcfg_e                  i_mcfg,

    // Pushes at commit and the queue registers
    input  logic                   i_bpush_valid,
    input  logic      [WORD_W-1:0] i_bpush_data,
    input  csr_wr_t                i_csr_wr,
    input  csr_addr_t              i_csr_rd_addr,
    output logic      [WORD_W-1:0] o_csr_rd_data,

    // Trap control
    input  logic                     i_block,
    input  logic                     i_flush,
    input  logic                     i_suspend,
    input  logic                     i_kill,
    input  logic                     i_rti_commit,
    input  logic                     i_handler,
    input  logic                     i_estatus_mode,
    input  logic        [ESEQ_W-1:0] i_eseq,
    output logic                     o_seq_dec_trap_valid,
    output trap_cause_e              o_seq_dec_trap_cause,
    output logic                     o_running,
    output logic                     o_suspended,
    output logic                     o_seq_change,
    output logic        [ESEQ_W-1:0] o_eseq_now,

    // Kernel packets to vector issue
    output vec_issue_t   o_seq_vec,
    output csr_wr_t      o_bpop_wr_spec,
    output csr_wr_t      o_bpop_wr,
    output trace_issue_t o_trace_issue,
    output trc_seq_t     o_trace_seq,

    // IMEM port of fetch
    output logic                o_imem_valid,
    output pc_t                 o_imem_pc,
    input  logic                i_imem_grant,
    input  logic                i_imem_rvalid,
    input  logic [PACKET_W-1:0] i_imem_rdata,

    // Trigger unit
    input  trig_req_t i_trig_req,
    output trig_rsp_t o_trig_rsp,
    input  logic      i_trig_armed,
    input  trig_req_t i_trig_prefetch,

    // Hold causes for the event counters
    output logic [HOLD_CAUSES-1:0] o_hold_cause,

    // Kernel packet next to issue, for the breakpoints
    output logic o_seq_head_valid,
    output pc_t  o_seq_head_pc
);

  // ===========================================================================
  // Nets
  // ===========================================================================

  localparam int VEC_BUSY_AGES = LONG_AGE - 1;
  localparam int ESEQ_VALID_BIT = PC_W;
  localparam int ESEQ_KERNEL_LSB = PC_W + 1;

  logic                       loose_r;
  logic   [VEC_BUSY_AGES-1:0] vec_busy_r;
  logic                       vec_quiet;

  logic                       running;
  logic                       suspended;
  kdesc_t                     seq_kernel;
  pc_t                        seq_next_pc;
  logic                       starved;
  logic                       seq_pop_hold;
  logic                       seq_refill;
  logic                       seq_issue;
  logic   [              2:0] seq_pops;

  logic                       req_valid      [  PF_SOURCES];
  kdesc_t                     req_kernel     [  PF_SOURCES];
  logic                       req_accept     [  PF_SOURCES];
  kdesc_t                     lookup         [IBUF_LOOKUPS];
  logic                       resident       [IBUF_LOOKUPS];
  logic                       queued         [IBUF_LOOKUPS];

  logic                       ibuf_rd_en;
  pc_t                        ibuf_rd_pc;
  logic   [     PACKET_W-1:0] ibuf_rd_packet;
  logic                       ibuf_rd_hit;
  logic   [  BCQ_COUNT_W-1:0] avail;
  logic   [  BCQ_COUNT_W-1:0] fill;

  logic                       start_ok;
  logic                       claim;
  logic                       kernel_end;
  logic                       resume;
  logic                       drop;
  kdesc_t                     eseq_kernel;
  pc_t                        eseq_pc;
  logic                       eseq_valid;

  assign eseq_pc     = i_eseq[PC_W-1:0];
  assign eseq_valid  = i_eseq[ESEQ_VALID_BIT];
  assign eseq_kernel = kdesc_t'(i_eseq[ESEQ_W-1:ESEQ_KERNEL_LSB]);

  // ===========================================================================
  // Mode and vector activity
  // ===========================================================================

  logic vec_issue_any;

  assign vec_issue_any = i_su_vec_issue || o_seq_vec.valid;
  assign vec_quiet     = vec_busy_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill) vec_busy_r <= '0;
    else vec_busy_r <= {vec_busy_r[VEC_BUSY_AGES-2:0], vec_issue_any};
  end

  // The mode changes at issue, so the next SU packet is checked against it.
  // Trap and interrupt entry return to tight mode for the handler.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) loose_r <= 1'b0;
    else if (i_flush || i_suspend) loose_r <= 1'b0;
    else if (i_su_issue && (i_op_start_l || i_op_vrel)) loose_r <= 1'b1;
    else if (i_su_issue && i_op_wait) loose_r <= 1'b0;
    else if (i_su_issue && i_op_rti) loose_r <= i_estatus_mode;
  end

  assign o_loose = loose_r;

  // ===========================================================================
  // Trigger start
  // ===========================================================================

  // The decision claims the sequencer in the same cycle, so a start_l or wait
  // in DI sees it busy
  assign lookup[LOOKUP_TRIGGER] = i_trig_req.kernel;
  assign start_ok = i_trig_req.valid && loose_r && !running && !suspended && vec_quiet
      && !i_handler && resident[LOOKUP_TRIGGER] && !i_block && !i_flush;

  // ===========================================================================
  // Dispatch decisions
  // ===========================================================================

  logic busy_valid;
  logic overlap_busy;
  logic seq_free;
  logic start_hold;
  logic wait_hold;
  logic push_full;
  logic push_waits_trigger;

  assign lookup[LOOKUP_DISPATCH] = i_di_kernel;
  assign busy_valid = running || suspended;
  assign overlap_busy = (busy_valid && kernel_overlap(
      i_di_kernel, seq_kernel
  )) || (start_ok && kernel_overlap(
      i_di_kernel, i_trig_req.kernel
  ));
  assign seq_free = !running && !suspended && !start_ok;

  assign start_hold = i_op_start_l && !(seq_free && resident[LOOKUP_DISPATCH]);
  assign wait_hold = i_op_wait && (running || start_ok || !vec_quiet);
  assign push_full = i_di_pushes != '0
      && (fill + BCQ_COUNT_W'(i_di_pushes)) > BCQ_COUNT_W'(BCQ_DEPTH);
  assign push_waits_trigger = loose_r && !running && !suspended && i_trig_armed;

  assign o_hold = start_hold || wait_hold || push_full;
  assign o_bcq_short = BCQ_COUNT_W'(i_di_pops) > avail;
  assign o_handler_trap = (i_op_start_l || i_op_vrel) && suspended;
  assign o_overwrite_trap = overlap_busy
      && (i_op_ibpf || (i_op_start_l && !resident[LOOKUP_DISPATCH]));

  // Neither side can move again: the SU waits for the sequencer while no
  // push in flight can serve its pop, or a full push has no kernel to drain it
  assign o_coupling_trap = ((start_hold || wait_hold) && starved)
      || (push_full && !running && !start_ok && !push_waits_trigger);

  // ===========================================================================
  // Sequencer commands
  // ===========================================================================

  assign claim = (i_su_issue && i_op_start_l) || start_ok;
  // An rti to tight mode ends a running kernel, so that only the SU issues
  // vector slots, and a kernel that a trigger claims in the same cycle counts
  // as running. A resume replaces it in the sequencer.
  assign resume = i_su_issue && i_op_rti && i_estatus_mode && eseq_valid;
  assign drop = i_su_issue && i_op_rti
      && (i_estatus_mode ? !eseq_valid && suspended : running || start_ok);

  mvd_seq #(
      .LANES(LANES)
  ) u_seq (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_claim         (claim),
      .i_claim_trigger (start_ok),
      .i_claim_kernel  (start_ok ? i_trig_req.kernel : i_di_kernel),
      .i_resume        (resume),
      .i_resume_kernel (eseq_kernel),
      .i_resume_pc     (eseq_pc),
      .i_drop          (drop),
      .i_rti_commit    (i_rti_commit),
      .i_flush         (i_flush),
      .i_suspend       (i_suspend),
      .i_kill          (i_kill),
      .i_block         (i_block),
      .o_rd_en         (ibuf_rd_en),
      .o_rd_pc         (ibuf_rd_pc),
      .i_rd_packet     (ibuf_rd_packet),
      .i_rd_hit        (ibuf_rd_hit),
      .i_resident      (resident[LOOKUP_SEQUENCER]),
      .i_queued        (queued[LOOKUP_SEQUENCER]),
      .o_pf_req        (req_valid[PF_SEQUENCER]),
      .o_pop_count     (seq_pops),
      .i_avail         (avail),
      .i_fill          (fill),
      .i_bcq_word      (o_bcq_word),
      .o_rd_idx        (o_seq_rd_idx),
      .i_rd_data       (i_seq_rd_data),
      .i_va_half       (i_va_half),
      .i_mcfg          (i_mcfg),
      .o_issue         (seq_issue),
      .o_vec           (o_seq_vec),
      .o_dec_trap_valid(o_seq_dec_trap_valid),
      .o_dec_trap_cause(o_seq_dec_trap_cause),
      .o_bpop_wr_spec  (o_bpop_wr_spec),
      .o_bpop_wr       (o_bpop_wr),
      .o_trace_issue   (o_trace_issue),
      .o_running       (running),
      .o_suspended     (suspended),
      .o_kernel        (seq_kernel),
      .o_next_pc       (seq_next_pc),
      .o_starved       (starved),
      .o_pop_hold      (seq_pop_hold),
      .o_refill        (seq_refill),
      .o_trig_started  (o_trig_rsp.started),
      .o_trig_cancelled(o_trig_rsp.cancelled),
      .o_kernel_end    (kernel_end),
      .o_head_valid    (o_seq_head_valid),
      .o_head_pc       (o_seq_head_pc),
      .o_trace         (o_trace_seq)
  );

  assign o_trig_rsp.start_ok = start_ok;
  assign o_running           = running;
  assign o_suspended         = suspended;
  // A precise trap undoes these, and trap control keeps the state before them
  assign o_seq_change        = (i_su_issue && i_op_start_l) || resume || drop || kernel_end;
  assign o_eseq_now          = busy_valid ? {seq_kernel, 1'b1, seq_next_pc} : '0;

  // ===========================================================================
  // I-Buff and prefetch
  // ===========================================================================

  logic start_l_absent;
  logic start_l_request;
  logic head_waits;
  logic unused_accept;

  // A held start_l asks for its kernel in every cycle in which the kernel is
  // neither resident nor on its way
  assign start_l_request = i_di_clean && i_op_start_l && !resident[LOOKUP_DISPATCH]
      && !queued[LOOKUP_DISPATCH] && !o_coupling_trap && !o_overwrite_trap && !o_handler_trap;

  // A trigger prefetch over the kernel of a held start_l is dropped while the
  // kernel is not resident
  assign start_l_absent = i_di_clean && i_op_start_l && !resident[LOOKUP_DISPATCH]
      && !o_coupling_trap && !o_overwrite_trap && !o_handler_trap;

  assign req_valid[PF_DISPATCH] = (i_su_issue && i_op_ibpf) || start_l_request;
  assign req_kernel[PF_DISPATCH] = i_di_kernel;
  assign req_kernel[PF_SEQUENCER] = seq_kernel;
  // An armed kernel that is resident or on its way is not copied again
  assign lookup[LOOKUP_PREFETCH] = i_trig_prefetch.kernel;
  assign req_valid[PF_TRIGGER]     = i_trig_prefetch.valid && !resident[LOOKUP_PREFETCH]
      && !queued[LOOKUP_PREFETCH];
  assign req_kernel[PF_TRIGGER] = i_trig_prefetch.kernel;
  assign lookup[LOOKUP_SEQUENCER] = seq_kernel;
  assign unused_accept = ^{req_accept[PF_DISPATCH], req_accept[PF_SEQUENCER],
                           req_accept[PF_TRIGGER], queued[LOOKUP_TRIGGER],
                           i_trig_req.entry, i_trig_prefetch.entry};

  // ===========================================================================
  // Hold causes
  // ===========================================================================

  logic hold_counted;
  logic su_held;

  // A cycle with a decode trap of either stream is a hold of neither. The SU
  // trap comes back from dispatch and feeds only the counters, so it closes
  // no loop through the coupling traps.
  assign hold_counted = !i_su_dec_trap && !o_seq_dec_trap_valid;
  assign su_held      = i_di_clean && hold_counted;

  always_comb begin
    o_hold_cause               = '0;
    o_hold_cause[HOLD_WAIT]    = su_held && wait_hold;
    o_hold_cause[HOLD_START_L] = su_held && start_hold;
    o_hold_cause[HOLD_PUSH]    = su_held && push_full;
    o_hold_cause[HOLD_POP]     = hold_counted && seq_pop_hold;
    o_hold_cause[HOLD_REFILL]  = seq_refill;
  end

  mvd_ibuf u_ibuf (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_req_valid     (req_valid),
      .i_req_kernel    (req_kernel),
      .o_req_accept    (req_accept),
      .i_busy_valid    (busy_valid),
      .i_busy_suspended(suspended),
      .i_busy_refill   (seq_refill),
      .i_busy_kernel   (seq_kernel),
      .i_held_valid    (start_l_absent),
      .i_held_kernel   (i_di_kernel),
      .o_head_waits    (head_waits),
      .i_lookup        (lookup),
      .o_resident      (resident),
      .o_queued        (queued),
      .o_imem_valid    (o_imem_valid),
      .o_imem_pc       (o_imem_pc),
      .i_imem_grant    (i_imem_grant),
      .i_imem_rvalid   (i_imem_rvalid),
      .i_imem_rdata    (i_imem_rdata),
      .i_rd_en         (ibuf_rd_en),
      .i_rd_pc         (ibuf_rd_pc),
      .o_rd_packet     (ibuf_rd_packet),
      .o_rd_hit        (ibuf_rd_hit)
  );

  // ===========================================================================
  // Broadcast queue
  // ===========================================================================

  logic              push_valid[2];
  logic [WORD_W-1:0] push_data [2];
  logic [       2:0] pop_count;

  assign push_valid[0] = i_bpush_valid;
  assign push_data[0]  = i_bpush_data;
  assign push_valid[1] = i_csr_wr.valid && i_csr_wr.addr == CSR_BCQ_DATA;
  assign push_data[1]  = i_csr_wr.data;

  // SU pops occur in tight mode and kernel pops in loose mode only
  assign pop_count     = (i_su_issue ? i_di_pops : 3'd0) | seq_pops;

  mvd_bcq u_bcq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_kill      (i_kill),
      .i_push_valid(push_valid),
      .i_push_data (push_data),
      .i_push_issue(i_su_issue ? i_di_pushes : 2'd0),
      .i_pop_count (pop_count),
      .o_word      (o_bcq_word),
      .o_avail     (avail),
      .o_fill      (fill)
  );

  always_comb begin
    o_csr_rd_data = '0;
    if (i_csr_rd_addr == CSR_BCQ_COUNT) o_csr_rd_data = WORD_W'(avail);
    if (i_csr_rd_addr == CSR_BCQ_DATA) o_csr_rd_data = o_bcq_word[0];
  end

  // Sequence and implication operators are outside the proof front end
`ifndef FORMAL

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_one_pop_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_su_issue && i_di_pops != '0
      && seq_pops != '0));

  a_one_vector_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_su_vec_issue && o_seq_vec.valid));

  a_kernel_in_loose_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seq_issue |-> loose_r);

  a_claim_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(start_ok && i_su_issue && i_op_start_l));

  a_trigger_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_trig_rsp.started && o_trig_rsp.cancelled));

  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {start_ok, loose_r}
  ) && (!i_di_clean || !$isunknown(
      {o_hold, o_coupling_trap, o_overwrite_trap, o_handler_trap}
  )));

  a_no_hold_in_trap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_su_dec_trap || o_seq_dec_trap_valid |-> !o_hold_cause[HOLD_WAIT]
      && !o_hold_cause[HOLD_START_L] && !o_hold_cause[HOLD_PUSH] && !o_hold_cause[HOLD_POP]);

  // No request waits at the head on a kernel that waits for its copy
  a_head_waits_on_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_waits |-> running && !seq_refill);

  // Progress of a kernel that waits for its copy
  localparam int PROGRESS_BOUND = (PREFETCH_QUEUE + 2) * IBUF_PACKETS + PREFETCH_QUEUE + 6;
  localparam int PROGRESS_W = $clog2(PROGRESS_BOUND + 1);

  logic [PROGRESS_W-1:0] copy_wait_r;
  logic                  copy_waiting;
  logic                  copy_free;
  logic                  copy_restart;

  assign copy_waiting = (start_l_absent && seq_free) || seq_refill;
  assign copy_free = !(o_imem_valid && !i_imem_grant);

  // The bound holds while trap control blocks no issue and no ibpf or trigger
  // prefetch is accepted
  assign copy_restart = !copy_waiting || i_block
      || (i_su_issue && i_op_ibpf && req_accept[PF_DISPATCH]) || req_accept[PF_TRIGGER];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || copy_restart) copy_wait_r <= '0;
    else if (copy_free) copy_wait_r <= copy_wait_r + PROGRESS_W'(1);
  end

  a_copy_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !copy_restart && copy_free |-> copy_wait_r < PROGRESS_W'(PROGRESS_BOUND));

`endif

endmodule
