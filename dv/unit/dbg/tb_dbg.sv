// -----------------------------------------------------------------------------
// tb_dbg.sv
// Directed and random test of the debug unit
// -----------------------------------------------------------------------------

module tb_dbg;
  import mvd_pkg::*;

  localparam int BP_COUNT = DBG_BREAKPOINTS;
  localparam int WP_COUNT = DBG_WATCHPOINTS;
  localparam int STOP_CYCLES = 4;

  // Reference window offsets, counted from the base of the debug group
  localparam int OFS_BP = 'h00;
  localparam int OFS_WP = 'h10;
  localparam int OFS_CAUSE = 'h30;

  logic         clk;
  logic         rst_n;
  apb_win_req_t apb_req;
  apb_win_rsp_t apb_rsp;
  logic         start_write;
  logic         start_pc_write;
  logic         halt_req;
  logic         step_req;
  logic         start;
  logic         active;
  logic         halted;
  logic         window;
  logic         entry;
  logic         kill;
  logic         precise;
  logic         su_next_valid;
  pc_t          su_next_pc;
  logic         su_issue;
  logic         seq_busy;
  logic         seq_next_valid;
  pc_t          seq_next_pc;
  logic         seq_issue;
  dbg_access_t  dmem_access;
  dbg_access_t  vmem_access    [2];
  logic         dut_halt_req;
  logic         dut_break_req;
  logic         dut_watch_req;

  mvd_dbg dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_apb_req       (apb_req),
      .o_apb_rsp       (apb_rsp),
      .i_start_write   (start_write),
      .i_start_pc_write(start_pc_write),
      .i_halt_req      (halt_req),
      .i_step_req      (step_req),
      .i_start         (start),
      .i_active        (active),
      .i_halted        (halted),
      .i_window        (window),
      .i_entry         (entry),
      .i_kill          (kill),
      .i_precise       (precise),
      .i_su_next_valid (su_next_valid),
      .i_su_next_pc    (su_next_pc),
      .i_su_issue      (su_issue),
      .i_seq_busy      (seq_busy),
      .i_seq_next_valid(seq_next_valid),
      .i_seq_next_pc   (seq_next_pc),
      .i_seq_issue     (seq_issue),
      .i_dmem_access   (dmem_access),
      .i_vmem_access   (vmem_access),
      .o_halt_req      (dut_halt_req),
      .o_break_req     (dut_break_req),
      .o_watch_req     (dut_watch_req)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Reference
  // ===========================================================================

  // Registers as the register map gives them
  logic   [31:0] ref_bp         [BP_COUNT];
  logic   [31:0] ref_lo         [WP_COUNT];
  logic   [31:0] ref_hi         [WP_COUNT];
  logic   [31:0] ref_cfg        [WP_COUNT];
  logic   [31:0] ref_cause;

  // Run state of the streams
  logic          ref_su_held;
  logic          ref_seq_held;
  logic          ref_step_armed;
  logic          ref_step_due;
  logic          ref_watch_due  [WP_COUNT];

  int            errors;
  int            checks;
  longint        cycle;

  // Coverage of the cases the test must reach
  int            cov_bp_su;
  int            cov_bp_kernel;
  int            cov_bp_two;
  int            cov_bp_held;
  int            cov_wp_dmem_read;
  int            cov_wp_dmem_write;
  int            cov_wp_vmem_read;
  int            cov_wp_vmem_write;
  int            cov_wp_wrap;
  int            cov_wp_edge_lo;
  int            cov_wp_edge_hi;
  int            cov_wp_killed;
  int            cov_wp_trapped;
  int            cov_step;
  int            cov_cause_clear;
  int            cov_slverr;

  function automatic void report(string text);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic void expect_eq(string what, logic [63:0] actual, logic [63:0] expected);
    checks++;
    if (actual !== expected) report($sformatf("%s: %h, expected %h", what, actual, expected));
  endfunction

  // Byte k of an access lies at EA + k inside the half of EA
  function automatic logic [17:0] byte_at(logic [17:0] ea, int k);
    logic [16:0] low;
    low = ea[16:0] + 17'(k);
    return {ea[17], low};
  endfunction

  function automatic bit access_in_range(dbg_access_t access, logic [31:0] lo, logic [31:0] hi);
    for (int k = 0; k <= int'(access.span); k++) begin
      logic [17:0] b;
      b = byte_at(access.addr, k);
      if (32'(b) >= lo[17:0] && 32'(b) <= hi[17:0]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit watch_hit(int w, dbg_access_t access);
    bit kind;
    if (!access.valid) return 1'b0;
    kind = access.write ? ref_cfg[w][1] : ref_cfg[w][0];
    return kind && access_in_range(access, ref_lo[w], ref_hi[w]);
  endfunction

  function automatic bit breakpoint(int i);
    bit kernel;
    if (!ref_bp[i][31] || !active || window) return 1'b0;
    kernel = ref_bp[i][16];
    if (kernel) return seq_next_valid && !ref_seq_held && seq_next_pc == ref_bp[i][10:0];
    return su_next_valid && !ref_su_held && su_next_pc == ref_bp[i][10:0];
  endfunction

  function automatic logic [31:0] read_value(int offset, output bit error);
    error = 1'b0;
    if (offset >= OFS_BP && offset < OFS_BP + 4 * BP_COUNT)
      return ref_bp[(offset - OFS_BP) / 4] & 32'h8001_07FF;
    if (offset >= OFS_WP && offset < OFS_WP + 16 * WP_COUNT) begin
      int w;
      int field;
      w     = (offset - OFS_WP) / 16;
      field = (offset - OFS_WP) % 16;
      case (field)
        0:       return ref_lo[w] & 32'h0003_FFFF;
        4:       return ref_hi[w] & 32'h0003_FFFF;
        8:       return ref_cfg[w] & 32'h7;
        default: ;
      endcase
    end
    if (offset == OFS_CAUSE) return ref_cause;
    error = 1'b1;
    return 32'h0;
  endfunction

  function automatic logic [31:0] merged(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] value;
    value = old;
    for (int b = 0; b < 4; b++) if (strb[b]) value[8*b+:8] = data[8*b+:8];
    return value;
  endfunction

  // ===========================================================================
  // Checks before each edge and reference update at the edge
  // ===========================================================================

  logic [BP_COUNT-1:0] bp_now;
  logic                exp_halt;
  logic                exp_watch;

  always @(negedge clk) begin
    if (rst_n) begin
      bit          error;
      logic [31:0] value;
      int          hits;

      hits = 0;
      for (int i = 0; i < BP_COUNT; i++) begin
        bp_now[i] = breakpoint(i);
        if (bp_now[i]) hits++;
      end
      exp_watch = 1'b0;
      for (int w = 0; w < WP_COUNT; w++) exp_watch |= ref_watch_due[w];
      exp_watch = exp_watch && active && !kill;
      exp_halt  = active && (halt_req || ref_step_due);

      expect_eq("halt request", dut_halt_req, exp_halt);
      expect_eq("breakpoint request", dut_break_req, bp_now != '0);
      expect_eq("watch request", dut_watch_req, exp_watch);

      if (apb_req.sel) begin
        value = read_value(int'(apb_req.addr), error);
        expect_eq($sformatf("slverr at %h", apb_req.addr), apb_rsp.slverr, error);
        if (!apb_req.write && !error)
          expect_eq($sformatf("read data at %h", apb_req.addr), apb_rsp.rdata, value);
        if (error) cov_slverr++;
      end

      for (int i = 0; i < BP_COUNT; i++) begin
        if (bp_now[i] && ref_bp[i][16]) cov_bp_kernel++;
        if (bp_now[i] && !ref_bp[i][16]) cov_bp_su++;
      end
      if (hits > 1) cov_bp_two++;
      for (int i = 0; i < BP_COUNT; i++) begin
        if (ref_bp[i][31] && active && !window && !ref_bp[i][16] && ref_su_held
            && su_next_valid && su_next_pc == ref_bp[i][10:0])
          cov_bp_held++;
      end
      if (ref_step_due && active) cov_step++;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      for (int i = 0; i < BP_COUNT; i++) ref_bp[i] = '0;
      for (int w = 0; w < WP_COUNT; w++) begin
        ref_lo[w]        = '0;
        ref_hi[w]        = '0;
        ref_cfg[w]       = '0;
        ref_watch_due[w] = 1'b0;
      end
      ref_cause      = '0;
      ref_su_held    = 1'b0;
      ref_seq_held   = 1'b0;
      ref_step_armed = 1'b0;
      ref_step_due   = 1'b0;
    end else begin
      logic [31:0] next_cause;
      bit          clear;
      bit          hit;
      int          offset;

      // Cause: cleared by a RUN or STEP write that takes effect, in its access
      // cycle, and set by every request
      clear      = start_write;
      next_cause = clear ? '0 : ref_cause;
      if (clear && ref_cause != '0) cov_cause_clear++;
      for (int i = 0; i < BP_COUNT; i++) if (bp_now[i]) next_cause[i] = 1'b1;
      for (int w = 0; w < WP_COUNT; w++) begin
        if (ref_watch_due[w] && active && !kill && !precise) next_cause[4+w] = 1'b1;
        if (ref_watch_due[w] && active && !kill && precise) cov_wp_trapped++;
        if (ref_watch_due[w] && kill) cov_wp_killed++;
      end
      if (active && ref_step_due) next_cause[8] = 1'b1;
      if (active && halt_req) next_cause[9] = 1'b1;

      // Watchpoints of this cycle's accesses request in the next cycle
      for (int w = 0; w < WP_COUNT; w++) begin
        hit = 1'b0;
        if (ref_cfg[w][2]) begin
          for (int s = 0; s < 2; s++) begin
            if (watch_hit(w, vmem_access[s])) begin
              hit = 1'b1;
              if (vmem_access[s].write) cov_wp_vmem_write++;
              else cov_wp_vmem_read++;
              if (int'(vmem_access[s].addr[16:0]) + int'(vmem_access[s].span) >= 'h20000)
                cov_wp_wrap++;
              if (byte_at(vmem_access[s].addr, int'(vmem_access[s].span)) == ref_lo[w][17:0])
                cov_wp_edge_lo++;
              if (vmem_access[s].addr == ref_hi[w][17:0]) cov_wp_edge_hi++;
            end
          end
        end else if (watch_hit(w, dmem_access)) begin
          hit = 1'b1;
          if (dmem_access.write) cov_wp_dmem_write++;
          else cov_wp_dmem_read++;
          if (byte_at(dmem_access.addr, int'(dmem_access.span)) == ref_lo[w][17:0])
            cov_wp_edge_lo++;
          if (dmem_access.addr == ref_hi[w][17:0]) cov_wp_edge_hi++;
        end
        ref_watch_due[w] = hit && !kill && ref_lo[w][17:0] <= ref_hi[w][17:0];
      end

      // Step
      ref_step_due = ref_step_armed && (su_issue || seq_issue);
      if (start) ref_step_armed = step_req;
      else if (su_issue || seq_issue || halted) ref_step_armed = 1'b0;

      // A stream that matched a breakpoint matches none until it moves on
      hit = 1'b0;
      for (int i = 0; i < BP_COUNT; i++) if (bp_now[i] && !ref_bp[i][16]) hit = 1'b1;
      if (hit) ref_su_held = 1'b1;
      else if (su_issue || entry || start_pc_write) ref_su_held = 1'b0;
      hit = 1'b0;
      for (int i = 0; i < BP_COUNT; i++) if (bp_now[i] && ref_bp[i][16]) hit = 1'b1;
      if (hit) ref_seq_held = 1'b1;
      else if (seq_issue || entry || !seq_busy) ref_seq_held = 1'b0;

      // Register writes
      if (apb_req.sel && apb_req.write) begin
        offset = int'(apb_req.addr);
        if (offset >= OFS_BP && offset < OFS_BP + 4 * BP_COUNT) begin
          ref_bp[(offset-OFS_BP)/4] = merged(ref_bp[(offset-OFS_BP)/4], apb_req.wdata,
                                             apb_req.strb) & 32'h8001_07FF;
        end else if (offset >= OFS_WP && offset < OFS_WP + 16 * WP_COUNT) begin
          int w;
          w = (offset - OFS_WP) / 16;
          case ((offset - OFS_WP) % 16)
            0: ref_lo[w] = merged(ref_lo[w], apb_req.wdata, apb_req.strb) & 32'h0003_FFFF;
            4: ref_hi[w] = merged(ref_hi[w], apb_req.wdata, apb_req.strb) & 32'h0003_FFFF;
            8: ref_cfg[w] = merged(ref_cfg[w], apb_req.wdata, apb_req.strb) & 32'h7;
            default: ;
          endcase
        end
      end
      ref_cause = next_cause;
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  pc_t pc_pool[4];

  task automatic idle_inputs();
    apb_req        = '0;
    start_write    = 1'b0;
    start_pc_write = 1'b0;
    halt_req       = 1'b0;
    step_req       = 1'b0;
    start          = 1'b0;
    entry          = 1'b0;
    kill           = 1'b0;
    precise        = 1'b0;
    su_issue       = 1'b0;
    seq_issue      = 1'b0;
    dmem_access    = '0;
    vmem_access[0] = '0;
    vmem_access[1] = '0;
  endtask

  task automatic tick();
    @(posedge clk);
    #1;
    idle_inputs();
  endtask

  task automatic apb_write(int offset, logic [31:0] data, logic [3:0] strb = 4'hF);
    apb_req       = '0;
    apb_req.sel   = 1'b1;
    apb_req.write = 1'b1;
    apb_req.addr  = APB_WIN_ADDR_W'(offset);
    apb_req.wdata = data;
    apb_req.strb  = strb;
    tick();
  endtask

  task automatic apb_read(int offset);
    apb_req      = '0;
    apb_req.sel  = 1'b1;
    apb_req.addr = APB_WIN_ADDR_W'(offset);
    tick();
  endtask

  task automatic cause_is(logic [31:0] expected);
    expect_eq("DBG_CAUSE", ref_cause, expected);
    apb_read(OFS_CAUSE);
  endtask

  // RUN or STEP write in E, start in E + 1
  task automatic start_core(bit step, bit kernel);
    halted      = 1'b1;
    active      = 1'b0;
    seq_busy    = kernel;
    start_write = 1'b1;
    tick();
    start    = 1'b1;
    step_req = step;
    tick();
    halted = 1'b0;
    active = 1'b1;
  endtask

  task automatic stop_core();
    active = 1'b0;
    window = 1'b0;
    repeat (STOP_CYCLES) tick();
    halted = 1'b1;
    tick();
  endtask

  function automatic dbg_access_t make_access(logic [17:0] addr, int span, bit write);
    dbg_access_t access;
    access.valid = 1'b1;
    access.write = write;
    access.addr  = addr;
    access.span  = DBG_SPAN_W'(span);
    return access;
  endfunction

  // Watchpoint setup
  task automatic set_watch(int w, logic [17:0] lo, logic [17:0] hi, logic [2:0] cfg);
    apb_write(OFS_WP + 16 * w + 0, 32'(lo));
    apb_write(OFS_WP + 16 * w + 4, 32'(hi));
    apb_write(OFS_WP + 16 * w + 8, 32'(cfg));
  endtask

  // One access, then the request cycle two edges later
  task automatic watch_case(string what, bit vmem, int slot, dbg_access_t access,
                            bit expect_hit);
    if (vmem) vmem_access[slot] = access;
    else dmem_access = access;
    tick();
    expect_eq({what, ": request due"}, ref_watch_due[0] || ref_watch_due[1], expect_hit);
    tick();
    tick();
  endtask

  task automatic directed();
    // Reset values and the reserved words
    for (int offset = 0; offset <= OFS_CAUSE; offset += 4) apb_read(offset);
    apb_write('h1C, 32'hFFFF_FFFF);
    apb_write('h2C, 32'hFFFF_FFFF);
    apb_read('h1C);

    // Breakpoint fields and byte strobes
    apb_write(OFS_BP + 0, 32'hFFFF_FFFF);
    apb_read(OFS_BP + 0);
    apb_write(OFS_BP + 0, 32'h0000_0000, 4'b1000);
    apb_write(OFS_BP + 0, 32'h0000_0123, 4'b0011);
    apb_read(OFS_BP + 0);
    apb_write(OFS_BP + 0, 32'h0);
    apb_write(OFS_WP + 0, 32'hFFFF_FFFF);
    apb_read(OFS_WP + 0);

    // SU breakpoint on the packet next to issue, none while a window is open
    start_core(1'b0, 1'b0);
    su_issue = 1'b1;
    tick();
    apb_write(OFS_BP + 4, 32'h8000_0040);
    su_next_valid = 1'b1;
    su_next_pc    = 11'h040;
    expect_eq("SU breakpoint", breakpoint(1), 1);
    window = 1'b1;
    tick();
    window = 1'b0;
    tick();
    su_next_valid = 1'b0;
    stop_core();
    cause_is(32'h0000_0002);

    // RUN clears the cause, and the packet that matched is passed over until
    // its stream issues
    start_core(1'b0, 1'b0);
    su_next_valid = 1'b1;
    su_next_pc    = 11'h040;
    cause_is(32'h0);
    expect_eq("SU packet after its match", breakpoint(1), 0);
    su_issue = 1'b1;
    tick();
    su_next_pc = 11'h041;
    tick();
    su_next_pc = 11'h040;
    expect_eq("breakpoint after the exempt packet", breakpoint(1), 1);
    tick();
    su_next_valid = 1'b0;
    stop_core();

    // A START_PC write also ends the hold of the SU stream
    su_next_valid = 1'b1;
    su_next_pc    = 11'h040;
    start_core(1'b0, 1'b0);
    expect_eq("SU packet still passed over", breakpoint(1), 0);
    tick();
    su_next_valid = 1'b0;
    stop_core();
    start_pc_write = 1'b1;
    tick();
    su_next_valid = 1'b1;
    start_core(1'b0, 1'b0);
    expect_eq("SU breakpoint after START_PC write", breakpoint(1), 1);
    tick();
    su_next_valid = 1'b0;
    stop_core();

    // Kernel breakpoint, passed over after its match until the kernel issues
    // or ends, and two breakpoints in one cycle
    apb_write(OFS_BP + 8, 32'h8001_0300);
    apb_write(OFS_BP + 12, 32'h8000_0041);
    start_core(1'b0, 1'b1);
    seq_next_valid = 1'b1;
    seq_next_pc    = 11'h300;
    expect_eq("kernel breakpoint", breakpoint(2), 1);
    tick();
    expect_eq("kernel packet after its match", breakpoint(2), 0);
    seq_busy = 1'b0;
    tick();
    seq_busy = 1'b1;
    expect_eq("kernel breakpoint after the kernel ended", breakpoint(2), 1);
    tick();
    seq_issue = 1'b1;
    tick();
    seq_next_valid = 1'b0;
    su_next_valid  = 1'b1;
    su_next_pc     = 11'h041;
    su_issue       = 1'b1;
    tick();
    seq_next_valid = 1'b1;
    expect_eq("kernel breakpoint", breakpoint(2), 1);
    expect_eq("second breakpoint of the cycle", breakpoint(3), 1);
    tick();
    seq_next_valid = 1'b0;
    su_next_valid  = 1'b0;
    stop_core();
    cause_is(32'h0000_000C);

    // Step: the request follows the first issue cycle of either stream
    start_core(1'b1, 1'b0);
    tick();
    seq_issue = 1'b1;
    tick();
    expect_eq("step request", ref_step_due, 1);
    tick();
    stop_core();
    cause_is(32'h0000_0100);

    // CTRL.HALT while running sets HALT, and nothing while halted
    start_core(1'b0, 1'b0);
    halt_req = 1'b1;
    tick();
    stop_core();
    halt_req = 1'b1;
    tick();
    cause_is(32'h0000_0200);

    // Watchpoints: DMEM read, DMEM write, range edges
    set_watch(0, 18'h00100, 18'h0010F, 3'b001);
    set_watch(1, 18'h3FFF0, 18'h00010, 3'b011);
    start_core(1'b0, 1'b0);
    watch_case("DMEM read inside", 1'b0, 0, make_access(18'h00104, 3, 1'b0), 1'b1);
    watch_case("DMEM write, READ only", 1'b0, 0, make_access(18'h00104, 3, 1'b1), 1'b0);
    watch_case("DMEM word ending on LO", 1'b0, 0, make_access(18'h000FC, 3, 1'b0), 1'b0);
    watch_case("DMEM byte at LO", 1'b0, 0, make_access(18'h00100, 0, 1'b0), 1'b1);
    watch_case("DMEM byte at HI", 1'b0, 0, make_access(18'h0010F, 0, 1'b0), 1'b1);
    watch_case("DMEM byte past HI", 1'b0, 0, make_access(18'h00110, 0, 1'b0), 1'b0);
    watch_case("VMEM read, VMEM clear", 1'b1, 0, make_access(18'h00104, 3, 1'b0), 1'b0);
    set_watch(0, 18'h00100, 18'h0010F, 3'b010);
    watch_case("DMEM write", 1'b0, 0, make_access(18'h00108, 1, 1'b1), 1'b1);

    // VMEM: read and write of either slot, wrap inside each half, LO above HI
    set_watch(0, 18'h00100, 18'h0010F, 3'b101);
    watch_case("VMEM read ending on LO", 1'b1, 0, make_access(18'h000C1, 63, 1'b0), 1'b1);
    watch_case("VMEM read ending below LO", 1'b1, 1, make_access(18'h000C0, 63, 1'b0), 1'b0);
    watch_case("VMEM read starting on HI", 1'b1, 1, make_access(18'h0010F, 3, 1'b0), 1'b1);
    set_watch(0, 18'h1FFF0, 18'h1FFFF, 3'b101);
    watch_case("VMEM read slot 0", 1'b1, 0, make_access(18'h1FFC8, 63, 1'b0), 1'b1);
    watch_case("VMEM write, READ only", 1'b1, 1, make_access(18'h1FFC8, 63, 1'b1), 1'b0);
    watch_case("VMEM read below LO", 1'b1, 1, make_access(18'h1FFA0, 63, 1'b0), 1'b0);
    set_watch(0, 18'h00000, 18'h00004, 3'b110);
    watch_case("VMEM write wrapping half 0", 1'b1, 1, make_access(18'h1FFF0, 31, 1'b1), 1'b1);
    watch_case("VMEM write short of the wrap", 1'b1, 1, make_access(18'h1FFE0, 31, 1'b1), 1'b0);
    set_watch(0, 18'h20000, 18'h20000, 3'b110);
    watch_case("VMEM write wrapping half 1", 1'b1, 0, make_access(18'h3FFFC, 15, 1'b1), 1'b1);
    watch_case("VMEM write in half 0", 1'b1, 0, make_access(18'h1FFFC, 15, 1'b1), 1'b0);
    set_watch(0, 18'h00010, 18'h0000F, 3'b111);
    watch_case("LO above HI", 1'b1, 0, make_access(18'h00000, 63, 1'b1), 1'b0);

    // A kill drops the requests of ages 2 and 3, and a precise trap the cause
    set_watch(0, 18'h00000, 18'h3FFFF, 3'b011);
    dmem_access = make_access(18'h00010, 0, 1'b0);
    tick();
    kill = 1'b1;
    tick();
    dmem_access = make_access(18'h00010, 0, 1'b0);
    tick();
    precise = 1'b1;
    tick();
    tick();
    stop_core();
    cause_is(32'h0000_0010);
    set_watch(0, 18'h0, 18'h0, 3'b000);
    set_watch(1, 18'h0, 18'h0, 3'b000);
  endtask

  // ===========================================================================
  // Random phase
  // ===========================================================================

  function automatic logic [17:0] near(logic [17:0] base);
    return base + 18'($signed($urandom_range(0, 140)) - 70);
  endfunction

  function automatic dbg_access_t random_access(bit vmem);
    dbg_access_t access;
    int          choice;
    access.valid = $urandom_range(0, 2) == 0;
    access.write = $urandom_range(0, 1) == 1;
    choice       = $urandom_range(0, 3);
    if (vmem) begin
      case ($urandom_range(0, 3))
        0:       access.span = 6'd3;
        1:       access.span = 6'd15;
        2:       access.span = 6'd31;
        default: access.span = 6'd63;
      endcase
    end else begin
      case ($urandom_range(0, 2))
        0:       access.span = 6'd0;
        1:       access.span = 6'd1;
        default: access.span = 6'd3;
      endcase
    end
    case (choice)
      0:       access.addr = near(ref_lo[$urandom_range(0, WP_COUNT-1)][17:0]);
      1:       access.addr = near(ref_hi[$urandom_range(0, WP_COUNT-1)][17:0]);
      2:       access.addr = near($urandom_range(0, 1) ? 18'h20000 : 18'h00000);
      default: access.addr = 18'($urandom);
    endcase
    if (!vmem) begin
      access.addr[17:16] = 2'b00;
      access.addr        = access.addr & ~18'(access.span);
    end
    return access;
  endfunction

  task automatic random_phase(int cycles);
    int stop_left;
    bit started;
    bit written;
    stop_left = 0;
    written   = 1'b0;
    for (int k = 0; k < 4; k++) pc_pool[k] = 11'($urandom);
    for (int c = 0; c < cycles; c++) begin
      // Registers now and then
      if ($urandom_range(0, 9) == 0) begin
        int          offset;
        logic [31:0] data;
        offset = 4 * $urandom_range(0, 12);
        data   = $urandom;
        if (offset < 16) begin
          data[10:0] = pc_pool[$urandom_range(0, 3)];
          data[31]   = $urandom_range(0, 2) != 0;
        end
        if (offset >= 16 && offset % 16 < 8) data[17:0] = 18'($urandom);
        apb_req       = '0;
        apb_req.sel   = 1'b1;
        apb_req.write = $urandom_range(0, 2) != 0;
        apb_req.addr  = APB_WIN_ADDR_W'(offset);
        apb_req.wdata = data;
        apb_req.strb  = $urandom_range(0, 3) == 0 ? 4'($urandom) : 4'hF;
      end

      // Run state
      start_pc_write = $urandom_range(0, 30) == 0;
      if (halted) begin
        if (written) begin
          start    = 1'b1;
          step_req = $urandom_range(0, 1);
        end else if ($urandom_range(0, 7) == 0) begin
          seq_busy    = $urandom_range(0, 1);
          start_write = 1'b1;
        end
        if ($urandom_range(0, 9) == 0) halt_req = 1'b1;
      end else if (active) begin
        if ($urandom_range(0, 30) == 0) seq_busy = !seq_busy;
        window         = $urandom_range(0, 5) == 0;
        su_next_valid  = $urandom_range(0, 2) != 0;
        su_next_pc     = pc_pool[$urandom_range(0, 3)];
        seq_next_valid = $urandom_range(0, 2) != 0;
        seq_next_pc    = pc_pool[$urandom_range(0, 3)];
        su_issue       = su_next_valid && !window && $urandom_range(0, 1);
        seq_issue      = seq_next_valid && !window && $urandom_range(0, 2) == 0;
        halt_req       = $urandom_range(0, 40) == 0;
        entry          = $urandom_range(0, 30) == 0;
        kill           = $urandom_range(0, 20) == 0;
        precise        = !kill && $urandom_range(0, 20) == 0;
        dmem_access    = random_access(1'b0);
        vmem_access[0] = random_access(1'b1);
        vmem_access[1] = random_access(1'b1);
        if ($urandom_range(0, 60) == 0) begin
          active    = 1'b0;
          window    = 1'b0;
          stop_left = STOP_CYCLES;
        end
      end else begin
        halt_req = $urandom_range(0, 9) == 0;
      end
      started = start;
      written = start_write;
      tick();

      // A start leaves the halted state at its edge
      if (started) begin
        halted = 1'b0;
        active = 1'b1;
      end else if (!halted && !active) begin
        if (stop_left == 0) halted = 1'b1;
        else stop_left--;
      end
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int cycles;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    errors         = 0;
    checks         = 0;
    cycle          = 0;
    halted         = 1'b1;
    active         = 1'b0;
    window         = 1'b0;
    seq_busy       = 1'b0;
    su_next_valid  = 1'b0;
    su_next_pc     = '0;
    seq_next_valid = 1'b0;
    seq_next_pc    = '0;
    idle_inputs();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    directed();
    random_phase(cycles);

    expect_eq("SU breakpoints seen", cov_bp_su > 0, 1);
    expect_eq("kernel breakpoints seen", cov_bp_kernel > 0, 1);
    expect_eq("two breakpoints in one cycle seen", cov_bp_two > 0, 1);
    expect_eq("packets passed over seen", cov_bp_held > 0, 1);
    expect_eq("DMEM read watchpoints seen", cov_wp_dmem_read > 0, 1);
    expect_eq("DMEM write watchpoints seen", cov_wp_dmem_write > 0, 1);
    expect_eq("VMEM read watchpoints seen", cov_wp_vmem_read > 0, 1);
    expect_eq("VMEM write watchpoints seen", cov_wp_vmem_write > 0, 1);
    expect_eq("wrapped accesses seen", cov_wp_wrap > 0, 1);
    expect_eq("LO edge seen", cov_wp_edge_lo > 0, 1);
    expect_eq("HI edge seen", cov_wp_edge_hi > 0, 1);
    expect_eq("killed requests seen", cov_wp_killed > 0, 1);
    expect_eq("trapped requests seen", cov_wp_trapped > 0, 1);
    expect_eq("steps seen", cov_step > 0, 1);
    expect_eq("cause clears seen", cov_cause_clear > 0, 1);
    expect_eq("reserved words seen", cov_slverr > 0, 1);
    $display("coverage: bp su %0d kernel %0d two %0d held %0d, wp dmem r %0d w %0d",
             cov_bp_su, cov_bp_kernel, cov_bp_two, cov_bp_held, cov_wp_dmem_read,
             cov_wp_dmem_write);
    $display("coverage: wp vmem r %0d w %0d wrap %0d lo %0d hi %0d killed %0d trapped %0d",
             cov_wp_vmem_read, cov_wp_vmem_write, cov_wp_wrap, cov_wp_edge_lo, cov_wp_edge_hi,
             cov_wp_killed, cov_wp_trapped);
    $display("coverage: steps %0d, cause clears %0d, reserved %0d", cov_step, cov_cause_clear,
             cov_slverr);

    if (errors == 0) $display("TEST PASSED: tb_dbg, %0d checks", checks);
    else $display("TEST FAILED: tb_dbg, %0d errors in %0d checks", errors, checks);
    $finish;
  end

  initial begin
    wait (cycle >= 200_000);
    $display("TEST FAILED: tb_dbg, cycle watchdog");
    $finish;
  end

endmodule
