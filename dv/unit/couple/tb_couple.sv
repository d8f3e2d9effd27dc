// -----------------------------------------------------------------------------
// tb_couple.sv
// Coupling control testbench with a reference of its datasheet
// -----------------------------------------------------------------------------

module tb_couple;
  import mvd_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int CYCLES = 20000;
  localparam int KERNELS = 5;
  localparam int FETCH_BUSY_PERCENT = 60;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;
  int   seed = 1;

  always #5 clk = !clk;

  // Four kernels on separate I-Buff entries, two of them in IMEM block 0
  // The last kernel is a single packet inside kernel 0, so that its copy can
  // still be in flight when kernel 0 lands
  function automatic kdesc_t kernel(int index);
    kdesc_t k;
    k.start = PC_W'(index * 300 + 64);
    k.count = 7'(3 + index * 5);
    if (index == KERNELS - 1) begin
      k.start = PC_W'(66);
      k.count = 7'd1;
    end
    return k;
  endfunction

  // Kernel packets pop the queue at every fourth address
  function automatic logic [PACKET_W-1:0] packet_at(pc_t pc);
    logic [PACKET_W-1:0] p;
    p = '0;
    if (pc[1:0] == 2'd1) p[SLOT_V0*SLOT_W+:SLOT_W] = {V_ALU_VQ, 3'd0, 5'd1, 5'd2, 6'd0, 2'd2, 5'd0};
    else p[SLOT_V0*SLOT_W+:SLOT_W] = {V_ALU_VV, 3'd0, pc[4:0], 5'd2, 6'd3, 2'd2, 5'd0};
    return p;
  endfunction

  // ===========================================================================
  // Design under test
  // ===========================================================================

  typedef enum int {
    OP_NONE,
    OP_START_L,
    OP_WAIT,
    OP_IBPF,
    OP_RTI
  } op_e;

  op_e                            di_op;
  logic                           di_push;
  logic                           push_pipe      [    COMMIT_AGE];
  logic                           rti_pipe       [    COMMIT_AGE];
  logic         [     WORD_W-1:0] push_word      [    COMMIT_AGE];
  logic                           di_valid;
  kdesc_t                         di_kernel;
  logic                           block;
  logic                           flush;
  logic                           suspend;
  logic                           handler;
  logic         [     ESEQ_W-1:0] eseq_saved;
  logic                           bpush_valid;
  logic         [     WORD_W-1:0] bpush_data;
  logic                           su_issue;
  logic                           imem_grant;
  logic                           imem_rvalid;
  logic         [   PACKET_W-1:0] imem_rdata;
  logic                           fetch_busy;
  logic         [            2:0] fetch_block;

  logic                           loose;
  logic                           hold;
  logic                           bcq_short;
  logic                           coupling_trap;
  logic                           overwrite_trap;
  logic                           handler_trap;
  logic         [     WORD_W-1:0] bcq_word       [BCQ_HEAD_WORDS];
  logic         [ SREG_IDX_W-1:0] seq_rd_idx     [             2];
  logic         [     WORD_W-1:0] seq_rd_data    [             2];
  logic         [     WORD_W-1:0] csr_rd_data;
  logic                           seq_trap_valid;
  trap_cause_e                    seq_trap_cause;
  logic                           running;
  logic                           suspended;
  logic         [     ESEQ_W-1:0] eseq_now;
  vec_issue_t                     seq_vec;
  csr_wr_t                        bpop_wr_spec;
  csr_wr_t                        bpop_wr;
  trace_issue_t                   trace_seq;
  logic                           imem_valid;
  pc_t                            imem_pc;
  trig_rsp_t                      trig_rsp;
  logic         [HOLD_CAUSES-1:0] hold_cause;
  logic                           su_trap;

  assign seq_rd_data[0] = '0;
  assign seq_rd_data[1] = '0;
  assign su_trap        = di_valid && !block && (coupling_trap || overwrite_trap || handler_trap);

  mvd_couple dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_di_clean          (di_valid && !block),
      .i_op_start_l        (di_valid && di_op == OP_START_L),
      .i_op_wait           (di_valid && di_op == OP_WAIT),
      .i_op_vrel           (1'b0),
      .i_op_ibpf           (di_valid && di_op == OP_IBPF),
      .i_op_rti            (di_valid && di_op == OP_RTI),
      .i_di_kernel         (di_kernel),
      .i_di_pushes         (2'(di_valid && di_push)),
      .i_di_pops           (3'd0),
      .i_su_issue          (su_issue),
      .i_su_vec_issue      (1'b0),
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
      .i_bpush_valid       (bpush_valid),
      .i_bpush_data        (bpush_data),
      .i_csr_wr            ('0),
      .i_csr_rd_addr       (CSR_BCQ_COUNT),
      .o_csr_rd_data       (csr_rd_data),
      .i_block             (block),
      .i_flush             (flush),
      .i_suspend           (suspend),
      .i_kill              (1'b0),
      .i_rti_commit        (rti_pipe[COMMIT_AGE-1]),
      .i_handler           (handler),
      .i_estatus_mode      (1'b1),
      .i_eseq              (eseq_saved),
      .o_seq_dec_trap_valid(seq_trap_valid),
      .o_seq_dec_trap_cause(seq_trap_cause),
      .o_running           (running),
      .o_suspended         (suspended),
      .o_eseq_now          (eseq_now),
      .o_seq_vec           (seq_vec),
      .o_bpop_wr_spec      (bpop_wr_spec),
      .o_bpop_wr           (bpop_wr),
      .o_trace_issue       (trace_seq),
      .o_imem_valid        (imem_valid),
      .o_imem_pc           (imem_pc),
      .i_imem_grant        (imem_grant),
      .i_imem_rvalid       (imem_rvalid),
      .i_imem_rdata        (imem_rdata),
      .i_trig_req          ('0),
      .o_trig_rsp          (trig_rsp),
      .i_trig_armed        (1'b0),
      .i_trig_prefetch     ('0),
      .o_hold_cause        (hold_cause)
  );

  // ===========================================================================
  // IMEM side of fetch
  // ===========================================================================

  // Fetch takes one random block in most cycles, and the engine gets the rest
  assign imem_grant = imem_valid && !(fetch_busy && imem_pc[PC_W-1:8] == fetch_block);

  logic grant_r   [2];
  pc_t  grant_pc_r[2];

  always_ff @(posedge clk) begin
    grant_r[0]    <= imem_grant;
    grant_pc_r[0] <= imem_pc;
    grant_r[1]    <= grant_r[0];
    grant_pc_r[1] <= grant_pc_r[0];
  end

  assign imem_rvalid = grant_r[1];
  assign imem_rdata  = packet_at(grant_pc_r[1]);

  // ===========================================================================
  // Reference of the prefetch engine and resident table
  // ===========================================================================

  typedef struct {
    logic   valid;
    logic   last;
    pc_t    pc;
    kdesc_t kernel;
  } landing_t;

  kdesc_t   ref_queue   [$];
  kdesc_t   ref_table   [$];
  logic     ref_started;
  pc_t      ref_pc;
  int       ref_left;
  landing_t ref_land    [2];

  function automatic logic ref_resident(kdesc_t k);
    foreach (ref_table[i]) if (ref_table[i] == k) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic ref_queued(kdesc_t k);
    foreach (ref_queue[i]) if (ref_queue[i] == k) return 1'b1;
    for (int s = 0; s < 2; s++)
    if (ref_land[s].valid && ref_land[s].last && ref_land[s].kernel == k) return 1'b1;
    return 1'b0;
  endfunction

  // One reference step at the clock edge, from the inputs of the cycle
  task automatic ref_prefetch_step(logic request, kdesc_t k);
    logic     accepted;
    logic     grant;
    landing_t new_land;
    logic     enter;
    kdesc_t   landed;

    accepted = request && ref_queue.size() < PREFETCH_QUEUE;
    new_land = '{valid: 1'b0, last: 1'b0, pc: '0, kernel: '0};

    // Head read and grant
    if (ref_queue.size() > 0) begin
      pc_t pc;
      int  left;
      pc   = ref_started ? ref_pc : ref_queue[0].start;
      left = ref_started ? ref_left : int'(kernel_size(ref_queue[0].count));
      if (imem_valid !== 1'b1 || imem_pc !== pc) begin
        $display("ERROR %0d: prefetch address %h valid %b, reference %h", cycle, imem_pc,
                 imem_valid, pc);
        errors++;
      end
      grant = !(fetch_busy && pc[PC_W-1:8] == fetch_block);
      if (grant) begin
        new_land = '{valid: 1'b1, last: left == 1, pc: pc, kernel: ref_queue[0]};
        if (left == 1) begin
          void'(ref_queue.pop_front());
          ref_started = 1'b0;
        end else begin
          ref_started = 1'b1;
          ref_pc      = pc + PC_W'(1);
          ref_left    = left - 1;
        end
      end
    end else if (imem_valid !== 1'b0) begin
      $display("ERROR %0d: prefetch request with an empty queue", cycle);
      errors++;
    end

    // Completion of the landing copy, refused if a request that counts as
    // queued overlaps, including one being read or still in flight
    enter  = ref_land[1].valid && ref_land[1].last;
    landed = ref_land[1].kernel;
    if (enter) begin
      foreach (ref_queue[i]) if (kernel_overlap(ref_queue[i], landed)) enter = 1'b0;
      if (new_land.valid && kernel_overlap(new_land.kernel, landed)) enter = 1'b0;
      if (ref_land[0].valid && kernel_overlap(ref_land[0].kernel, landed)) enter = 1'b0;
      if (accepted && kernel_overlap(k, landed)) enter = 1'b0;
    end

    // Acceptance removes the overlapped table entries
    if (accepted) begin
      for (int i = ref_table.size() - 1; i >= 0; i--) begin
        if (kernel_overlap(k, ref_table[i])) ref_table.delete(i);
      end
      ref_queue.push_back(k);
    end
    if (enter) begin
      if (ref_table.size() == RESIDENT_SLOTS) void'(ref_table.pop_front());
      ref_table.push_back(landed);
    end

    ref_land[1] = ref_land[0];
    ref_land[0] = new_land;
  endtask

  // ===========================================================================
  // Reference of the kernel stream and the queue
  // ===========================================================================

  pc_t         ref_expect       [$];
  logic [31:0] ref_words        [$];
  int          claim_age;
  int          issued_packets;
  int          resumed;
  int          kernels_started;

  // ===========================================================================
  // Stimulus and checks
  // ===========================================================================

  int          block_left;
  int          handler_left;
  logic        suspend_due;
  logic        flush_due;
  logic        dispatch_request;
  int          traps;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    di_valid = 1'b0;
    di_op    = OP_NONE;
    di_push  = 1'b0;
    for (int a = 0; a < COMMIT_AGE; a++) begin
      push_pipe[a] = 1'b0;
      push_word[a] = '0;
      rti_pipe[a]  = 1'b0;
    end
    di_kernel       = kernel(0);
    block           = 1'b0;
    flush           = 1'b0;
    suspend         = 1'b0;
    handler         = 1'b0;
    eseq_saved      = '0;
    bpush_valid     = 1'b0;
    bpush_data      = '0;
    su_issue        = 1'b0;
    fetch_busy      = 1'b0;
    fetch_block     = '0;
    block_left      = 0;
    handler_left    = 0;
    suspend_due     = 1'b0;
    flush_due       = 1'b0;
    traps           = 0;
    ref_started     = 1'b0;
    ref_land[0]     = '{valid: 1'b0, last: 1'b0, pc: '0, kernel: '0};
    ref_land[1]     = '{valid: 1'b0, last: 1'b0, pc: '0, kernel: '0};
    claim_age       = -1;
    issued_packets  = 0;
    resumed         = 0;
    kernels_started = 0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      flush       = 1'b0;
      suspend     = 1'b0;

      // Fetch traffic
      fetch_busy  = $urandom_range(99) < FETCH_BUSY_PERCENT;
      fetch_block = 3'($urandom_range(7));

      // Trap-control windows of three cycles, ending in an interrupt entry, a
      // trap entry or nothing
      if (block_left > 0) begin
        block_left--;
        block = 1'b1;
        if (block_left == 0) begin
          suspend = suspend_due;
          flush   = flush_due;
          if (suspend_due) begin
            handler      = 1'b1;
            handler_left = $urandom_range(20, 3);
            eseq_saved   = eseq_now;
          end
          suspend_due = 1'b0;
          flush_due   = 1'b0;
        end
      end else begin
        block = 1'b0;
        if (!handler && $urandom_range(99) < 3) begin
          block_left  = 3;
          block       = 1'b1;
          suspend_due = 1'($urandom_range(1));
        end
      end

      // Pushes commit 4 cycles after their SU packet issued
      bpush_valid = push_pipe[COMMIT_AGE-1];
      bpush_data  = push_word[COMMIT_AGE-1];
      for (int a = COMMIT_AGE - 1; a > 0; a--) begin
        push_pipe[a] = push_pipe[a-1];
        push_word[a] = push_word[a-1];
      end
      push_pipe[0] = 1'b0;
      for (int a = COMMIT_AGE - 1; a > 0; a--) rti_pipe[a] = rti_pipe[a-1];
      rti_pipe[0] = 1'b0;

      // Dispatch: a new DI operation once the last one has issued
      if (!di_valid) begin
        di_valid = 1'b1;
        case ($urandom_range(
            9
        ))
          0, 1, 2: di_op = OP_START_L;
          3:       di_op = OP_WAIT;
          4:       di_op = OP_IBPF;
          default: di_op = OP_NONE;
        endcase
        di_kernel = kernel($urandom_range(KERNELS - 1));
        di_push   = $urandom_range(99) < 40;
      end
      if (handler) begin
        if (handler_left > 0) handler_left--;
        if (handler_left == 0) di_op = OP_RTI;
        else if (di_op != OP_WAIT) di_op = OP_NONE;
      end

      #1;
      su_issue = di_valid && !block && !hold && !coupling_trap && !overwrite_trap && !handler_trap;
      dispatch_request = (su_issue && di_op == OP_IBPF) || (di_valid && !block
          && di_op == OP_START_L && !ref_resident(di_kernel) && !ref_queued(di_kernel) &&
          !coupling_trap && !overwrite_trap && !handler_trap);
      #1;

      // Residency through the dispatch lookup
      if (dut.resident[LOOKUP_DISPATCH] !== ref_resident(di_kernel)) begin
        $display("ERROR %0d: resident %b for %h, reference %b", cycle,
                 dut.resident[LOOKUP_DISPATCH], di_kernel, ref_resident(di_kernel));
        errors++;
      end

      // Sequencer state against the reference stream
      if ((ref_expect.size() != 0) !== (running || suspended)) begin
        $display("ERROR %0d: sequencer busy %b suspended %b with %0d packets to go", cycle,
                 running, suspended, ref_expect.size());
        errors++;
      end

      ref_prefetch_step(dispatch_request, di_kernel);

      // A push is forwarded to a pop in its commit cycle
      if (bpush_valid) ref_words.push_back(bpush_data);

      // Kernel packets in order, the first one 2 cycles after start_l
      if (trace_seq.valid) begin
        if (ref_expect.size() == 0 || trace_seq.pc != ref_expect[0]) begin
          $display("ERROR %0d: kernel packet %h issued, expected %h", cycle, trace_seq.pc,
                   ref_expect.size() != 0 ? ref_expect[0] : '1);
          errors++;
        end else begin
          void'(ref_expect.pop_front());
          issued_packets++;
        end
        if (seq_vec.valid && vq_opcode(seq_vec.v0[31:26])) begin
          if (ref_words.size() == 0 || seq_vec.v0_scalar != ref_words[0]) begin
            $display("ERROR %0d: popped %h, expected %h", cycle, seq_vec.v0_scalar,
                     ref_words.size() != 0 ? ref_words[0] : '1);
            errors++;
          end else void'(ref_words.pop_front());
        end
      end
      if (claim_age >= 0) claim_age++;
      if (claim_age == START_L_LATENCY) begin
        if (!trace_seq.valid && !block) begin
          $display("ERROR %0d: no first kernel packet 2 cycles after start_l", cycle);
          errors++;
        end
        claim_age = -1;
      end
      if (flush && !handler) ref_expect.delete();

      // The design takes this cycle's inputs at the edge, and the bench moves
      // on after it
      @(posedge clk);
      #1;

      // A coupling trap of the DI packet ends the kernel at its boundary
      if (coupling_trap && di_valid && !block) begin
        block_left  = 3;
        flush_due   = 1'b1;
        suspend_due = 1'b0;
        di_valid    = 1'b0;
        traps++;
      end

      if (su_issue) begin
        di_valid     = 1'b0;
        push_pipe[0] = di_push;
        push_word[0] = $urandom;
        if (di_op == OP_START_L) begin
          for (int p = 0; p < int'(kernel_size(di_kernel.count)); p++) begin
            ref_expect.push_back(di_kernel.start + PC_W'(p));
          end
          claim_age = 0;
          kernels_started++;
        end
        if (di_op == OP_RTI) begin
          rti_pipe[0] = 1'b1;
          handler     = 1'b0;
          resumed++;
        end
      end
    end

    $display(
        "%0d kernels started, %0d kernel packets checked, %0d rti, %0d coupling traps, %0d errors",
        kernels_started, issued_packets, resumed, traps, errors);
    if (errors == 0 && kernels_started > 10 && issued_packets > 100 && resumed > 3) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
