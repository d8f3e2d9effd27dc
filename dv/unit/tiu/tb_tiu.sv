// -----------------------------------------------------------------------------
// tb_tiu.sv
// Random and directed test of the interrupt and trigger unit
// -----------------------------------------------------------------------------

module tb_tiu;
  import mvd_pkg::*;

  localparam int ENTRIES = TRIG_ENTRIES;
  localparam int LINES = IRQ_LINES;
  localparam logic [LINES-1:0] OUT_LINES = 32'hE000_0000;

  // ===========================================================================
  // Phases
  // ===========================================================================

  typedef enum int {
    PH_EDGES,
    PH_STEP_ONE,
    PH_STEP_RANDOM,
    PH_HOLD,
    PH_PAST,
    PH_MANY_DUE,
    PH_REFUSED,
    PH_CANCELLED,
    PH_CONFLICT,
    PH_RESET,
    PH_MIXED,
    PH_COUNT
  } phase_e;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                            clk;
  logic                            rst_n;
  logic         [       LINES-1:0] irq;
  logic         [            63:0] sys_time;
  logic                            out_irq;
  logic                            irq_req;
  logic         [TRAP_CAUSE_W-1:0] irq_line;
  logic                            irq_ack;
  logic         [TRAP_CAUSE_W-1:0] irq_ack_line;
  logic                            dma_done;
  logic                            dma_error;
  trig_cmd_t                       trig_cmd;
  trig_req_t                       trig_req;
  trig_rsp_t                       trig_rsp;
  logic                            trig_armed;
  trig_req_t                       trig_prefetch;
  csr_addr_t                       csr_rd_addr;
  logic         [            31:0] csr_rd_data;
  csr_wr_t                         csr_wr;
  apb_win_req_t                    apb_req;
  apb_win_rsp_t                    apb_rsp;
  logic         [             3:0] late_count;

  mvd_tiu dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_irq          (irq),
      .i_sys_time     (sys_time),
      .o_irq          (out_irq),
      .o_irq_req      (irq_req),
      .o_irq_line     (irq_line),
      .i_irq_ack      (irq_ack),
      .i_irq_ack_line (irq_ack_line),
      .i_dma_done     (dma_done),
      .i_dma_error    (dma_error),
      .i_trig_cmd     (trig_cmd),
      .o_trig_req     (trig_req),
      .i_trig_rsp     (trig_rsp),
      .o_trig_armed   (trig_armed),
      .o_trig_prefetch(trig_prefetch),
      .i_csr_rd_addr  (csr_rd_addr),
      .o_csr_rd_data  (csr_rd_data),
      .i_csr_wr       (csr_wr),
      .i_apb_req      (apb_req),
      .o_apb_rsp      (apb_rsp),
      .o_late_count   (late_count)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Reference state, written from the datasheet
  // ===========================================================================

  // Interrupts
  logic   [LINES-1:0] ref_lines_prev;
  logic   [LINES-1:0] ref_pending;
  logic   [LINES-1:0] ref_enable;
  logic   [LINES-1:0] ref_out_enable;
  logic               ref_out_irq;

  // Trigger entries. A decision may happen from arm cycle + 3.
  logic               ref_armed       [ENTRIES];
  longint             ref_arm_cycle   [ENTRIES];
  logic   [     63:0] ref_at          [ENTRIES];
  logic   [     17:0] ref_desc        [ENTRIES];
  logic               ref_late        [ENTRIES];
  logic   [     63:0] ref_late_time   [ENTRIES];
  logic               ref_prefetch    [ENTRIES];
  logic               ref_claim;
  int                 ref_claim_entry;
  logic   [     63:0] ref_claim_time;

  // Time at the port in each cycle
  logic   [     63:0] time_at         [longint];

  longint             cycle;
  int                 errors;
  int                 checks;

  // Coverage counts, each of which must be reached
  int                 n_started;
  int                 n_late_past;
  int                 n_late_refused;
  int                 n_late_lost;
  int                 n_late_cancel;
  int                 n_multi_due;
  int                 n_acks;
  int                 n_conflicts;
  int                 n_cmd_conflicts;
  int                 n_prefetch;
  int                 n_out_irq_rise;
  int                 n_edges;
  int                 n_first_access;
  int                 n_resets;
  int                 n_hold_due;
  int                 n_step_due;
  int                 n_carry_due;

  function automatic void report(string text);
    errors++;
    if (errors < 30) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic void expect_eq(string what, logic [63:0] actual, logic [63:0] expected);
    checks++;
    if (actual !== expected) report($sformatf("%s: %h, expected %h", what, actual, expected));
  endfunction

  function automatic void ref_reset();
    ref_pending    = '0;
    ref_enable     = '0;
    ref_out_enable = '0;
    ref_out_irq    = 1'b0;
    ref_claim      = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      ref_armed[e]     = 1'b0;
      ref_arm_cycle[e] = 0;
      ref_at[e]        = '0;
      ref_desc[e]      = '0;
      ref_late[e]      = 1'b0;
      ref_late_time[e] = '0;
      ref_prefetch[e]  = 1'b0;
    end
  endfunction

  // ===========================================================================
  // Reference: outputs of the current cycle
  // ===========================================================================

  // Due and late-at-once entries of cycle n, from the crossing rule
  function automatic void ref_decide(longint n, output logic due[ENTRIES],
                                     output logic past[ENTRIES]);
    for (int e = 0; e < ENTRIES; e++) begin
      logic [63:0] previous;
      logic [63:0] current;
      due[e]  = 1'b0;
      past[e] = 1'b0;
      if (ref_armed[e] && n >= ref_arm_cycle[e] + 3) begin
        previous = time_at[n-3];
        current  = time_at[n-2];
        if (n == ref_arm_cycle[e] + 3 && previous >= ref_at[e]) past[e] = 1'b1;
        else if (previous < ref_at[e] && current >= ref_at[e]) due[e] = 1'b1;
      end
    end
  endfunction

  function automatic int lowest_line(logic [LINES-1:0] bits);
    for (int l = 0; l < LINES; l++) if (bits[l]) return l;
    return -1;
  endfunction

  function automatic logic [31:0] ref_word(int word);
    int line;
    if (word == 0) return ref_pending;
    if (word == 1) return ref_enable;
    if (word == 3) begin
      line = lowest_line(ref_pending & ref_enable);
      return (line < 0) ? 32'd0 : (32'h8000_0000 | 32'(line));
    end
    if (word == 4) return ref_out_enable;
    if (word == 5) return ref_lines_prev;
    if (word == 8) begin
      logic [31:0] mask;
      mask = '0;
      for (int e = 0; e < ENTRIES; e++) mask[e] = ref_armed[e];
      return mask;
    end
    if (word == 11) begin
      logic [31:0] mask;
      mask = '0;
      for (int e = 0; e < ENTRIES; e++) mask[e] = ref_late[e];
      return mask;
    end
    if (word >= 16 && word < 48 && (word % 4) != 3) begin
      int e;
      e = (word - 16) / 4;
      case ((word - 16) % 4)
        0:       return ref_at[e][31:0];
        1:       return ref_at[e][63:32];
        default: return 32'(ref_desc[e]);
      endcase
    end
    if (word >= 48) begin
      int e;
      e = (word - 48) / 2;
      return (word % 2 == 0) ? ref_late_time[e][31:0] : ref_late_time[e][63:32];
    end
    return '0;
  endfunction

  function automatic logic word_mapped(int word);
    if (word <= 5 || (word >= 8 && word <= 11)) return 1'b1;
    if (word >= 16 && word < 48) return (word % 4) != 3;
    return word >= 48;
  endfunction

  // ===========================================================================
  // Coupling control model of the bench
  // ===========================================================================

  logic          tb_claim_open;
  logic   [63:0] tb_claim_at;
  logic          ref_prefetch_before[ENTRIES];
  logic          ref_armed_before   [ENTRIES];
  longint        tb_claim_close;
  logic          tb_claim_cancel;
  int            ok_percent;
  int            cancel_percent;

  // ===========================================================================
  // Stimulus of one cycle
  // ===========================================================================

  phase_e        phase;
  logic   [63:0] next_time;
  int            hold_left;
  logic          first_after_reset;

  function automatic logic [63:0] near_time(int below, int above);
    return sys_time + 64'($signed($urandom_range(0, below + above)) - below);
  endfunction

  function automatic logic [31:0] random_desc();
    return 32'($urandom_range(0, 32'h3FFFF));
  endfunction

  // A random core write to the window, mostly to useful words
  function automatic csr_wr_t random_csr_write();
    csr_wr_t wr;
    int      word;
    int      e;
    wr.valid = 1'b1;
    e        = $urandom_range(0, ENTRIES - 1);
    case ($urandom_range(
        0, 11
    ))
      0:       word = 0;
      1:       word = 1;
      2:       word = 2;
      3:       word = 4;
      4:       word = 9;
      5:       word = 10;
      6:       word = 11;
      7:       word = 16 + 4 * e;
      8:       word = 17 + 4 * e;
      9:       word = 18 + 4 * e;
      10:      word = $urandom_range(0, 63);
      default: word = -1;
    endcase
    if (word < 0) wr.addr = 12'($urandom_range(0, 12'hFFF));
    else wr.addr = CSR_IRQ_BASE + 12'(word);
    wr.data = $urandom;
    if (word == 16 + 4 * e) wr.data = near_time(20, 60);
    if (word == 17 + 4 * e) wr.data = sys_time[63:32];
    if (word == 18 + 4 * e) wr.data = random_desc();
    if (word == 9 || word == 10 || word == 11) wr.data = 32'($urandom_range(0, 255));
    if (word == 2 || word == 0) wr.data = $urandom & $urandom;
    return wr;
  endfunction

  function automatic apb_win_req_t random_apb(int word_hint);
    apb_win_req_t req;
    int           word;
    req.sel   = 1'b1;
    req.write = $urandom_range(0, 1);
    word      = (word_hint >= 0) ? word_hint : $urandom_range(0, 63);
    req.addr  = 10'(4 * word);
    req.wdata = $urandom;
    if (word >= 16 && word < 48 && word % 4 == 0) req.wdata = near_time(20, 60);
    if (word >= 16 && word < 48 && word % 4 == 1) req.wdata = sys_time[63:32];
    if (word >= 16 && word < 48 && word % 4 == 2) req.wdata = random_desc();
    if (word == 9 || word == 10 || word == 11) req.wdata = 32'($urandom_range(0, 255));
    req.strb = req.write ? 4'($urandom_range(1, 15)) : 4'h0;
    if (req.write && $urandom_range(0, 2) != 0) req.strb = 4'hF;
    return req;
  endfunction

  task automatic drive_cycle();
    logic [LINES-1:0] flips;
    int               word;

    // Time
    if (hold_left > 0) begin
      hold_left--;
    end else begin
      case (phase)
        PH_STEP_ONE: next_time = sys_time + 1;
        PH_HOLD: begin
          next_time = sys_time + 64'($urandom_range(1, 3));
          hold_left = $urandom_range(0, 6);
        end
        PH_STEP_RANDOM, PH_MIXED: begin
          case ($urandom_range(
              0, 19
          ))
            0:       next_time = sys_time + 64'($urandom_range(100, 5000));
            1:       next_time = sys_time - 64'($urandom_range(1, 20));
            default: next_time = sys_time + 64'($urandom_range(0, 7));
          endcase
        end
        default:     next_time = sys_time + 64'($urandom_range(0, 3));
      endcase
    end
    sys_time = next_time;

    // Interrupt lines and events
    flips    = '0;
    if ($urandom_range(0, 3) == 0) flips[$urandom_range(0, LINES-1)] = 1'b1;
    if (phase == PH_EDGES && $urandom_range(0, 1) == 0) flips = $urandom & $urandom & $urandom;
    irq          = irq ^ flips;
    dma_done     = $urandom_range(0, 30) == 0;
    dma_error    = $urandom_range(0, 40) == 0;

    // Interrupt entry: mostly the requested line, sometimes any line
    irq_ack      = rst_n && $urandom_range(0, 5) == 0;
    irq_ack_line = irq_req && $urandom_range(0, 3) != 0 ? irq_line : 5'($urandom_range(0, 31));

    // Core writes and trigger commands never share a cycle
    csr_wr       = '0;
    trig_cmd     = '0;
    if (rst_n) begin
      case ($urandom_range(
          0, 9
      ))
        0, 1:    csr_wr = random_csr_write();
        2, 3: begin
          trig_cmd.valid  = 1'b1;
          trig_cmd.arm    = $urandom_range(0, 4) != 0;
          trig_cmd.entry  = 3'($urandom_range(0, ENTRIES - 1));
          trig_cmd.at     = (phase == PH_PAST) ? near_time(40, 2) : near_time(5, 40);
          trig_cmd.kernel = kdesc_t'(random_desc());
        end
        default: ;
      endcase
    end

    // Bus access
    apb_req = '0;
    if (rst_n && $urandom_range(0, 2) == 0) apb_req = random_apb(-1);
    if (rst_n && phase == PH_MANY_DUE && $urandom_range(0, 3) == 0) begin
      // Arm several entries with one time through the bus
      apb_req       = random_apb(9);
      apb_req.write = 1'b1;
      apb_req.strb  = 4'hF;
      apb_req.wdata = 32'($urandom_range(0, 255));
    end
    if (rst_n && phase == PH_MANY_DUE && $urandom_range(0, 2) == 0 && !csr_wr.valid) begin
      trig_cmd      = '0;
      word          = 16 + 4 * $urandom_range(0, ENTRIES - 1);
      apb_req       = random_apb(word);
      apb_req.write = 1'b1;
      apb_req.strb  = 4'hF;
      apb_req.wdata = sys_time[31:0] + 32'd30;
    end

    // Core and bus on one word, or a command and the bus on one entry
    if (rst_n && phase == PH_CONFLICT && $urandom_range(0, 1) == 0) begin
      if (csr_wr.valid && csr_wr.addr[11:6] == 6'h08) begin
        apb_req       = random_apb(int'(csr_wr.addr[5:0]));
        apb_req.write = 1'b1;
      end else if (trig_cmd.valid) begin
        case ($urandom_range(
            0, 3
        ))
          0:       word = 16 + 4 * int'(trig_cmd.entry);
          1:       word = 18 + 4 * int'(trig_cmd.entry);
          2:       word = 9;
          default: word = 10;
        endcase
        apb_req       = random_apb(word);
        apb_req.write = 1'b1;
        apb_req.strb  = 4'hF;
        if (word == 9 || word == 10) apb_req.wdata = 32'hFF;
      end
    end

    // An access in the first cycle after reset
    if (first_after_reset) begin
      apb_req       = random_apb(4);
      apb_req.write = 1'b1;
      apb_req.strb  = 4'hF;
      apb_req.wdata = 32'hFFFF_FFFF;
      n_first_access++;
    end

    csr_rd_addr = $urandom_range(0, 3) == 0 ? 12'($urandom) :
        CSR_IRQ_BASE + 12'($urandom_range(0, 63));

    // Coupling control answer
    trig_rsp = '0;
    if (tb_claim_open && cycle == tb_claim_close) begin
      trig_rsp.started   = !tb_claim_cancel;
      trig_rsp.cancelled = tb_claim_cancel;
    end
    trig_rsp.start_ok = (!tb_claim_open || cycle == tb_claim_close) &&
        $urandom_range(0, 99) < ok_percent;
  endtask

  // ===========================================================================
  // Checks of one cycle
  // ===========================================================================

  logic cur_due    [ENTRIES];
  logic cur_past   [ENTRIES];
  int   cur_winner;

  task automatic check_cycle();
    int          line;
    int          word;
    logic [31:0] expected;

    ref_decide(cycle, cur_due, cur_past);
    cur_winner = -1;
    for (int e = ENTRIES - 1; e >= 0; e--) if (cur_due[e]) cur_winner = e;

    // Interrupt outputs
    line = lowest_line(ref_pending & ref_enable);
    expect_eq("o_irq_req", irq_req, line >= 0);
    if (line >= 0) expect_eq("o_irq_line", irq_line, line);
    expect_eq("o_irq", out_irq, ref_out_irq);

    // Trigger outputs
    expect_eq("trig_req.valid", trig_req.valid, cur_winner >= 0);
    if (cur_winner >= 0) begin
      expect_eq("trig_req.entry", trig_req.entry, cur_winner);
      expect_eq("trig_req.kernel", trig_req.kernel, ref_desc[cur_winner]);
    end
    begin
      logic any_armed;
      int   first;
      any_armed = ref_claim;
      first     = -1;
      for (int e = 0; e < ENTRIES; e++) any_armed |= ref_armed[e];
      for (int e = ENTRIES - 1; e >= 0; e--) if (ref_prefetch[e]) first = e;
      expect_eq("trig_armed", trig_armed, any_armed);
      expect_eq("trig_prefetch.valid", trig_prefetch.valid, first >= 0);
      if (first >= 0) begin
        expect_eq("trig_prefetch.entry", trig_prefetch.entry, first);
        expect_eq("trig_prefetch.kernel", trig_prefetch.kernel, ref_desc[first]);
      end
    end

    // Late events of this cycle
    begin
      int late;
      late = (trig_rsp.cancelled && ref_claim) ? 1 : 0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (cur_past[e] || (cur_due[e] && !(e == cur_winner && trig_rsp.start_ok))) late++;
      end
      expect_eq("late count", late_count, late);
    end

    // CSR read, which sees a csrw of the same word in this cycle alone
    expected = (csr_rd_addr[11:6] == 6'h08) ? ref_word(int'(csr_rd_addr[5:0])) : 32'd0;
    if (csr_wr.valid && csr_wr.addr == csr_rd_addr && csr_rd_addr[11:6] == 6'h08) begin
      word = int'(csr_rd_addr[5:0]);
      if (word == 0) expected = ref_pending & ~csr_wr.data;
      if (word == 1) expected = csr_wr.data;
      if (word == 4) expected = csr_wr.data & 32'hE000_0000;
      if (word == 11) expected = expected & ~{24'd0, csr_wr.data[7:0]};
      if (word >= 16 && word < 48 && (word % 4) != 3 && !ref_armed[(word-16)/4]) begin
        expected = ((word - 16) % 4 == 2) ? {14'd0, csr_wr.data[17:0]} : csr_wr.data;
      end
    end
    expect_eq($sformatf("CSR read %h", csr_rd_addr), csr_rd_data, expected);

    // Bus access answer
    if (apb_req.sel) begin
      word = int'(apb_req.addr[9:2]);
      expect_eq($sformatf("pslverr of word %0d", word), apb_rsp.slverr, !word_mapped(word));
      if (!apb_req.write && word_mapped(word)) begin
        expect_eq($sformatf("APB read of word %0d", word), apb_rsp.rdata, ref_word(word));
      end
    end
  endtask

  // ===========================================================================
  // Reference: state at the end of the cycle
  // ===========================================================================

  task automatic update_reference();
    logic [LINES-1:0] set;
    logic [LINES-1:0] clear;
    logic             accept;
    logic             late_event;
    logic             late_set   [ENTRIES];
    logic             arm_now    [ENTRIES];
    logic             disarm_now [ENTRIES];
    logic             command    [ENTRIES];
    logic [     31:0] apb_mask;
    int               core_word;
    int               apb_word;
    logic [     31:0] value;
    int               sent;

    // Decisions and the coupling answer
    accept     = cur_winner >= 0 && trig_rsp.start_ok;
    late_event = 1'b0;
    for (int e = 0; e < ENTRIES; e++) late_set[e] = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (cur_past[e] || (cur_due[e] && !(accept && e == cur_winner))) begin
        ref_late[e]      = 1'b1;
        ref_late_time[e] = ref_at[e];
        late_event       = 1'b1;
        late_set[e]      = 1'b1;
        if (cur_past[e]) n_late_past++;
        else if (e == cur_winner) n_late_refused++;
        else n_late_lost++;
      end
    end
    if (trig_rsp.cancelled && ref_claim) begin
      ref_late[ref_claim_entry]      = 1'b1;
      ref_late_time[ref_claim_entry] = ref_claim_time;
      late_event                     = 1'b1;
      late_set[ref_claim_entry]      = 1'b1;
      n_late_cancel++;
    end
    if (trig_rsp.started || trig_rsp.cancelled) ref_claim = 1'b0;
    if (accept) begin
      ref_claim       = 1'b1;
      ref_claim_entry = cur_winner;
      ref_claim_time  = ref_at[cur_winner];
    end
    for (int e = 0; e < ENTRIES; e++) if (cur_due[e] || cur_past[e]) ref_armed[e] = 1'b0;

    // Which words the two write ports reach
    core_word = -1;
    apb_word  = -1;
    if (csr_wr.valid && csr_wr.addr[11:6] == 6'h08) begin
      core_word = int'(csr_wr.addr[5:0]);
    end
    if (apb_req.sel && apb_req.write && word_mapped(int'(apb_req.addr[9:2]))) begin
      apb_word = int'(apb_req.addr[9:2]);
      if (apb_word == core_word) begin
        apb_word = -1;
        n_conflicts++;
      end
    end
    for (int b = 0; b < 4; b++) apb_mask[8*b+:8] = {8{apb_req.strb[b]}};

    // Interrupt registers
    set = (irq & ~ref_lines_prev);
    n_edges += $countones(set);
    set[29] |= dma_done;
    set[30] |= dma_error;
    set[31] |= late_event;
    clear = '0;
    if (irq_ack) begin
      clear[irq_ack_line] = 1'b1;
      n_acks++;
    end
    if (core_word == 0) clear |= csr_wr.data;
    if (apb_word == 0) clear |= apb_req.wdata & apb_mask;
    if (core_word == 2) set |= csr_wr.data;
    if (apb_word == 2) set |= apb_req.wdata & apb_mask;
    ref_pending = (ref_pending & ~clear) | set;
    if (core_word == 1) ref_enable = csr_wr.data;
    if (apb_word == 1) ref_enable = (ref_enable & ~apb_mask) | (apb_req.wdata & apb_mask);
    if (core_word == 4) ref_out_enable = csr_wr.data & OUT_LINES;
    if (apb_word == 4) begin
      ref_out_enable = ((ref_out_enable & ~apb_mask) | (apb_req.wdata & apb_mask)) & OUT_LINES;
    end
    ref_lines_prev = irq;
    if (!ref_out_irq && |(ref_pending & ref_out_enable)) n_out_irq_rise++;
    ref_out_irq = |(ref_pending & ref_out_enable);

    // Trigger registers
    for (int e = 0; e < ENTRIES; e++) begin
      command[e]    = trig_cmd.valid && int'(trig_cmd.entry) == e;
      arm_now[e]    = 1'b0;
      disarm_now[e] = 1'b0;
      if (core_word == 9 && csr_wr.data[e]) arm_now[e] = 1'b1;
      if (apb_word == 9 && apb_req.wdata[e] && apb_req.strb[0]) arm_now[e] = 1'b1;
      if (core_word == 10 && csr_wr.data[e]) disarm_now[e] = 1'b1;
      if (apb_word == 10 && apb_req.wdata[e] && apb_req.strb[0]) disarm_now[e] = 1'b1;
    end

    // Late bits cleared by a write, unless set in this cycle
    for (int e = 0; e < ENTRIES; e++) begin
      if (((core_word == 11 && csr_wr.data[e]) ||
           (apb_word == 11 && apb_req.wdata[e] && apb_req.strb[0])) && !late_set[e]) begin
        ref_late[e] = 1'b0;
      end
    end

    for (int e = 0; e < ENTRIES; e++) begin
      logic armed_before;
      armed_before = ref_armed[e] || cur_due[e] || cur_past[e];
      if (command[e]) begin
        if ((apb_word >= 16 && apb_word < 48 && (apb_word - 16) / 4 == e) ||
            ((apb_word == 9 || apb_word == 10) && apb_req.wdata[e]))
          n_cmd_conflicts++;
        if (trig_cmd.arm) begin
          ref_armed[e]     = 1'b1;
          ref_arm_cycle[e] = cycle;
          ref_at[e]        = trig_cmd.at;
          ref_desc[e]      = trig_cmd.kernel;
          ref_prefetch[e]  = 1'b1;
        end else begin
          ref_armed[e] = 1'b0;
        end
      end else begin
        if (!armed_before) begin
          for (int port = 0; port < 2; port++) begin
            int          word;
            logic [31:0] data;
            logic [31:0] mask;
            word = (port == 0) ? apb_word : core_word;
            data = (port == 0) ? apb_req.wdata : csr_wr.data;
            mask = (port == 0) ? apb_mask : 32'hFFFF_FFFF;
            if (word == 16 + 4 * e) ref_at[e][31:0] = (ref_at[e][31:0] & ~mask) | (data & mask);
            if (word == 17 + 4 * e) ref_at[e][63:32] = (ref_at[e][63:32] & ~mask) | (data & mask);
            if (word == 18 + 4 * e) begin
              value       = (32'(ref_desc[e]) & ~mask) | (data & mask);
              ref_desc[e] = value[17:0];
            end
          end
        end
        if (disarm_now[e]) begin
          ref_armed[e] = 1'b0;
        end else if (arm_now[e] && !armed_before) begin
          ref_armed[e]     = 1'b1;
          ref_arm_cycle[e] = cycle;
          ref_prefetch[e]  = 1'b1;
        end
      end
    end

    // Prefetch: the lowest pending entry was sent in this cycle
    sent = -1;
    for (int e = ENTRIES - 1; e >= 0; e--) if (ref_prefetch_before[e]) sent = e;
    if (sent >= 0) n_prefetch++;
    for (int e = 0; e < ENTRIES; e++) begin
      logic armed_now_cycle;
      armed_now_cycle = (command[e] && trig_cmd.arm) ||
          (!command[e] && !disarm_now[e] && arm_now[e] && !(ref_armed_before[e]));
      if (armed_now_cycle) ref_prefetch[e] = 1'b1;
      else if (e == sent || !ref_armed[e]) ref_prefetch[e] = 1'b0;
      else ref_prefetch[e] = ref_prefetch_before[e];
    end

    if (cur_winner >= 0) begin
      int count;
      count = 0;
      for (int e = 0; e < ENTRIES; e++) count += cur_due[e];
      if (count > 1) n_multi_due++;
    end
  endtask

  // ===========================================================================
  // Coupling model and latency check
  // ===========================================================================

  // The first packet must issue 4 cycles after the time at the port first
  // reached the armed value
  task automatic coupling_after_edge(logic accept, logic [63:0] at);
    if (trig_rsp.started) begin
      longint reach;
      n_started++;
      reach = cycle - 4;
      checks++;
      if (!(time_at[reach] >= tb_claim_at && time_at[reach-1] < tb_claim_at)) begin
        report($sformatf(
               "kernel started in cycle %0d, but the time did not reach %h in cycle %0d",
               cycle,
               tb_claim_at,
               reach
               ));
      end
    end
    if (trig_rsp.started || trig_rsp.cancelled) tb_claim_open = 1'b0;
    if (accept) begin
      tb_claim_open   = 1'b1;
      tb_claim_at     = at;
      tb_claim_cancel = $urandom_range(0, 99) < cancel_percent;
      tb_claim_close  = cycle + (tb_claim_cancel ? longint'($urandom_range(1, 2)) : 2);
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  int unsigned phase_cycles;

  initial begin
    int          total;
    logic        accept;
    logic [63:0] accept_at;

    if (!$value$plusargs("cycles=%d", phase_cycles)) phase_cycles = 3000;
    errors            = 0;
    checks            = 0;
    cycle             = 0;
    rst_n             = 1'b0;
    irq               = '0;
    sys_time          = 64'h0000_0000_FFFF_FF00;
    next_time         = sys_time;
    hold_left         = 0;
    dma_done          = 1'b0;
    dma_error         = 1'b0;
    irq_ack           = 1'b0;
    irq_ack_line      = '0;
    trig_cmd          = '0;
    trig_rsp          = '0;
    csr_wr            = '0;
    apb_req           = '0;
    csr_rd_addr       = '0;
    tb_claim_open     = 1'b0;
    tb_claim_close    = 0;
    tb_claim_cancel   = 1'b0;
    tb_claim_at       = '0;
    first_after_reset = 1'b0;
    ok_percent        = 70;
    cancel_percent    = 0;
    ref_lines_prev    = '0;
    ref_reset();
    {n_started, n_late_past, n_late_refused, n_late_lost, n_late_cancel, n_multi_due} = '0;
    {n_acks, n_conflicts, n_cmd_conflicts, n_prefetch, n_out_irq_rise, n_edges}       = '0;
    {n_first_access, n_resets, n_hold_due, n_step_due, n_carry_due}                   = '0;

    // Reset for a few cycles, with the lines sampled
    repeat (3) begin
      @(posedge clk);
      time_at[cycle] = sys_time;
      ref_lines_prev = irq;
      cycle++;
      #1;
    end
    rst_n             = 1'b1;
    first_after_reset = 1'b1;

    total             = int'(phase_cycles) * int'(PH_COUNT);
    for (int k = 0; k < total; k++) begin
      phase          = phase_e'(k / int'(phase_cycles));
      ok_percent     = (phase == PH_REFUSED) ? 0 : (phase == PH_CANCELLED ? 90 : 70);
      cancel_percent = (phase == PH_CANCELLED) ? 60 : 5;

      // Reset in the middle of operation, then an access in the first cycle
      if (phase == PH_RESET && (k % int'(phase_cycles)) == int'(phase_cycles) / 2) begin
        rst_n = 1'b0;
        n_resets++;
        apb_req  = '0;
        csr_wr   = '0;
        trig_cmd = '0;
        trig_rsp = '0;
        irq_ack  = 1'b0;
        repeat (2) begin
          time_at[cycle] = sys_time;
          @(posedge clk);
          ref_lines_prev = irq;
          cycle++;
          #1;
          sys_time = sys_time + 1;
        end
        ref_reset();
        tb_claim_open     = 1'b0;
        rst_n             = 1'b1;
        first_after_reset = 1'b1;
      end

      drive_cycle();
      first_after_reset = 1'b0;
      time_at[cycle]    = sys_time;
      #2;
      check_cycle();
      for (int e = 0; e < ENTRIES; e++) begin
        ref_prefetch_before[e] = ref_prefetch[e];
        ref_armed_before[e]    = ref_armed[e];
      end
      accept    = cur_winner >= 0 && trig_rsp.start_ok;
      accept_at = (cur_winner >= 0) ? ref_at[cur_winner] : '0;
      if (cur_winner >= 0 && accept) begin
        if (phase == PH_HOLD) n_hold_due++;
        if (phase == PH_STEP_ONE || phase == PH_STEP_RANDOM) n_step_due++;
        if (accept_at[63:32] != 0) n_carry_due++;
      end
      @(posedge clk);
      update_reference();
      coupling_after_edge(accept, accept_at);
      cycle++;
      #1;
    end

    // Every case must have been reached
    $display("started %0d, late past %0d, refused %0d, lost %0d, cancelled %0d, multi %0d",
             n_started, n_late_past, n_late_refused, n_late_lost, n_late_cancel, n_multi_due);
    $display("acks %0d, edges %0d, conflicts %0d, command conflicts %0d, prefetch %0d, o_irq %0d",
             n_acks, n_edges, n_conflicts, n_cmd_conflicts, n_prefetch, n_out_irq_rise);
    $display(
        "resets %0d, first accesses %0d, starts while holding %0d, stepping %0d, above 2^32 %0d",
        n_resets, n_first_access, n_hold_due, n_step_due, n_carry_due);
    expect_eq("starts reached", n_started >= 20, 1);
    expect_eq("late at once reached", n_late_past >= 5, 1);
    expect_eq("refused starts reached", n_late_refused >= 5, 1);
    expect_eq("several due reached", n_multi_due >= 3, 1);
    expect_eq("lost entries reached", n_late_lost >= 3, 1);
    expect_eq("cancels reached", n_late_cancel >= 3, 1);
    expect_eq("acks reached", n_acks >= 20, 1);
    expect_eq("conflicts reached", n_conflicts >= 10, 1);
    expect_eq("command conflicts reached", n_cmd_conflicts >= 5, 1);
    expect_eq("prefetches reached", n_prefetch >= 20, 1);
    expect_eq("o_irq rises reached", n_out_irq_rise >= 3, 1);
    expect_eq("reset reached", n_resets >= 1, 1);
    expect_eq("first access reached", n_first_access >= 2, 1);
    expect_eq("starts with a holding time", n_hold_due >= 3, 1);
    expect_eq("starts with a stepping time", n_step_due >= 3, 1);
    expect_eq("starts above 2^32", n_carry_due >= 3, 1);

    if (errors == 0) $display("TEST PASSED: tb_tiu, %0d checks", checks);
    else $display("TEST FAILED: tb_tiu, %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
