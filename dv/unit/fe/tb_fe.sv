// -----------------------------------------------------------------------------
// tb_fe.sv
// Front-end testbench with a scalar unit stub
// -----------------------------------------------------------------------------

module tb_fe;
  import mvd_pkg::*;

  // ===========================================================================
  // Clock, reset and settings
  // ===========================================================================

  localparam int WATCHDOG_CYCLES = 4000;
  localparam int RUN_CYCLE = 20;

  logic clk;
  logic rst_n;
  int   cycle;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    cycle = 0;
  end

  always #5 clk = !clk;

  string                    prog_file;
  string                    cfg_file;
  string                    log_file;
  int                       log_fd;

  // Stimulus read from the configuration file
  logic  [            31:0] regs              [SREG_COUNT];
  logic  [  PRED_COUNT-1:0] preds = 8'h01;
  logic  [    VA_COUNT-1:0] va_half = '0;
  logic                     trap_halt = 1'b1;
  pc_t                      start_pc = '0;
  int                       irq_cycle = -1;
  int                       irq_line = 0;
  int                       halt_cycle = -1;
  pc_t                      inject_pc = '0;
  int                       inject_count = 0;
  logic  [TRAP_CAUSE_W-1:0] inject_cause = '0;
  logic  [            31:0] inject_tval = '0;
  int                       ext_stress = 0;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic start, stop, entry_valid, restore, kill;
  pc_t entry_pc;
  logic issue, branch_valid, halt_stop, setup_valid, setup_lid;
  pc_t branch_pc, setup_start, setup_end;
  logic [LOOP_COUNT_W-1:0] setup_count;
  logic                    di_valid;
  pc_t di_pc, di_next_pc, next_pc;
  logic [PACKET_W-1:0] di_packet;
  logic [WORD_W-1:0] loop_csr_rd_data, core_csr_rd_data;
  csr_addr_t csr_rd_addr;
  csr_wr_t csr_wr, csr_wr_spec;
  imem_req_t imem_req;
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
  trace_issue_t                  trace_issue;
  trace_csr_t                    trace_csr0;
  trace_trap_t                   trace_trap;
  trap_report_t trap_su, trap_vmem;
  logic run_req, halt_req, irq_req, irq_ack;
  logic halted, running, halt_pc_valid, trap_valid;
  pc_t halt_pc, trap_pc;
  logic [TRAP_CAUSE_W-1:0] trap_cause;
  logic [      WORD_W-1:0] trap_tval;

  // Coupling control, which stays in tight mode with no kernels here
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
  logic       [TRAP_CAUSE_W-1:0] irq_ack_line;
  vec_issue_t                    seq_vec;
  csr_wr_t bpop_wr_spec, bpop_wr;
  trace_issue_t              trace_seq;
  trig_cmd_t                 trig_cmd;
  trig_rsp_t                 trig_rsp;
  logic         [WORD_W-1:0] couple_csr_rd_data;
  logic pf_valid, pf_grant, pf_rvalid;
  logic [HOLD_CAUSES-1:0] hold_cause;
  pc_t                    pf_pc;
  logic [   PACKET_W-1:0] pf_rdata;

  mvd_fetch u_fetch (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_start       (start),
      .i_start_pc    (start_pc),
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
      .i_imem_req    (imem_req),
      .o_imem_grant  (imem_grant),
      .o_imem_rvalid (imem_rvalid),
      .o_imem_rdata  (imem_rdata)
  );

  mvd_dispatch u_dispatch (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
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
      .i_pred            (preds),
      .o_vec_issue       (vec_issue),
      .i_va_half         (va_half),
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
      .o_trace_issue     (trace_issue),
      .o_trace_csr0      (trace_csr0)
  );

  mvd_csr u_csr (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_issue             (issue),
      .i_issue_pc          (su_pc),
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
      .i_csr_wr            (csr_wr),
      .i_next_pc           (next_pc),
      .o_start             (start),
      .o_stop              (stop),
      .o_entry_valid       (entry_valid),
      .o_entry_pc          (entry_pc),
      .o_restore           (restore),
      .o_kill              (kill),
      .i_trap_su           (trap_su),
      .i_trap_vmem         (trap_vmem),
      .i_run_req           (run_req),
      .i_step_req          (1'b0),
      .i_halt_req          (halt_req),
      .i_break_req         (1'b0),
      .i_watch_req         (1'b0),
      .i_trap_halt         (trap_halt),
      .o_halted            (halted),
      .o_running           (running),
      .o_halt_pc_valid     (halt_pc_valid),
      .o_halt_pc           (halt_pc),
      .o_trap_valid        (trap_valid),
      .o_trap_cause        (trap_cause),
      .o_trap_pc           (trap_pc),
      .o_trap_tval         (trap_tval),
      .o_active            (),
      .o_window            (),
      .o_precise           (),
      .i_irq_req           (irq_req),
      .i_irq_line          (TRAP_CAUSE_W'(irq_line)),
      .o_irq_ack           (irq_ack),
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
      .o_irq_ack_line      (irq_ack_line),
      .o_trace_trap        (trace_trap)
  );

  mvd_couple u_couple (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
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
      .i_va_half           (va_half),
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
      .i_trig_req          ('0),
      .o_trig_rsp          (trig_rsp),
      .i_trig_armed        (1'b0),
      .i_trig_prefetch     ('0),
      .o_hold_cause        (hold_cause)
  );

  assign seq_rd_data[0] = rd_data[2];
  assign seq_rd_data[1] = rd_data[3];

  // ===========================================================================
  // Scalar unit stub
  // ===========================================================================

  // Register reads see only the values set by the test and csrr/jal writes,
  // which is enough for jr, loop counts and csrw.
  for (genvar k = 0; k < 4; k++) begin : g_rd
    assign rd_data[k] = regs[rd_idx[k]];
  end

  always @(posedge clk) begin
    if (ctl_wr_valid && ctl_wr_idx != '0) regs[ctl_wr_idx] <= ctl_wr_data;
  end

  // Precise trap at age 3 of the chosen occurrence of a packet
  logic [3:1] age_valid;
  pc_t        age_pc    [4];
  int         seen;
  logic [3:1] age_hit;

  always @(posedge clk) begin
    if (!rst_n || kill) begin
      age_valid <= '0;
      age_hit   <= '0;
    end else begin
      age_valid <= {age_valid[2:1], issue};
      age_hit <= {
        age_hit[2:1], issue && inject_count > 0 && su_pc == inject_pc && seen + 1 == inject_count
      };
    end
    if (issue && su_pc == inject_pc) seen <= seen + 1;
    age_pc[1] <= su_pc;
    age_pc[2] <= age_pc[1];
    age_pc[3] <= age_pc[2];
  end

  always_comb begin
    trap_su       = '0;
    trap_su.valid = age_valid[3] && age_hit[3];
    trap_su.cause = trap_cause_e'(inject_cause);
    trap_su.tval  = inject_tval;
    trap_vmem     = '0;
  end

  // ===========================================================================
  // Configuration
  // ===========================================================================

  task automatic read_config();
    int                     fd;
    string                  key;
    int                     value;
    logic  [SREG_IDX_W-1:0] idx;
    fd = $fopen(cfg_file, "r");
    if (fd == 0) $fatal(1, "cannot open %s", cfg_file);
    while ($fscanf(
        fd, "%s", key
    ) == 1) begin
      case (key)
        "reg": begin
          void'($fscanf(fd, "%d %h", idx, value));
          regs[idx] = value;
        end
        "pred": void'($fscanf(fd, "%h", preds));
        "va_half": void'($fscanf(fd, "%h", va_half));
        "trap_halt": void'($fscanf(fd, "%d", trap_halt));
        "start": void'($fscanf(fd, "%h", start_pc));
        "irq": void'($fscanf(fd, "%d %d", irq_cycle, irq_line));
        "halt_req": void'($fscanf(fd, "%d", halt_cycle));
        "ext_stress": void'($fscanf(fd, "%d", ext_stress));
        "inject":
        void'($fscanf(fd, "%h %d %d %h", inject_pc, inject_count, inject_cause, inject_tval));
        default: $fatal(1, "unknown key %s", key);
      endcase
    end
    $fclose(fd);
  endtask

  // ===========================================================================
  // IMEM load through the external port
  // ===========================================================================

  logic [PACKET_W-1:0] image [IMEM_PACKETS];
  logic                loaded[IMEM_PACKETS];

  // The request is written as a whole so that back-to-back accesses keep it
  // valid, and the caller drops it after its last access.
  task automatic ext_access(logic write, pc_t packet, logic [PACKET_W-1:0] wdata,
                            logic [PACKET_W/8-1:0] wbe);
    imem_req <= '{valid: 1'b1, write: write, packet: packet, wdata: wdata, wbe: wbe};
    do @(posedge clk); while (!imem_grant);
  endtask

  // Every packet is written as a full packet of zeros, then in two halves
  // with partial byte enables, so that both write paths are used.
  task automatic load_program();
    int                  fd;
    pc_t                 addr;
    logic [PACKET_W-1:0] data;
    int                  errors = 0;
    for (int p = 0; p < IMEM_PACKETS; p++) loaded[p] = 1'b0;
    fd = $fopen(prog_file, "r");
    if (fd == 0) $fatal(1, "cannot open %s", prog_file);
    while ($fscanf(
        fd, "%h %h", addr, data
    ) == 2) begin
      image[addr]  = data;
      loaded[addr] = 1'b1;
      ext_access(1'b1, pc_t'(addr), '0, '1);
      ext_access(1'b1, pc_t'(addr), data, 32'h0000_ffff);
      ext_access(1'b1, pc_t'(addr), data, 32'hffff_0000);
    end
    $fclose(fd);
    imem_req.valid <= 1'b0;
    @(posedge clk);

    // Read back
    for (int p = 0; p < IMEM_PACKETS; p++) begin
      if (loaded[p]) begin
        ext_access(1'b0, pc_t'(p), '0, '0);
        imem_req.valid <= 1'b0;
        @(posedge clk);
        #1;
        if (!imem_rvalid || imem_rdata !== image[p]) begin
          $display("ERROR: IMEM read back of packet %0h", p);
          errors++;
        end
      end
    end
    if (errors != 0) $fatal(1, "IMEM load failed");
  endtask

  // While the core runs, packets are read back and rewritten with their own
  // bytes through the read-merge-write path, so fetch must keep winning.
  int stress_errors = 0;

  task automatic stress_port();
    for (int round = 0; round < 4; round++) begin
      for (int p = 0; p < IMEM_PACKETS; p++) begin
        if (loaded[p]) begin
          ext_access(1'b1, pc_t'(p), image[p], 32'h00ff_ff00);
          ext_access(1'b0, pc_t'(p), '0, '0);
          imem_req.valid <= 1'b0;
          @(posedge clk);
          #1;
          if (!imem_rvalid || imem_rdata !== image[p]) stress_errors++;
        end
      end
    end
    if (stress_errors != 0)
      $display("ERROR: %0d external reads differ while running", stress_errors);
  endtask

  // ===========================================================================
  // Run and log
  // ===========================================================================

  int   run_at = -1;
  logic halted_d;

  always @(posedge clk) begin
    int rel;
    rel = cycle - run_at;
    if (run_at >= 0) begin
      if (trace_issue.valid) $fdisplay(log_fd, "%08d I %03h", rel, trace_issue.pc);
      if (trace_trap.valid) begin
        $fdisplay(log_fd, "%08d T %02h %03h %08h", rel,
                  trace_trap.irq ? 8'h20 + 8'(trace_trap.line) : 8'(trace_trap.cause),
                  trace_trap.pc, trace_trap.tval);
      end
      if (kill) $fdisplay(log_fd, "%08d K", rel);
      if (ctl_wr_valid) $fdisplay(log_fd, "%08d W %02h %08h", rel, ctl_wr_idx, ctl_wr_data);
      if (irq_ack) $fdisplay(log_fd, "%08d A %02d", rel, irq_line);
      if (trace_csr0.valid)
        $fdisplay(log_fd, "%08d C %03h %08h", rel, trace_csr0.addr, trace_csr0.data);
      if (halted && !halted_d) $fdisplay(log_fd, "%08d H %03h", rel, halt_pc);
    end
    halted_d <= halted;
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    for (int r = 0; r < SREG_COUNT; r++) regs[r] = '0;
    seen     = 0;
    halted_d = 1'b1;
    if (!$value$plusargs("prog=%s", prog_file)) $fatal(1, "missing +prog");
    if (!$value$plusargs("cfg=%s", cfg_file)) $fatal(1, "missing +cfg");
    if (!$value$plusargs("log=%s", log_file)) $fatal(1, "missing +log");
    read_config();
    imem_req = '0;
    run_req  = 1'b0;
    halt_req = 1'b0;
    irq_req  = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    load_program();
    repeat (RUN_CYCLE) @(posedge clk);

    // The run request is asserted in cycle E + 1
    log_fd = $fopen(log_file, "w");
    run_at = cycle;
    run_req <= 1'b1;
    @(posedge clk);
    run_req <= 1'b0;
    while (halted) @(posedge clk);
    if (ext_stress != 0)
      fork
        stress_port();
      join_none
    fork
      begin
        while (!(halted && !halted_d)) @(posedge clk);
      end
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $display("ERROR: watchdog");
        $fdisplay(log_fd, "WATCHDOG");
      end
    join_any
    repeat (2) @(posedge clk);
    $fclose(log_fd);
    $finish;
  end

  // Interrupt line rises in cycle T, so the request arrives in T + 1 and is
  // held until the acknowledge. Debug halt is a one-cycle pulse.
  always @(posedge clk) begin
    if (run_at >= 0 && irq_cycle >= 0 && cycle - run_at == irq_cycle) irq_req <= 1'b1;
    else if (irq_ack) irq_req <= 1'b0;
    halt_req <= run_at >= 0 && halt_cycle >= 0 && cycle - run_at + 1 == halt_cycle;
  end

  // ===========================================================================
  // Interface checks
  // ===========================================================================

  // The registered trap report repeats the trace of the cycle before
  a_trap_report :
  assert property (@(posedge clk) disable iff (!rst_n) trap_valid |-> $past(
      trace_trap.valid
  ) && trap_cause == $past(
      trace_trap.cause
  ) && trap_pc == $past(
      trace_trap.pc
  ) && trap_tval == $past(
      trace_trap.tval
  ));

  a_halt_pc_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) halt_pc_valid == (halted && !$past(halted)));

  a_running :
  assert property (@(posedge clk) disable iff (!rst_n) running == !halted);

  a_su_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      su_valid == issue && (!su_valid || {su_sls, su_s1, su_s0} == di_packet[95:0]));

  a_vec_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      vec_issue.valid == (issue && di_packet[255:128] != '0) && (!vec_issue.valid
      || {vec_issue.vl1, vec_issue.vl0, vec_issue.v1, vec_issue.v0} == di_packet[255:128]
      && vec_issue.pc == di_pc && !vec_issue.stream
      && vec_issue.v0_scalar == regs[di_packet[140:135]]
      && vec_issue.v1_scalar == regs[di_packet[172:167]]));

  // A speculative write reaches commit three cycles later unless killed
  a_csr_spec_then_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_wr_spec.valid ##1 !kill [*3] |-> csr_wr.valid && csr_wr.addr == $past(
      csr_wr_spec.addr, 3
  ) && csr_wr.data == $past(
      csr_wr_spec.data, 3
  ));

  // The next PC that fetch gives for an issuing packet is the next DI packet
  a_di_next_pc :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && !branch_valid && !halt_stop && !stop && !entry_valid ##1 di_valid
      |-> di_pc == $past(
      di_next_pc
  ));

endmodule
