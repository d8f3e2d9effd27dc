// -----------------------------------------------------------------------------
// tb_trace_largest.sv : trace encoder bench of the largest cycle
// -----------------------------------------------------------------------------

module tb_trace_largest;
  import mvd_pkg::*;
  import mvd_trace_pkg::*;

  localparam int MAX_CYCLES = 5000;
  localparam int FIFO_BYTES = 256;
  localparam int LARGEST_CYCLE = 58;
  localparam int STALLED_CYCLES = 8;
  localparam int RUN_CYCLES = 3;

  // Packet headers and lengths of the trace datasheet, section 3.1
  localparam logic [7:0] H_RUN_SU = 8'h01;
  localparam logic [7:0] H_RUN_K = 8'h02;
  localparam logic [7:0] H_VALUE = 8'h03;
  localparam logic [7:0] H_KSTART = 8'h04;
  localparam logic [7:0] H_KDROP = 8'h05;
  localparam logic [7:0] H_RETURN = 8'h06;
  localparam logic [7:0] H_ENTRY = 8'h07;
  localparam logic [7:0] H_HALT = 8'h08;
  localparam logic [7:0] H_RESUME = 8'h09;
  localparam logic [7:0] H_SYNC = 8'h0A;
  localparam logic [7:0] H_TS = 8'h0B;
  localparam logic [7:0] H_OVERFLOW = 8'h0C;
  localparam logic [7:0] H_END = 8'h0D;
  localparam logic [7:0] H_FLUSH = 8'h0E;

  localparam logic [APB_WIN_ADDR_W-1:0] OFFSET_CTRL = 'h0;
  localparam logic [APB_WIN_ADDR_W-1:0] OFFSET_SYNC = 'h4;
  localparam logic [APB_WIN_ADDR_W-1:0] OFFSET_STATUS = 'hC;
  localparam logic [31:0] CTRL_ALL = 32'hF;

  // Values of the largest cycle
  localparam pc_t KERNEL_START = 11'h100;
  localparam logic [6:0] KERNEL_COUNT = 7'd8;
  localparam pc_t RETURN_TARGET = 11'h123;
  localparam logic [29:0] RETURN_ESEQ = 30'h0800_5904;
  localparam pc_t ENTRY_EPC = 11'h045;
  localparam pc_t HANDLER_PC = 11'h410;
  localparam logic [4:0] ENTRY_LINE = 5'd4;
  localparam pc_t HALT_PC = 11'h077;
  localparam pc_t START_PC = 11'h200;
  localparam logic [31:0] VALUE_DATA = 32'h0001_0155;
  localparam csr_addr_t LP0_START_CSR = 12'h010;

  int     error_count = 0;

  // ===========================================================================
  // Clock, reset and the encoder
  // ===========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  apb_win_req_t apb_req;
  apb_win_rsp_t apb_rsp;
  logic su_issue, k_issue;
  trc_ctl_t ctl, ctl_r;
  trc_loop_t su_loop, su_loop_r;
  trc_seq_t seq, seq_r;
  trace_csr_t  csr_wr;
  trace_trap_t trap;
  logic entry_valid, kill, halt_pc_valid, start;
  pc_t entry_pc, halt_pc, start_pc, next_pc;
  logic mode, handler, estatus_mode;
  logic [           29:0] eseq;
  logic [           63:0] sys_time;
  logic [ ATB_DATA_W-1:0] atdata;
  logic [ATB_BYTES_W-1:0] atbytes;
  logic [   ATB_ID_W-1:0] atid;
  logic atvalid, atready, afvalid, afready;

  // The taps that the datasheet marks registered carry an event of cycle c in
  // c + 1, so the bench delays them by one cycle behind the others
  always @(posedge clk) begin
    ctl_r     <= ctl;
    su_loop_r <= su_loop;
    seq_r     <= seq;
  end

  mvd_trace dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_apb_req      (apb_req),
      .o_apb_rsp      (apb_rsp),
      .i_su_issue     (su_issue),
      .i_k_issue      (k_issue),
      .i_ctl          (ctl_r),
      .i_su_loop      (su_loop_r),
      .i_seq          (seq_r),
      .i_csr_wr       (csr_wr),
      .i_trap         (trap),
      .i_entry_valid  (entry_valid),
      .i_entry_pc     (entry_pc),
      .i_kill         (kill),
      .i_halt_pc_valid(halt_pc_valid),
      .i_halt_pc      (halt_pc),
      .i_start        (start),
      .i_start_pc     (start_pc),
      .i_next_pc      (next_pc),
      .i_mode         (mode),
      .i_handler      (handler),
      .i_estatus_mode (estatus_mode),
      .i_eseq         (eseq),
      .i_sys_time     (sys_time),
      .o_atdata       (atdata),
      .o_atbytes      (atbytes),
      .o_atid         (atid),
      .o_atvalid      (atvalid),
      .i_atready      (atready),
      .i_afvalid      (afvalid),
      .o_afready      (afready)
  );

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  always @(posedge clk) sys_time <= cycle + 1000;

  task automatic idle_events();
    su_issue           = 1'b0;
    k_issue            = 1'b0;
    ctl                = '0;
    su_loop            = '0;
    seq                = '0;
    csr_wr             = '0;
    trap               = '0;
    entry_valid        = 1'b0;
    entry_pc           = '0;
    kill               = 1'b0;
    halt_pc_valid      = 1'b0;
    halt_pc            = '0;
    start              = 1'b0;
    start_pc           = '0;
    // The kernel of the claim below runs and the SU stays in loose mode
    seq.kernel.running = 1'b1;
    seq.kernel.kernel  = '{start: KERNEL_START, count: KERNEL_COUNT};
    seq.kernel.next_pc = KERNEL_START;
  endtask

  task automatic apb_write(input logic [APB_WIN_ADDR_W-1:0] offset, input logic [31:0] data);
    @(negedge clk);
    apb_req = '{sel: 1'b1, write: 1'b1, addr: offset, wdata: data, strb: 4'hF};
    @(negedge clk);
    apb_req = '0;
  endtask

  task automatic apb_read(input logic [APB_WIN_ADDR_W-1:0] offset, output logic [31:0] data);
    @(negedge clk);
    apb_req = '{sel: 1'b1, write: 1'b0, addr: offset, wdata: '0, strb: 4'h0};
    #0.5 data = apb_rsp.rdata;
    @(negedge clk);
    apb_req = '0;
  endtask

  // One cycle of taken branches in the SU and loop-backs in the kernel, whose
  // E atoms only grow the open runs. ENTRY is written one cycle after its
  // boundary, so the boundary of the largest cycle's ENTRY comes with the
  // run cycle before it.
  task automatic run_cycle(input bit with_boundary);
    @(negedge clk);
    idle_events();
    su_issue             = 1'b1;
    k_issue              = 1'b1;
    ctl.atom_valid       = 1'b1;
    ctl.atom             = 1'b1;
    seq.loops.inner_hit  = 1'b1;
    seq.loops.inner_back = 1'b1;
    if (with_boundary) begin
      trap.valid  = 1'b1;
      trap.irq    = 1'b1;
      trap.line   = ENTRY_LINE;
      trap.pc     = ENTRY_EPC;
      trap.tval   = 32'(RETURN_ESEQ);
      entry_valid = 1'b1;
      entry_pc    = HANDLER_PC;
    end
  endtask

  task automatic run_cycles();
    repeat (RUN_CYCLES - 1) run_cycle(1'b0);
    run_cycle(1'b1);
  endtask

  // Every packet of the largest cycle of the trace datasheet, section 8
  task automatic largest_cycle(input bit with_flush);
    @(negedge clk);
    idle_events();
    su_issue                = 1'b1;
    k_issue                 = 1'b1;
    ctl.atom_valid          = 1'b1;
    ctl.atom                = 1'b1;
    ctl.rti_taken           = 1'b1;
    ctl.target              = RETURN_TARGET;
    seq.loops.inner_hit     = 1'b1;
    seq.loops.inner_back    = 1'b1;
    seq.kernel.claim        = 1'b1;
    seq.kernel.trigger      = 1'b1;
    seq.kernel.claim_kernel = '{start: KERNEL_START, count: KERNEL_COUNT};
    seq.kernel.drop         = 1'b1;
    csr_wr                  = '{valid: 1'b1, addr: LP0_START_CSR, data: VALUE_DATA};
    halt_pc_valid           = 1'b1;
    halt_pc                 = HALT_PC;
    start                   = 1'b1;
    start_pc                = START_PC;
    if (with_flush) afvalid = 1'b1;
  endtask

  initial begin
    apb_req      = '0;
    afvalid      = 1'b0;
    atready      = 1'b1;
    mode         = 1'b1;
    handler      = 1'b0;
    estatus_mode = 1'b1;
    eseq         = RETURN_ESEQ;
    next_pc      = 11'h040;
    idle_events();
  end

  // The flush request is held until o_afready
  always @(posedge clk) if (afvalid && afready) afvalid <= 1'b0;

  // ===========================================================================
  // Capture and packet split
  // ===========================================================================

  logic [7:0] stream[$];
  always @(posedge clk) begin
    if (rst_n && atvalid && atready)
      for (int index = 0; index <= int'(atbytes); index++) stream.push_back(atdata[8*index+:8]);
  end

  function automatic int packet_length(logic [7:0] header);
    if (header[7] || header[7:5] == 3'b010) return 1;
    if (header[7:5] == 3'b011) return 2;
    case (header)
      H_RUN_SU, H_RUN_K:   return 2;
      H_VALUE:             return 5;
      H_KSTART:            return 4;
      H_KDROP, H_OVERFLOW: return 1;
      H_RETURN:            return 8;
      H_HALT:              return 7;
      H_ENTRY:             return 12;
      H_RESUME:            return 4;
      H_SYNC:              return 29;
      H_TS:                return 5;
      H_END, H_FLUSH:      return 4;
      default:             return 0;
    endcase
  endfunction

  typedef struct {
    int           offset;
    logic [7:0]   header;
    logic [255:0] payload;
  } packet_t;

  // Splits the stream from byte first on; a header that is never sent or a
  // packet cut short is an error
  function automatic void split(input int first, output packet_t packets[$]);
    int offset;
    packets.delete();
    offset = first;
    while (offset < stream.size()) begin
      packet_t packet;
      int      length;
      length = packet_length(stream[offset]);
      if (length == 0 || offset + length > stream.size()) begin
        $error("byte %0d: header 0x%02h never sent or packet cut short", offset, stream[offset]);
        error_count++;
        return;
      end
      packet.offset  = offset;
      packet.header  = stream[offset];
      packet.payload = '0;
      for (int index = 1; index < length; index++)
      packet.payload[8*(index-1)+:8] = stream[offset+index];
      packets.push_back(packet);
      offset += length;
    end
  endfunction

  function automatic void expect_field(string what, logic [63:0] seen, logic [63:0] expected);
    if (seen !== expected) begin
      $error("%s is 0x%0h, expected 0x%0h", what, seen, expected);
      error_count++;
    end
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================

  // The packets of the largest cycle, in the order of section 5
  logic [7:0] largest_order[] = '{
      H_RUN_SU,
      H_RUN_K,
      H_VALUE,
      H_KSTART,
      H_RUN_SU,
      H_RUN_K,
      H_RETURN,
      H_KDROP,
      H_ENTRY,
      H_HALT,
      H_RESUME,
      H_TS,
      H_FLUSH
  };

  task automatic check_largest(input int first, input logic [31:0] time_low);
    packet_t packets[$];
    int      bytes;
    split(first, packets);
    if (packets.size() < largest_order.size()) begin
      $error("largest cycle: %0d packets, expected %0d", packets.size(), largest_order.size());
      error_count++;
      return;
    end
    bytes = 0;
    foreach (largest_order[index]) begin
      expect_field($sformatf("header of packet %0d of the largest cycle", index),
                   packets[index].header, largest_order[index]);
      bytes += packet_length(packets[index].header);
    end
    expect_field("bytes of the largest cycle", bytes, LARGEST_CYCLE);

    // VALUE: index 0 (LP0_START), data [16:0]
    expect_field("VALUE index", packets[2].payload[2:0], 0);
    expect_field("VALUE data", packets[2].payload[31:15], VALUE_DATA[16:0]);
    // KSTART: trigger, count, start
    expect_field("KSTART trigger", packets[3].payload[0], 1);
    expect_field("KSTART count", packets[3].payload[7:1], KERNEL_COUNT);
    expect_field("KSTART start", packets[3].payload[18:8], KERNEL_START);
    // Runs of one E atom each in group 4
    expect_field("RUN SU after group 3", packets[4].payload[7:0], 1);
    expect_field("RUN K after group 3", packets[5].payload[7:0], 1);
    // RETURN: target, mode, ESEQ, and kernel position 0 after the atom
    expect_field("RETURN target", packets[6].payload[10:0], RETURN_TARGET);
    expect_field("RETURN mode", packets[6].payload[11], 1);
    expect_field("RETURN eseq", packets[6].payload[41:12], RETURN_ESEQ);
    expect_field("RETURN k_pos", packets[6].payload[49:42], 0);
    // ENTRY: interrupt, line, entered, EPC, ESEQ, handler
    expect_field("ENTRY irq", packets[8].payload[0], 1);
    expect_field("ENTRY line", packets[8].payload[5:1], ENTRY_LINE);
    expect_field("ENTRY precise", packets[8].payload[6], 0);
    expect_field("ENTRY entered", packets[8].payload[7], 1);
    expect_field("ENTRY epc", packets[8].payload[44:34], ENTRY_EPC);
    expect_field("ENTRY eseq", packets[8].payload[74:45], RETURN_ESEQ);
    expect_field("ENTRY handler", packets[8].payload[85:75], HANDLER_PC);
    // HALT and RESUME
    expect_field("HALT su_next", packets[9].payload[30:20], HALT_PC);
    expect_field("RESUME start", packets[10].payload[10:0], START_PC);
    // TS of the cycle
    expect_field("TS time", packets[11].payload[31:0], time_low);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    packet_t        packets      [$];
    logic    [31:0] status;
    int             first;
    int             overflow_at;
    int             complete;
    logic    [31:0] largest_time;
    int             written;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    apb_write(OFFSET_SYNC, 32'h0);
    apb_write(OFFSET_CTRL, CTRL_ALL);
    repeat (20) @(negedge clk);

    // Largest cycle with the runs of both streams open before it
    first = stream.size();
    run_cycles();
    largest_cycle(1'b1);
    largest_time = sys_time[31:0];
    @(negedge clk);
    idle_events();
    repeat (60) @(negedge clk);
    check_largest(first, largest_time);
    if (afvalid) begin
      $error("flush of the largest cycle not done");
      error_count++;
    end

    // Full FIFO: the sink stalls while largest cycles arrive, so the FIFO
    // takes as many whole cycles as fit and drops the rest
    repeat (40) @(negedge clk);
    first   = stream.size();
    atready = 1'b0;
    repeat (STALLED_CYCLES) begin
      run_cycles();
      largest_cycle(1'b0);
    end
    @(negedge clk);
    idle_events();
    repeat (20) @(negedge clk);
    atready = 1'b1;
    repeat (400) @(negedge clk);

    split(first, packets);
    overflow_at = -1;
    complete    = 0;
    written     = 0;
    foreach (packets[index]) begin
      if (packets[index].header == H_OVERFLOW && overflow_at < 0) overflow_at = index;
      if (overflow_at < 0 && packets[index].header == H_RESUME) complete++;
      if (overflow_at < 0) written += packet_length(packets[index].header);
    end
    if (overflow_at < 0 || overflow_at + 1 >= packets.size() ||
        packets[overflow_at+1].header != H_SYNC) begin
      $error("full FIFO: no OVERFLOW followed by SYNC (%0d packets)", packets.size());
      error_count++;
    end
    // A cycle is dropped only when fewer bytes than its own are free, so the
    // bytes written before the drop fill more than FIFO_BYTES - LARGEST_CYCLE
    if (written <= FIFO_BYTES - LARGEST_CYCLE || written > FIFO_BYTES + ATB_DATA_W / 8) begin
      $error("full FIFO: %0d bytes before the OVERFLOW, expected %0d to %0d", written,
             FIFO_BYTES - LARGEST_CYCLE + 1, FIFO_BYTES + ATB_DATA_W / 8);
      error_count++;
    end
    apb_read(OFFSET_STATUS, status);
    expect_field("STATUS.OVERFLOWS", status[15:0], 1);
    expect_field("STATUS.EMPTY", status[16], 1);
    $display(
        "largest cycle of %0d bytes checked, %0d bytes and %0d whole largest cycles before the overflow",
        LARGEST_CYCLE, written, complete);
    if (error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", error_count);
    $finish;
  end

  initial begin
    #(2 * MAX_CYCLES);
    $error("bench still running after %0d cycles", MAX_CYCLES);
    $display("TEST FAILED (watchdog)");
    $finish;
  end

endmodule
