// -----------------------------------------------------------------------------
// mvd_csr.sv
// Core CSRs, traps, interrupts, run and halt
// -----------------------------------------------------------------------------

module mvd_csr
  import mvd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Dispatch
    input  logic                     i_issue,
    input  pc_t                      i_issue_pc,
    input  logic                     i_dec_trap_valid,
    input  trap_cause_e              i_dec_trap_cause,
    input  logic                     i_halt_op,
    input  logic                     i_rti_issue,
    input  logic                     i_rti_commit,
    output logic                     o_block,
    output pc_t                      o_epc,
    input  csr_addr_t                i_csr_rd_addr,
    output logic        [WORD_W-1:0] o_csr_rd_data,
    input  csr_wr_t                  i_csr_wr_spec,
    input  csr_wr_t                  i_csr_wr,

    // Fetch
    input  pc_t  i_next_pc,
    output logic o_start,
    output logic o_stop,
    output logic o_entry_valid,
    output pc_t  o_entry_pc,
    output logic o_restore,
    output logic o_kill,

    // Precise trap reports at age 3
    input trap_report_t i_trap_su,
    input trap_report_t i_trap_vmem,

    // Control
    input  logic                    i_run_req,
    input  logic                    i_step_req,
    input  logic                    i_halt_req,
    input  logic                    i_break_req,
    input  logic                    i_watch_req,
    input  logic                    i_trap_halt,
    output logic                    o_halted,
    output logic                    o_running,
    output logic                    o_halt_pc_valid,
    output pc_t                     o_halt_pc,
    output logic                    o_trap_valid,
    output logic [TRAP_CAUSE_W-1:0] o_trap_cause,
    output pc_t                     o_trap_pc,
    output logic [      WORD_W-1:0] o_trap_tval,

    // Debug unit
    output logic o_active,
    output logic o_window,
    output logic o_precise,

    // Coupling control
    input  logic                     i_seq_dec_trap_valid,
    input  trap_cause_e              i_seq_dec_trap_cause,
    input  logic                     i_vec_issue,
    input  logic                     i_mode,
    input  logic                     i_seq_busy,
    input  logic                     i_suspended,
    input  logic                     i_seq_change,
    input  logic                     i_trig_claim,
    input  logic                     i_trig_cancelled,
    input  logic        [ESEQ_W-1:0] i_eseq_now,
    output logic                     o_flush,
    output logic                     o_suspend,
    output logic                     o_handler,
    output logic                     o_estatus_mode,
    output logic        [ESEQ_W-1:0] o_eseq,

    // Interrupt entry
    input  logic                    i_irq_req,
    input  logic [TRAP_CAUSE_W-1:0] i_irq_line,
    output logic                    o_irq_ack,
    output logic [TRAP_CAUSE_W-1:0] o_irq_ack_line,

    // Trace
    output trace_trap_t o_trace_trap
);

  // ===========================================================================
  // Types
  // ===========================================================================

  localparam int STATUS_W = 5;
  localparam int CYCLE_W = 64;
  localparam int CAUSE_IRQ_BIT = 31;
  localparam int IRQ_VECTOR_SHIFT = 2;
  localparam int WINDOW_LAST = TRAP_PIPE_AGE - 1;
  localparam int STOP_CYCLES = COMMIT_AGE - 2;
  localparam int SEQ_AGES = TRAP_PIPE_AGE - 1;

  typedef enum logic [1:0] {
    ST_HALTED   = 2'd0,
    ST_RUNNING  = 2'd1,
    ST_STOPPING = 2'd2
  } run_state_e;

  // A window blocks issue for three cycles before a boundary is taken
  typedef enum logic [1:0] {
    WIN_DECODE  = 2'd0,
    WIN_HALT_OP = 2'd1,
    WIN_DEBUG   = 2'd2,
    WIN_IRQ     = 2'd3
  } window_e;

  // ===========================================================================
  // In-flight packets
  // ===========================================================================

  // The PC of each age is the SU's next unissued packet in its issue cycle,
  // which is the SU packet itself when one issued. A kernel packet reports
  // that PC, and the SU packet of the same cycle is cancelled with it.
  logic [TRAP_PIPE_AGE:1] age_valid_r;
  logic [TRAP_PIPE_AGE:1] age_vec_r;
  logic [TRAP_PIPE_AGE:1] age_rti_r;
  logic [TRAP_PIPE_AGE:1] age_mode_r;
  pc_t                    age_pc_r    [TRAP_PIPE_AGE+1];
  logic                   kill_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || kill_r) begin
      age_valid_r <= '0;
      age_vec_r   <= '0;
      age_rti_r   <= '0;
    end else begin
      age_valid_r <= {age_valid_r[TRAP_PIPE_AGE-1:1], i_issue};
      age_vec_r   <= {age_vec_r[TRAP_PIPE_AGE-1:1], i_vec_issue};
      age_rti_r   <= {age_rti_r[TRAP_PIPE_AGE-1:1], i_rti_issue};
    end
  end

  // PCs and modes follow their valid bits and need no reset
  always_ff @(posedge i_clk) begin
    age_pc_r[1] <= i_issue ? i_issue_pc : i_next_pc;
    age_mode_r  <= {age_mode_r[TRAP_PIPE_AGE-1:1], i_mode};
    for (int a = 2; a <= TRAP_PIPE_AGE; a++) age_pc_r[a] <= age_pc_r[a-1];
  end

  // ===========================================================================
  // Trap selection
  // ===========================================================================

  // Both reports at age 3 belong to one packet. The scalar slot comes before
  // the vector load-store slots.
  logic                           su_trap;
  logic                           vmem_trap;
  logic                           precise;
  trap_cause_e                    precise_cause;
  logic        [      WORD_W-1:0] precise_tval;
  logic                           window_active_r;
  logic        [             1:0] window_count_r;
  window_e                        window_kind_r;
  trap_cause_e                    window_cause_r;
  pc_t                            window_pc_r;
  logic        [TRAP_CAUSE_W-1:0] window_line_r;
  logic                           window_mode_r;
  logic                           window_seq_r;
  logic                           trap_mode;
  logic                           halt_pending_r;
  logic                           decide;
  logic                           take_trap;
  trap_cause_e                    trap_cause;
  pc_t                            trap_pc;
  logic        [      WORD_W-1:0] trap_tval;
  logic                           halt_now;
  logic                           halt_late;
  logic                           irq_now;
  logic                           enter_trap;
  logic                           trap_halt_now;

  assign su_trap = i_trap_su.valid && age_valid_r[TRAP_PIPE_AGE] && !kill_r;
  assign vmem_trap = i_trap_vmem.valid && age_vec_r[TRAP_PIPE_AGE] && !kill_r;
  assign precise = su_trap || vmem_trap;
  assign precise_cause = su_trap ? i_trap_su.cause : i_trap_vmem.cause;
  assign precise_tval = su_trap ? i_trap_su.tval : i_trap_vmem.tval;

  assign decide = window_active_r && (window_count_r == 2'(WINDOW_LAST));
  assign take_trap = precise || (decide && window_kind_r == WIN_DECODE);
  assign trap_cause = precise ? precise_cause : window_cause_r;
  // A kernel decode trap names the SU's next unissued packet at the boundary,
  // after any SU packet that issued beside the kernel packet
  assign trap_pc = precise ? age_pc_r[TRAP_PIPE_AGE] : window_seq_r ? i_next_pc : window_pc_r;
  assign trap_tval = precise ? precise_tval : '0;
  assign trap_mode = precise ? age_mode_r[TRAP_PIPE_AGE] : window_mode_r;
  assign trap_halt_now = take_trap && i_trap_halt;
  assign enter_trap = take_trap && !i_trap_halt;

  // A debug halt that meets an interrupt window takes its place, also when
  // it arrives in the window's last cycle
  assign halt_late = i_halt_req || i_watch_req;
  assign halt_now = !precise && decide && window_kind_r != WIN_DECODE
      && (window_kind_r == WIN_HALT_OP || window_kind_r == WIN_DEBUG || halt_pending_r
      || halt_late);
  assign irq_now = !precise && decide && window_kind_r == WIN_IRQ && !halt_pending_r && !halt_late;

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic                status_ie_r;
  logic                status_handler_r;
  pc_t                 ivec_r;
  pc_t                 tvec_r;
  logic [STATUS_W-1:0] status;
  logic [STATUS_W-1:0] status_written;
  logic [STATUS_W-1:0] status_ahead;
  logic [STATUS_W-1:0] status_precise;
  logic [STATUS_W-1:0] status_entry;
  logic [STATUS_W-1:0] estatus_r;
  pc_t                 epc_r;
  logic [  ESEQ_W-1:0] eseq_r;
  logic [  WORD_W-1:0] cause_r;
  logic [  WORD_W-1:0] tval_r;
  logic [ CYCLE_W-1:0] cycle_r;

  // Commit writes, decoded once
  logic                late_commit_r;
  logic                late_irq_r;
  logic                rti_restore;
  logic                wr_status;
  logic                wr_status_late;
  logic                wr_epc;
  logic                wr_estatus;
  logic                wr_eseq;
  logic                wr_ivec;
  logic                wr_tvec;

  function automatic logic csr_hit(logic valid, csr_addr_t write_addr, csr_addr_t addr);
    return valid && write_addr == addr;
  endfunction

  // The packet of age 3 at a decode trap or interrupt entry commits in the
  // next cycle, after the entry. Its write of STATUS.IE goes to ESTATUS, its
  // rti restores nothing, and its writes of EPC and ESTATUS are dropped, as
  // is a write of ESEQ after an interrupt entry. That IE is not forwarded,
  // because nothing issues in that cycle to read ESTATUS.
  assign rti_restore    = i_rti_commit && !late_commit_r;
  assign wr_status      = csr_hit(i_csr_wr.valid, i_csr_wr.addr, CSR_STATUS) && !late_commit_r;
  assign wr_status_late = csr_hit(i_csr_wr.valid, i_csr_wr.addr, CSR_STATUS) && late_commit_r;
  assign wr_epc         = csr_hit(i_csr_wr.valid, i_csr_wr.addr, CSR_EPC) && !late_commit_r;
  assign wr_estatus     = csr_hit(i_csr_wr.valid, i_csr_wr.addr, CSR_ESTATUS) && !late_commit_r;
  assign wr_eseq        = csr_hit(i_csr_wr.valid, i_csr_wr.addr, CSR_ESEQ) && !late_irq_r;
  assign wr_ivec        = csr_hit(i_csr_wr.valid, i_csr_wr.addr, CSR_IVEC);
  assign wr_tvec        = csr_hit(i_csr_wr.valid, i_csr_wr.addr, CSR_TVEC);

  // A write in its commit cycle is forwarded, so a packet issuing in that
  // cycle and an entry taken at its end both see it
  pc_t                 epc_view;
  logic [STATUS_W-1:0] estatus_view;
  logic [  ESEQ_W-1:0] eseq_view;
  pc_t                 ivec_view;
  pc_t                 tvec_view;

  assign epc_view     = wr_epc ? i_csr_wr.data[PC_W-1:0] : epc_r;
  assign estatus_view = wr_estatus ? i_csr_wr.data[STATUS_W-1:0] : estatus_r;
  assign eseq_view    = wr_eseq ? i_csr_wr.data[ESEQ_W-1:0] : eseq_r;
  assign ivec_view    = wr_ivec ? i_csr_wr.data[PC_W-1:0] : ivec_r;
  assign tvec_view    = wr_tvec ? i_csr_wr.data[PC_W-1:0] : tvec_r;

  // MODE, SEQ_BUSY and SUSPENDED are held by the coupling control, which
  // also restores MODE when rti issues
  always_comb begin
    status                   = '0;
    status[STATUS_IE]        = status_ie_r;
    status[STATUS_MODE]      = i_mode;
    status[STATUS_HANDLER]   = status_handler_r;
    status[STATUS_SEQ_BUSY]  = i_seq_busy;
    status[STATUS_SUSPENDED] = i_suspended;
    status_written           = status;
    if (rti_restore) begin
      status_written[STATUS_IE]      = estatus_view[STATUS_IE];
      status_written[STATUS_HANDLER] = estatus_view[STATUS_HANDLER];
    end
    if (wr_status) status_written[STATUS_IE] = i_csr_wr.data[STATUS_IE];
  end

  // An rti of age 3 is younger than the commit of the cycle. Its target
  // issues in that cycle and reads the restore, and an entry that is not a
  // precise trap starts from it. A kill cycle needs no gate here, because it
  // issues nothing and takes no entry.
  always_comb begin
    status_ahead = status_written;
    if (age_rti_r[TRAP_PIPE_AGE]) begin
      status_ahead[STATUS_IE]      = estatus_view[STATUS_IE];
      status_ahead[STATUS_HANDLER] = estatus_view[STATUS_HANDLER];
    end
  end

  // A boundary taken in the cycle of an older commit lands on top of it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_ie_r      <= 1'b0;
      status_handler_r <= 1'b0;
      estatus_r        <= '0;
      epc_r            <= '0;
      eseq_r           <= '0;
      cause_r          <= '0;
      tval_r           <= '0;
      ivec_r           <= '0;
      tvec_r           <= '0;
      cycle_r          <= '0;
    end else begin
      cycle_r          <= cycle_r + CYCLE_W'(1);
      status_ie_r      <= status_written[STATUS_IE];
      status_handler_r <= status_written[STATUS_HANDLER];
      if (wr_estatus) estatus_r <= i_csr_wr.data[STATUS_W-1:0];
      if (wr_status_late) estatus_r[STATUS_IE] <= i_csr_wr.data[STATUS_IE];
      if (wr_epc) epc_r <= i_csr_wr.data[PC_W-1:0];
      if (wr_eseq) eseq_r <= i_csr_wr.data[ESEQ_W-1:0];
      if (wr_ivec) ivec_r <= i_csr_wr.data[PC_W-1:0];
      if (wr_tvec) tvec_r <= i_csr_wr.data[PC_W-1:0];

      if (take_trap) begin
        cause_r                <= WORD_W'(trap_cause);
        tval_r                 <= trap_tval;
        epc_r                  <= trap_pc;
        estatus_r              <= status_entry;
        estatus_r[STATUS_MODE] <= trap_mode;
        status_ie_r            <= 1'b0;
        status_handler_r       <= !i_trap_halt || status_entry[STATUS_HANDLER];
      end else if (irq_now) begin
        cause_r                <= WORD_W'(window_line_r);
        cause_r[CAUSE_IRQ_BIT] <= 1'b1;
        epc_r                  <= i_next_pc;
        estatus_r              <= status_entry;
        eseq_r                 <= i_eseq_now;
        status_ie_r            <= 1'b0;
        status_handler_r       <= 1'b1;
      end
    end
  end

  assign o_epc          = epc_view;
  assign o_estatus_mode = estatus_view[STATUS_MODE];
  assign o_eseq         = eseq_view;
  assign o_handler      = status_handler_r;

  always_comb begin
    o_csr_rd_data = '0;
    case (i_csr_rd_addr)
      CSR_STATUS:   o_csr_rd_data[STATUS_W-1:0] = status_ahead;
      CSR_EPC:      o_csr_rd_data[PC_W-1:0] = epc_view;
      CSR_ESTATUS:  o_csr_rd_data[STATUS_W-1:0] = estatus_view;
      CSR_ESEQ:     o_csr_rd_data[ESEQ_W-1:0] = eseq_view;
      CSR_CAUSE:    o_csr_rd_data = cause_r;
      CSR_TVAL:     o_csr_rd_data = tval_r;
      CSR_IVEC:     o_csr_rd_data[PC_W-1:0] = ivec_view;
      CSR_TVEC:     o_csr_rd_data[PC_W-1:0] = tvec_view;
      CSR_CYCLE_LO: o_csr_rd_data = cycle_r[WORD_W-1:0];
      CSR_CYCLE_HI: o_csr_rd_data = cycle_r[CYCLE_W-1:WORD_W];
      default:      ;
    endcase
  end

  // ===========================================================================
  // Sequencer changes in flight
  // ===========================================================================

  typedef struct packed {
    logic busy;
    logic suspended;
  } seq_view_t;

  // Ages 1 and 2 of the packets that start, resume, drop or end a kernel.
  // The sequencer inputs still show the state before the change of the
  // packet that issues in the same cycle.
  seq_view_t              seq_now;
  logic      [SEQ_AGES:1] age_seq_valid_r;
  seq_view_t              age_seq_r         [1:SEQ_AGES];
  logic                   seq_saved_valid_r;
  seq_view_t              seq_saved_r;
  logic                   trig_claim_r;
  logic                   claim_in_view;

  // A change in the cycle after a trigger claim can only be an rti that ends
  // the claimed kernel, so the start is cancelled in D + 2 and the state saved
  // for that change shows no claim. An rti in the claim's own cycle has
  // already replaced it.
  assign claim_in_view     = trig_claim_r && !age_seq_valid_r[1];
  assign seq_now.busy      = i_seq_busy && !claim_in_view;
  assign seq_now.suspended = i_suspended;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || kill_r) begin
      age_seq_valid_r   <= '0;
      seq_saved_valid_r <= 1'b0;
    end else begin
      age_seq_valid_r   <= {age_seq_valid_r[SEQ_AGES-1:1], i_seq_change};
      seq_saved_valid_r <= i_seq_change || (|age_seq_valid_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) trig_claim_r <= 1'b0;
    else trig_claim_r <= i_trig_claim;
  end

  // The state before the oldest change of ages 1 to 3 is kept one cycle
  // ahead, so the boundary only selects it
  always_ff @(posedge i_clk) begin
    age_seq_r[1] <= seq_now;
    for (int a = 2; a <= SEQ_AGES; a++) age_seq_r[a] <= age_seq_r[a-1];
    seq_saved_r <= seq_now;
    for (int a = 1; a <= SEQ_AGES; a++) begin
      if (age_seq_valid_r[a]) seq_saved_r <= age_seq_r[a];
    end
  end

  // A precise trap cancels the change of the trapping packet and of every
  // younger one. A late trigger start never shows in ESTATUS. Without a change
  // in flight, the start is late when it was claimed in the cycle before the
  // boundary, whose trap cancels it, or when a window cancels it in the
  // boundary cycle.
  always_comb begin
    status_precise = status_written;
    if (trig_claim_r) status_precise[STATUS_SEQ_BUSY] = 1'b0;
    if (i_trig_cancelled) status_precise[STATUS_SEQ_BUSY] = 1'b0;
    if (seq_saved_valid_r) begin
      status_precise[STATUS_SEQ_BUSY]  = seq_saved_r.busy;
      status_precise[STATUS_SUSPENDED] = seq_saved_r.suspended;
    end
  end

  assign status_entry = precise ? status_precise : status_ahead;

  // ===========================================================================
  // CSR writes in flight
  // ===========================================================================

  typedef struct packed {
    logic status;
    logic ivec;
    logic tvec;
    logic ie;
    pc_t  pc;
  } flight_wr_t;

  // Ages 1 to 3, of which age 1 comes from dispatch
  flight_wr_t flight_nxt;
  flight_wr_t flight_r         [2:3];
  logic       ie_ahead_valid_r;
  logic       ie_ahead_r;
  pc_t        ivec_ahead_r;
  pc_t        tvec_ahead_r;
  logic       ie_in_flight;
  logic       ie_flight;
  logic       ie_accept;

  assign flight_nxt.status = csr_hit(i_csr_wr_spec.valid, i_csr_wr_spec.addr, CSR_STATUS);
  assign flight_nxt.ivec   = csr_hit(i_csr_wr_spec.valid, i_csr_wr_spec.addr, CSR_IVEC);
  assign flight_nxt.tvec   = csr_hit(i_csr_wr_spec.valid, i_csr_wr_spec.addr, CSR_TVEC);
  assign flight_nxt.ie     = i_csr_wr_spec.data[STATUS_IE];
  assign flight_nxt.pc     = i_csr_wr_spec.data[PC_W-1:0];

  // The youngest STATUS write of ages 2 and 3 is kept one cycle ahead
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || kill_r) begin
      flight_r[2]      <= '0;
      flight_r[3]      <= '0;
      ie_ahead_valid_r <= 1'b0;
    end else begin
      flight_r[2]      <= flight_nxt;
      flight_r[3]      <= flight_r[2];
      ie_ahead_valid_r <= flight_nxt.status || flight_r[2].status;
    end
  end

  always_ff @(posedge i_clk) begin
    ie_ahead_r <= flight_nxt.status ? flight_nxt.ie : flight_r[2].ie;
  end

  // IVEC and TVEC with every write up to age 3 applied, for an entry that
  // follows the packet of age 3
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ivec_ahead_r <= '0;
      tvec_ahead_r <= '0;
    end else begin
      ivec_ahead_r <= ivec_view;
      tvec_ahead_r <= tvec_view;
      if (!kill_r && flight_r[3].ivec) ivec_ahead_r <= flight_r[3].pc;
      if (!kill_r && flight_r[3].tvec) tvec_ahead_r <= flight_r[3].pc;
      if (!kill_r && flight_r[2].ivec) ivec_ahead_r <= flight_r[2].pc;
      if (!kill_r && flight_r[2].tvec) tvec_ahead_r <= flight_r[2].pc;
    end
  end

  // A kill cancels the writes of ages 2 and 3, and STATUS.IE is then clear
  assign ie_in_flight = flight_nxt.status || (ie_ahead_valid_r && !kill_r);
  assign ie_flight    = flight_nxt.status ? flight_nxt.ie : ie_ahead_r;
  assign ie_accept    = ie_in_flight ? ie_flight : status_written[STATUS_IE];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_commit_r <= 1'b0;
      late_irq_r    <= 1'b0;
    end else begin
      late_commit_r <= (take_trap && !precise) || irq_now;
      late_irq_r    <= irq_now;
    end
  end

  // ===========================================================================
  // Windows
  // ===========================================================================

  run_state_e state_r;
  logic       debug_start;
  logic       irq_start;

  logic       debug_req;
  logic       start_hold_r;

  // A request blocks issue from its first cycle, even when an older trap is
  // taken at the end of that cycle and the window never opens. HALT, STEP and
  // watchpoint requests then stay pending for a window after the entry, while
  // a breakpoint request is dropped, and so is a watchpoint request whose own
  // packet traps in its cycle.
  assign debug_req = i_halt_req || (i_watch_req && !precise);
  assign debug_start = (i_halt_req || i_break_req || i_watch_req || halt_pending_r)
      && state_r == ST_RUNNING && !window_active_r;
  assign irq_start = i_irq_req && ie_accept && state_r == ST_RUNNING
      && !window_active_r && !debug_start;

  // Both streams are released together from the second running cycle, when
  // the SU's first packet reaches DI
  assign o_block = state_r != ST_RUNNING || start_hold_r || window_active_r || debug_start
      || irq_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_active_r <= 1'b0;
      window_count_r  <= '0;
      window_kind_r   <= WIN_DECODE;
      window_cause_r  <= TRAP_NONE;
      window_pc_r     <= '0;
      window_line_r   <= '0;
      window_mode_r   <= 1'b0;
      window_seq_r    <= 1'b0;
    end else if (take_trap || halt_now || irq_now) begin
      window_active_r <= 1'b0;
    end else if (window_active_r) begin
      window_count_r <= window_count_r + 2'd1;
    end else if (debug_start) begin
      window_active_r <= 1'b1;
      window_count_r  <= 2'd1;
      window_kind_r   <= WIN_DEBUG;
    end else if (irq_start) begin
      window_active_r <= 1'b1;
      window_count_r  <= 2'd1;
      window_kind_r   <= WIN_IRQ;
      window_line_r   <= i_irq_line;
    end else if (i_dec_trap_valid || i_seq_dec_trap_valid) begin
      window_active_r <= 1'b1;
      window_count_r  <= 2'd0;
      window_kind_r   <= WIN_DECODE;
      window_cause_r  <= i_dec_trap_valid ? i_dec_trap_cause : i_seq_dec_trap_cause;
      window_pc_r     <= i_dec_trap_valid ? i_issue_pc : i_next_pc;
      window_mode_r   <= i_mode;
      window_seq_r    <= !i_dec_trap_valid;
    end else if (i_halt_op) begin
      window_active_r <= 1'b1;
      window_count_r  <= 2'd0;
      window_kind_r   <= WIN_HALT_OP;
    end
  end

  // ===========================================================================
  // Run state
  // ===========================================================================

  logic [1:0] stop_count_r;
  pc_t        halt_pc_r;
  logic       halt_pc_valid_r;

  assign o_start = state_r == ST_HALTED && (i_run_req || i_step_req);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= ST_HALTED;
      stop_count_r    <= '0;
      halt_pc_r       <= '0;
      halt_pc_valid_r <= 1'b0;
      halt_pending_r  <= 1'b0;
      start_hold_r    <= 1'b0;
    end else begin
      halt_pc_valid_r <= 1'b0;
      start_hold_r    <= o_start;
      if (debug_req && state_r == ST_RUNNING) halt_pending_r <= 1'b1;
      case (state_r)
        ST_HALTED: begin
          halt_pending_r <= 1'b0;
          if (o_start) state_r <= ST_RUNNING;
        end
        ST_RUNNING: begin
          if (trap_halt_now || halt_now) begin
            state_r        <= ST_STOPPING;
            stop_count_r   <= 2'(STOP_CYCLES);
            halt_pc_r      <= trap_halt_now ? trap_pc : i_next_pc;
            halt_pending_r <= 1'b0;
          end
        end
        ST_STOPPING: begin
          halt_pending_r <= 1'b0;
          stop_count_r   <= stop_count_r - 2'd1;
          if (stop_count_r == '0) begin
            state_r         <= ST_HALTED;
            halt_pc_valid_r <= 1'b1;
          end
        end
        default: state_r <= ST_HALTED;
      endcase
    end
  end

  assign o_halted        = state_r == ST_HALTED;
  assign o_running       = state_r != ST_HALTED;
  assign o_halt_pc_valid = halt_pc_valid_r;
  assign o_halt_pc       = halt_pc_r;
  assign o_active        = state_r == ST_RUNNING;
  assign o_window        = window_active_r;
  assign o_precise       = precise;

  // ===========================================================================
  // Fetch control
  // ===========================================================================

  // A precise trap kills the packet of age 3, so its entry takes TVEC without
  // that packet's write. Precise selects it only when that packet writes
  // TVEC, to keep precise off the wide entry select.
  pc_t irq_vector;
  pc_t trap_vector;

  assign irq_vector     = ivec_ahead_r + (PC_W'(window_line_r) << IRQ_VECTOR_SHIFT);
  assign trap_vector    = (precise && flight_r[3].tvec) ? tvec_view : tvec_ahead_r;
  assign o_entry_pc     = enter_trap ? trap_vector : irq_vector;
  assign o_stop         = trap_halt_now || halt_now;
  assign o_entry_valid  = enter_trap || irq_now;
  assign o_restore      = take_trap;
  assign o_irq_ack      = irq_now;
  assign o_irq_ack_line = window_line_r;
  assign o_flush        = take_trap;
  assign o_suspend      = irq_now;

  // A decode trap leaves nothing of its own in flight, and the packet that
  // the other stream issued in the trap cycle is older, so only a precise
  // trap kills
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) kill_r <= 1'b0;
    else kill_r <= precise;
  end

  assign o_kill = kill_r;

  // ===========================================================================
  // Trap report to control and trace
  // ===========================================================================

  logic                    trap_valid_r;
  logic [TRAP_CAUSE_W-1:0] trap_cause_r;
  pc_t                     trap_pc_r;
  logic [      WORD_W-1:0] trap_tval_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trap_valid_r <= 1'b0;
      trap_cause_r <= '0;
      trap_pc_r    <= '0;
      trap_tval_r  <= '0;
    end else begin
      trap_valid_r <= take_trap;
      if (take_trap) begin
        trap_cause_r <= trap_cause;
        trap_pc_r    <= trap_pc;
        trap_tval_r  <= trap_tval;
      end
    end
  end

  assign o_trap_valid = trap_valid_r;
  assign o_trap_cause = trap_cause_r;
  assign o_trap_pc    = trap_pc_r;
  assign o_trap_tval  = trap_tval_r;

  // An interrupt entry carries EPC and ESEQ in place of PC and TVAL
  always_comb begin
    o_trace_trap.valid = take_trap || irq_now;
    o_trace_trap.irq   = irq_now;
    o_trace_trap.line  = irq_now ? window_line_r : '0;
    o_trace_trap.cause = irq_now ? TRAP_NONE : trap_cause;
    o_trace_trap.pc    = irq_now ? i_next_pc : trap_pc;
    o_trace_trap.tval  = irq_now ? WORD_W'(i_eseq_now) : trap_tval;
  end

  // Sequence and implication operators are outside the proof front end
`ifndef FORMAL

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_kill_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_kill |=> !o_kill);

  a_no_issue_in_kill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_kill |-> !i_issue);

  a_kill_closes_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_kill |-> !window_active_r);

  a_one_fetch_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_start, o_stop, o_entry_valid}
  ));

  a_no_issue_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_block |-> !i_issue && !i_dec_trap_valid && !i_halt_op && !i_seq_dec_trap_valid);

  a_issue_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> state_r == ST_RUNNING);

  a_issue_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_issue, i_dec_trap_valid, i_halt_op, i_run_req, i_step_req, i_halt_req, i_break_req,
       i_watch_req, i_irq_req}
  ) && (!i_issue || !$isunknown(
      i_issue_pc
  )));

  a_trap_report_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_trap_su.valid, i_trap_vmem.valid}
  ));

  a_no_trap_when_halted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_HALTED |-> !take_trap);

  a_released_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_start |=> o_block);

  a_quiet_after_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_STOPPING |-> !precise);

  // STATUS writes and rti of ages 1 to 3, traced again from dispatch
  logic       status_spec;
  logic [2:1] status_past_r;
  logic [2:1] ie_past_r;
  logic       kill_past_r;
  logic       commit_due_r;
  logic       rti_due_r;
  logic [1:0] restore_past_r;
  logic       entry_past_r;
  logic       youngest_clear;
  logic       youngest_set;
  logic       flight_busy;

  assign status_spec = i_csr_wr_spec.valid && i_csr_wr_spec.addr == CSR_STATUS;
  assign flight_busy = |{flight_r[2].status, flight_r[2].ivec, flight_r[2].tvec,
                         flight_r[3].status, flight_r[3].ivec, flight_r[3].tvec};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_past_r  <= '0;
      ie_past_r      <= '0;
      kill_past_r    <= 1'b0;
      commit_due_r   <= 1'b0;
      rti_due_r      <= 1'b0;
      restore_past_r <= '0;
      entry_past_r   <= 1'b0;
    end else begin
      status_past_r  <= {status_past_r[1], status_spec};
      ie_past_r      <= {ie_past_r[1], i_csr_wr_spec.data[STATUS_IE]};
      kill_past_r    <= kill_r;
      commit_due_r   <= flight_r[3].status && !kill_r;
      rti_due_r      <= age_rti_r[TRAP_PIPE_AGE] && !kill_r;
      restore_past_r <= {estatus_view[STATUS_HANDLER], estatus_view[STATUS_IE]};
      entry_past_r   <= o_trace_trap.valid && !o_precise;
    end
  end

  always_comb begin
    if (status_spec) youngest_set = i_csr_wr_spec.data[STATUS_IE];
    else if (status_past_r[1]) youngest_set = ie_past_r[1];
    else youngest_set = status_past_r[2] && ie_past_r[2];
    youngest_clear = (status_spec || status_past_r[1] || status_past_r[2]) && !youngest_set;
  end

  a_flight_reaches_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !kill_r |-> commit_due_r == (wr_status || wr_status_late));

  a_no_accept_behind_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) irq_start |-> !youngest_clear);

  a_accept_behind_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_irq_req && youngest_set && state_r == ST_RUNNING && !window_active_r && !debug_start
      && !kill_r && !kill_past_r |-> irq_start);

  a_rti_reaches_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !kill_r |-> rti_due_r == i_rti_commit);

  // The target of an rti issues when the rti is at age 3, with nothing
  // issued between them
  a_rti_youngest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      age_rti_r[TRAP_PIPE_AGE] && !kill_r |-> age_valid_r[TRAP_PIPE_AGE-1:1] == '0
      && !status_spec && !i_rti_commit);

  a_late_rti_in_estatus :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      late_commit_r && i_rti_commit |-> {estatus_r[STATUS_HANDLER], estatus_r[STATUS_IE]}
      == restore_past_r);

  a_late_keeps_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) late_commit_r |=> $stable(
      {status_ie_r, status_handler_r}
  ));

  a_late_after_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) late_commit_r |-> entry_past_r);

  a_late_commit_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) late_commit_r |-> age_valid_r == '0
      && !status_spec && !flight_busy);

  a_entry_clears_ie :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) late_commit_r |-> !ie_accept);

  // The sequencer restores a kernel that a cancelled rti resumed or dropped on
  // its own, so both views of a suspended kernel agree after the boundary
  a_precise_suspended :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      precise |=> estatus_r[STATUS_SUSPENDED] == i_suspended);

  a_precise_one_seq_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      precise |=> !(estatus_r[STATUS_SEQ_BUSY] && estatus_r[STATUS_SUSPENDED]));

  a_change_after_claim_cancels :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      claim_in_view && i_seq_change |=> i_trig_cancelled);

`endif

endmodule
