// -----------------------------------------------------------------------------
// mvd_seq.sv
// Micro-control sequencer issuing kernel packets
// -----------------------------------------------------------------------------

module mvd_seq
  import mvd_pkg::*;
  import mvd_trace_pkg::*;
#(
    parameter int LANES = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Start, resume and boundaries
    input logic   i_claim,
    input logic   i_claim_trigger,
    input kdesc_t i_claim_kernel,
    input logic   i_resume,
    input kdesc_t i_resume_kernel,
    input pc_t    i_resume_pc,
    input logic   i_drop,
    input logic   i_rti_commit,
    input logic   i_flush,
    input logic   i_suspend,
    input logic   i_kill,
    input logic   i_block,

    // I-Buff
    output logic                o_rd_en,
    output pc_t                 o_rd_pc,
    input  logic [PACKET_W-1:0] i_rd_packet,
    input  logic                i_rd_hit,
    input  logic                i_resident,
    input  logic                i_queued,
    output logic                o_pf_req,

    // Broadcast queue
    output logic [            2:0] o_pop_count,
    input  logic [BCQ_COUNT_W-1:0] i_avail,
    input  logic [BCQ_COUNT_W-1:0] i_fill,
    input  logic [     WORD_W-1:0] i_bcq_word [BCQ_HEAD_WORDS],

    // Scalar operands through the V0 and V1 read ports of dispatch
    output logic  [SREG_IDX_W-1:0] o_rd_idx [2],
    input  logic  [    WORD_W-1:0] i_rd_data[2],
    input  logic  [  VA_COUNT-1:0] i_va_half,
    input  mcfg_e                  i_mcfg,

    // Issue
    output logic         o_issue,
    output vec_issue_t   o_vec,
    output logic         o_dec_trap_valid,
    output trap_cause_e  o_dec_trap_cause,
    output csr_wr_t      o_bpop_wr_spec,
    output csr_wr_t      o_bpop_wr,
    output trace_issue_t o_trace_issue,

    // State
    output logic   o_running,
    output logic   o_suspended,
    output kdesc_t o_kernel,
    output pc_t    o_next_pc,
    output logic   o_starved,
    output logic   o_pop_hold,
    output logic   o_refill,
    output logic   o_trig_started,
    output logic   o_trig_cancelled,
    output logic   o_kernel_end,

    // Packet next to issue, for the breakpoints
    output logic o_head_valid,
    output pc_t  o_head_pc,

    // Trace tap, registered
    output trc_seq_t o_trace
);

  // ===========================================================================
  // Types
  // ===========================================================================

  localparam int TRIG_AGES = START_L_LATENCY;

  typedef enum logic [1:0] {
    SEQ_IDLE    = 2'd0,
    SEQ_RUN     = 2'd1,
    SEQ_SUSPEND = 2'd2
  } seq_state_e;

  typedef struct packed {
    seq_state_e state;
    kdesc_t     kernel;
    pc_t        last;
    pc_t        next_pc;
  } context_t;

  function automatic pc_t last_of(kdesc_t kernel);
    return kernel.start + PC_W'(kernel_size(kernel.count)) - PC_W'(1);
  endfunction


  // ===========================================================================
  // State
  // ===========================================================================

  seq_state_e                 state_r;
  kdesc_t                     kernel_r;
  pc_t                        last_r;
  pc_t                        next_pc_r;
  logic                       need_resident_r;
  logic                       rti_pending_r;
  context_t                   backup_r;
  logic       [TRIG_AGES-1:0] trig_age_r;
  logic       [TRIG_AGES-1:0] trig_kept_r;

  logic                       start_fetch;
  logic                       go_resident;
  pc_t                        start_pc;
  pc_t                        fetch_last;
  logic                       issue;
  logic                       kernel_end;
  logic                       cancel_drop;
  logic                       sync;
  logic                       rti_end;
  pc_t                        di_next_pc;

  assign go_resident = state_r == SEQ_RUN && need_resident_r && i_resident
      && !i_flush && !i_suspend;
  assign start_fetch = (i_claim && !i_flush) || go_resident;
  assign start_pc = i_claim ? i_claim_kernel.start : next_pc_r;
  assign fetch_last = i_claim ? last_of(i_claim_kernel) : last_r;
  assign o_pf_req = state_r == SEQ_RUN && need_resident_r && !i_resident && !i_queued;

  // A trigger start is confirmed when its first packet is due. A boundary or
  // window that blocks that packet drops the start. A trap boundary at the
  // end of that cycle comes after the packet, which then counts as started.
  // An rti that ended the claimed kernel leaves the sequencer to the rti, and
  // the start is cancelled without a drop.
  assign o_trig_started = trig_kept_r[TRIG_AGES-1] && state_r == SEQ_RUN && !i_block;
  assign o_trig_cancelled = trig_age_r[TRIG_AGES-1] && !o_trig_started;
  assign cancel_drop = o_trig_cancelled && trig_kept_r[TRIG_AGES-1] && state_r == SEQ_RUN;

  // An rti that resumes or drops while a kernel runs ends that kernel after
  // its packet of this cycle. A trigger claim in the rti's cycle counts as
  // running, so the rti ends it before it fetches.
  assign rti_end = (i_resume || i_drop) && (state_r == SEQ_RUN || i_claim);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= SEQ_IDLE;
      kernel_r        <= '0;
      last_r          <= '0;
      next_pc_r       <= '0;
      need_resident_r <= 1'b0;
      rti_pending_r   <= 1'b0;
      backup_r        <= '0;
      trig_age_r      <= '0;
      trig_kept_r     <= '0;
    end else begin
      trig_age_r <= {trig_age_r[TRIG_AGES-2:0], i_claim && i_claim_trigger && !i_flush};
      trig_kept_r <= rti_end ? '0
          : {trig_kept_r[TRIG_AGES-2:0], i_claim && i_claim_trigger && !i_flush};
      if (i_rti_commit) rti_pending_r <= 1'b0;
      if (go_resident) need_resident_r <= 1'b0;

      if (i_flush) begin
        // A trap ends the running kernel. An rti that the trap cancels leaves
        // the kernel it would have resumed suspended.
        context_t now;
        now = rti_pending_r ? backup_r : '{state_r, kernel_r, last_r, next_pc_r};
        state_r         <= (now.state == SEQ_RUN) ? SEQ_IDLE : now.state;
        kernel_r        <= now.kernel;
        last_r          <= now.last;
        next_pc_r       <= now.next_pc;
        need_resident_r <= 1'b0;
        rti_pending_r   <= 1'b0;
      end else if (i_suspend) begin
        if (state_r == SEQ_RUN) state_r <= SEQ_SUSPEND;
      end else if (i_resume || i_drop) begin
        backup_r        <= '{state_r, kernel_r, last_r, next_pc_r};
        rti_pending_r   <= 1'b1;
        state_r         <= i_resume ? SEQ_RUN : SEQ_IDLE;
        kernel_r        <= i_resume_kernel;
        last_r          <= last_of(i_resume_kernel);
        next_pc_r       <= i_resume_pc;
        need_resident_r <= i_resume;
      end else if (i_claim) begin
        state_r         <= SEQ_RUN;
        kernel_r        <= i_claim_kernel;
        last_r          <= last_of(i_claim_kernel);
        next_pc_r       <= i_claim_kernel.start;
        need_resident_r <= 1'b0;
      end else if (cancel_drop) begin
        state_r <= SEQ_IDLE;
      end else if (issue) begin
        next_pc_r <= di_next_pc;
        if (kernel_end) state_r <= SEQ_IDLE;
      end
    end
  end

  // ===========================================================================
  // Fetch from the I-Buff
  // ===========================================================================

  logic                sf1_valid_r;
  pc_t                 sf1_pc_r;
  logic                sf2_valid_r;
  pc_t                 sf2_pc_r;
  logic                skid_valid_r;
  logic [PACKET_W-1:0] skid_r;
  logic                skid_hit_r;
  logic                sdi_valid_r;
  pc_t                 sdi_pc_r;
  logic [PACKET_W-1:0] sdi_packet_r;
  logic                sdi_hit_r;

  logic                f1_active;
  pc_t                 f1_pc;
  pc_t                 f1_next_pc;
  logic                f1_more;
  logic                advance;
  logic                f1_step;
  logic                clear;
  logic [PACKET_W-1:0] sf2_packet;
  logic                sf2_hit;

  assign f1_active  = start_fetch || sf1_valid_r;
  assign f1_pc      = start_fetch ? start_pc : sf1_pc_r;
  assign advance    = !sdi_valid_r || issue;
  assign f1_step    = f1_active && (advance || start_fetch);
  assign f1_more    = !(f1_pc == fetch_last && f1_next_pc == f1_pc + PC_W'(1));
  assign clear      = i_flush || i_suspend || cancel_drop || rti_end;
  assign sync       = clear || kernel_end;
  assign sf2_packet = skid_valid_r ? skid_r : i_rd_packet;
  assign sf2_hit    = skid_valid_r ? skid_hit_r : i_rd_hit;
  assign o_rd_en    = f1_active;
  assign o_rd_pc    = f1_pc;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sf1_valid_r  <= 1'b0;
      sf1_pc_r     <= '0;
      sf2_valid_r  <= 1'b0;
      sf2_pc_r     <= '0;
      skid_valid_r <= 1'b0;
      sdi_valid_r  <= 1'b0;
      sdi_pc_r     <= '0;
    end else if (clear) begin
      sf1_valid_r  <= 1'b0;
      sf2_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
      sdi_valid_r  <= 1'b0;
    end else if (start_fetch) begin
      sf1_valid_r  <= f1_more;
      sf1_pc_r     <= f1_next_pc;
      sf2_valid_r  <= 1'b1;
      sf2_pc_r     <= f1_pc;
      skid_valid_r <= 1'b0;
      sdi_valid_r  <= 1'b0;
    end else if (advance) begin
      if (f1_step) begin
        sf1_valid_r <= f1_more;
        sf1_pc_r    <= f1_next_pc;
      end
      sf2_valid_r  <= f1_active;
      sf2_pc_r     <= f1_pc;
      skid_valid_r <= 1'b0;
      sdi_valid_r  <= sf2_valid_r;
      sdi_pc_r     <= sf2_pc_r;
    end else if (sf2_valid_r && !skid_valid_r) begin
      skid_valid_r <= 1'b1;
    end
  end

  // Packet data carries no control and needs no reset
  always_ff @(posedge i_clk) begin
    if (advance && sf2_valid_r) begin
      sdi_packet_r <= sf2_packet;
      sdi_hit_r    <= sf2_hit;
    end
    if (!advance && sf2_valid_r && !skid_valid_r) begin
      skid_r     <= sf2_packet;
      skid_hit_r <= sf2_hit;
    end
  end

  // ===========================================================================
  // Decode
  // ===========================================================================

  slot_word_t                   slot        [SLOTS];
  slot_word_t                   ctl;
  ctl_op_e                      ctl_op;
  // Only the loop fields of the overlay are read
  // verilator lint_off UNUSEDSIGNAL
  ctl_loop_fmt_t                ctl_loop;
  // verilator lint_on UNUSEDSIGNAL
  logic                         illegal;
  logic                         vector;
  logic                         vq_pop;
  logic          [         1:0] vmem_access;
  logic          [VA_IDX_W-1:0] vmem_va     [    2];
  logic                         mmrf_double;
  logic                         acc_double;
  logic                         kernel_rule;
  logic                         is_loop;
  logic                         is_bpop;
  logic          [         1:0] vq;
  trap_cause_e                  cause;

  for (genvar n = 0; n < SLOTS; n++) begin : g_slot
    assign slot[n] = sdi_packet_r[n*SLOT_W+:SLOT_W];
  end

  assign ctl      = slot[SLOT_CTL];
  assign ctl_op   = ctl_op_e'(ctl[31:26]);
  assign ctl_loop = ctl_loop_fmt_t'(ctl);
  assign is_loop  = ctl_op == CTL_LOOP;
  assign is_bpop  = ctl_op == CTL_BPOP;
  assign vq[0]    = vq_opcode(slot[SLOT_V0][31:26]);
  assign vq[1]    = vq_opcode(slot[SLOT_V1][31:26]);

  mvd_decode #(
      .LANES(LANES)
  ) u_decode (
      .i_packet     (sdi_packet_r),
      .i_mcfg       (i_mcfg),
      .o_illegal    (illegal),
      .o_vector     (vector),
      .o_vq_pop     (vq_pop),
      .o_vmem_access(vmem_access),
      .o_vmem_va    (vmem_va),
      .o_mmrf_double(mmrf_double),
      .o_acc_double (acc_double)
  );

  // A kernel packet has NOP scalar slots, and its CTL slot holds only an
  // unpredicated loop with an immediate count or an unpredicated bpop. The
  // SRF writes of vmov.s and vred have no port in loose mode.
  always_comb begin
    kernel_rule = slot[SLOT_S0] != '0 || slot[SLOT_S1] != '0 || slot[SLOT_SLS] != '0;
    case (ctl_op)
      CTL_NOP:  ;
      CTL_LOOP: kernel_rule |= ctl[25:22] != '0 || !ctl_loop.imm_count;
      CTL_BPOP: kernel_rule |= ctl[25:22] != '0;
      default:  kernel_rule = 1'b1;
    endcase
    for (int k = 0; k < 2; k++) begin
      if (v_op_e'(slot[int'(SLOT_V0)+k][31:26]) == V_MOV_S
          || v_op_e'(slot[int'(SLOT_V0)+k][31:26]) == V_RED) begin
        kernel_rule = 1'b1;
      end
    end
  end

  always_comb begin
    if (illegal || kernel_rule) cause = TRAP_ILLEGAL;
    else if (&vmem_access && i_va_half[vmem_va[0]] == i_va_half[vmem_va[1]]) begin
      cause = TRAP_HALF_CONFLICT;
    end else if (mmrf_double) cause = TRAP_MMRF_DOUBLE;
    else if (acc_double) cause = TRAP_ACC_DOUBLE;
    else cause = TRAP_NONE;
  end

  // ===========================================================================
  // Issue
  // ===========================================================================

  logic                   live;
  logic                   pop_hold;
  logic [            2:0] pops;
  logic [BCQ_COUNT_W-1:0] pops_wide;
  logic [            1:0] v0_word;
  logic [            1:0] v1_word;

  // The CTL pop takes the head, then V0, then V1
  assign pops = 3'(is_bpop) + 3'(vq[0]) + 3'(vq[1]);
  assign pops_wide = BCQ_COUNT_W'(pops);
  assign v0_word = 2'(is_bpop);
  assign v1_word = 2'(is_bpop) + 2'(vq[0]);

  // The packet of a kernel that an rti ends is discarded when it cannot
  // issue beside the rti, so it raises no decode trap. Its boundary would
  // otherwise restore the sequencer to the state before the rti, which the
  // trap does not cancel.
  assign live = sdi_valid_r && state_r == SEQ_RUN && !i_block;
  assign o_dec_trap_valid = live && cause != TRAP_NONE && !rti_end;
  assign o_dec_trap_cause = cause;
  assign pop_hold = pops_wide > i_avail;
  assign issue = live && cause == TRAP_NONE && !pop_hold;
  assign kernel_end = issue && sdi_pc_r == last_r && di_next_pc == sdi_pc_r + PC_W'(1);
  assign o_issue = issue;
  assign o_pop_count = issue ? pops : 3'd0;

  assign o_pop_hold = live && cause == TRAP_NONE && pop_hold;
  assign o_refill = state_r == SEQ_RUN && need_resident_r && !i_resident;

  // No push in flight can serve the pop
  assign o_starved = sdi_valid_r && state_r == SEQ_RUN && cause == TRAP_NONE && pops_wide > i_fill;

  assign o_rd_idx[0] = slot[SLOT_V0][12:7];
  assign o_rd_idx[1] = slot[SLOT_V1][12:7];

  always_comb begin
    o_vec           = '0;
    o_vec.valid     = issue && vector;
    o_vec.stream    = 1'b1;
    o_vec.pc        = sdi_pc_r;
    o_vec.v0        = slot[SLOT_V0];
    o_vec.v1        = slot[SLOT_V1];
    o_vec.vl0       = slot[SLOT_VL0];
    o_vec.vl1       = slot[SLOT_VL1];
    o_vec.v0_scalar = vq[0] ? i_bcq_word[v0_word] : i_rd_data[0];
    o_vec.v1_scalar = vq[1] ? i_bcq_word[v1_word] : i_rd_data[1];
  end

  assign o_trace_issue.valid = issue;
  assign o_trace_issue.pc    = sdi_pc_r;

  // ===========================================================================
  // Sequencer loops
  // ===========================================================================

  logic      [WORD_W-1:0] unused_loop_csr;
  trc_loop_t              trace_loops;

  mvd_loop_ctl #(
      .HAS_CSR(1'b0)
  ) u_loops (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_f1_step    (f1_step && !sync),
      .i_f1_pc      (f1_pc),
      .o_f1_next_pc (f1_next_pc),
      .i_di_pc      (sdi_pc_r),
      .o_di_next_pc (di_next_pc),
      .i_issue      (issue),
      .i_branch     (1'b0),
      .i_setup_valid(is_loop),
      .i_setup_lid  (ctl_loop.lid),
      .i_setup_start(sdi_pc_r + PC_W'(ctl_loop.start_offset)),
      .i_setup_end  (sdi_pc_r + PC_W'(ctl_loop.end_offset)),
      .i_setup_count(LOOP_COUNT_W'(ctl_loop.count)),
      .i_sync       (sync),
      .i_restore    (i_flush),
      .i_kill       (i_kill),
      .i_csr_rd_addr('0),
      .o_csr_rd_data(unused_loop_csr),
      .i_csr_wr     ('0),
      .o_trace      (trace_loops)
  );

  // ===========================================================================
  // Trace tap
  // ===========================================================================

  // Claims and drops in the priority order of the state update, and the
  // state before the cycle. The loop part is registered inside the loops.
  trc_kernel_t trace_nxt;
  trc_kernel_t trace_r;

  always_comb begin
    trace_nxt = '0;
    trace_nxt.claim = i_claim && !i_flush && !i_suspend;
    trace_nxt.trigger = i_claim_trigger;
    trace_nxt.claim_kernel = i_claim_kernel;
    trace_nxt.drop = cancel_drop && !i_flush && !i_suspend && !i_claim && !i_resume && !i_drop;
    trace_nxt.running = state_r == SEQ_RUN;
    trace_nxt.suspended = state_r == SEQ_SUSPEND;
    trace_nxt.kernel = kernel_r;
    trace_nxt.next_pc = next_pc_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) trace_r <= '0;
    else trace_r <= trace_nxt;
  end

  assign o_trace.kernel = trace_r;
  assign o_trace.loops  = trace_loops;

  // ===========================================================================
  // bpop into the VAGU
  // ===========================================================================

  // Taken by the VAGU as a CSR write, speculative at age 1 and committed at
  // age 4, so a kill undoes it like a csrw
  csr_wr_t bpop_r   [COMMIT_AGE];
  csr_wr_t bpop_nxt;

  always_comb begin
    bpop_nxt       = '0;
    bpop_nxt.valid = issue && is_bpop;
    bpop_nxt.addr  = CSR_VA_ADDR + csr_addr_t'(ctl[VA_IDX_W-1:0]);
    bpop_nxt.data  = i_bcq_word[0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int a = 0; a < COMMIT_AGE; a++) bpop_r[a] <= '0;
    end else begin
      bpop_r[0] <= bpop_nxt;
      for (int a = 1; a < COMMIT_AGE; a++) bpop_r[a] <= bpop_r[a-1];
      if (i_kill) begin
        for (int a = 0; a < COMMIT_AGE; a++) bpop_r[a].valid <= 1'b0;
      end
    end
  end

  always_comb begin
    o_bpop_wr_spec       = bpop_r[0];
    o_bpop_wr_spec.valid = bpop_r[0].valid && !i_kill;
    o_bpop_wr            = bpop_r[COMMIT_AGE-1];
    o_bpop_wr.valid      = bpop_r[COMMIT_AGE-1].valid && !i_kill;
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign o_running    = state_r == SEQ_RUN;
  assign o_suspended  = state_r == SEQ_SUSPEND;
  assign o_kernel     = kernel_r;
  assign o_next_pc    = next_pc_r;
  assign o_kernel_end = kernel_end;

  // Debug hook
  assign o_head_valid = sdi_valid_r && sdi_hit_r && state_r == SEQ_RUN;
  assign o_head_pc    = sdi_pc_r;

  // Sequence and implication operators are outside the proof front end
`ifndef FORMAL

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_claim_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_claim |-> state_r == SEQ_IDLE && !sf1_valid_r && !sf2_valid_r && !sdi_valid_r);

  a_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({i_resume, i_drop}));

  // Only an rti meets a claim, and it ends the claimed kernel
  a_claim_meets_rti :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_claim && (i_resume || i_drop) |->
      i_claim_trigger && rti_end);

  a_kernel_packet_resident :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> sdi_hit_r);

  a_issue_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> sdi_pc_r == next_pc_r);

  a_pipeline_empty_unless_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != SEQ_RUN |-> !sf1_valid_r && !sf2_valid_r && !sdi_valid_r);

  // A resumed kernel that becomes resident issues its packet 2 cycles later.
  // An rti that ends the kernel in that cycle discards a packet with a decode
  // cause, which then raises no trap.
  a_resume_after_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      go_resident && !clear ##1 !clear |=> sdi_valid_r
      && (issue || o_pop_hold || o_dec_trap_valid || i_block || (rti_end && cause != TRAP_NONE)));

  a_rti_ends_kernel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rti_end |=> !issue && !sdi_valid_r);

  // A trigger start is confirmed only with the claimed kernel's first packet
  // in SDI, and not for a kernel that an rti resumed in its place
  a_started_with_first_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_trig_started |-> sdi_valid_r && sdi_pc_r == kernel_r.start && !need_resident_r);

  // The restore at a trap boundary undoes only an rti that the trap cancels.
  // No packet issues in the two cycles after an rti that resumes or drops,
  // so no younger trap reaches its boundary before the rti commits.
  a_restore_cancels_rti :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flush && rti_pending_r |-> !i_rti_commit ##1 i_kill);

  a_issue_or_trap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(issue && o_dec_trap_valid));

  a_vq_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sdi_valid_r |-> vq_pop == (|vq));

  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {issue, o_dec_trap_valid, state_r, i_claim, i_resume, i_flush, i_suspend, i_block}
  ));

`endif

endmodule
