// -----------------------------------------------------------------------------
// mvd_dbg.sv
// Breakpoints, watchpoints, step and debug halt requests
// -----------------------------------------------------------------------------

module mvd_dbg
  import mvd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register window
    input  apb_win_req_t i_apb_req,
    output apb_win_rsp_t o_apb_rsp,

    // Control: RUN or STEP and START_PC writes in their access cycle, HALT and
    // STEP requests one cycle later
    input logic i_start_write,
    input logic i_start_pc_write,
    input logic i_halt_req,
    input logic i_step_req,

    // Trap control
    input logic i_start,
    input logic i_active,
    input logic i_halted,
    input logic i_window,
    input logic i_entry,
    input logic i_kill,
    input logic i_precise,

    // Packets next to issue and issue of each stream
    input logic i_su_next_valid,
    input pc_t  i_su_next_pc,
    input logic i_su_issue,
    input logic i_seq_busy,
    input logic i_seq_next_valid,
    input pc_t  i_seq_next_pc,
    input logic i_seq_issue,

    // Memory accesses at age 2
    input dbg_access_t i_dmem_access,
    input dbg_access_t i_vmem_access[2],

    // Debug halt requests to trap control
    output logic o_halt_req,
    output logic o_break_req,
    output logic o_watch_req
);

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam int BYTES = 4;
  localparam int ADDR_W = APB_WIN_ADDR_W;
  localparam int BP_W = DBG_BREAKPOINTS;
  localparam int WP_W = DBG_WATCHPOINTS;
  localparam int WP_CFG_W = 3;
  localparam int SUM_W = VMEM_ADDR_W + 2;
  localparam int HALF_BIT = VMEM_ADDR_W - 1;

  localparam logic [ADDR_W-1:0] BP_OFFSET = ADDR_W'(APB_BP_BASE - APB_BP_BASE);
  localparam logic [ADDR_W-1:0] WP_OFFSET = ADDR_W'(APB_WP_BASE - APB_BP_BASE);
  localparam logic [ADDR_W-1:0] CAUSE_OFFSET = ADDR_W'(APB_DBG_CAUSE - APB_BP_BASE);

  typedef logic [VMEM_ADDR_W-1:0] byte_addr_t;

  function automatic logic [ADDR_W-1:0] bp_offset(int index);
    return BP_OFFSET + ADDR_W'(BYTES * index);
  endfunction

  function automatic logic [ADDR_W-1:0] wp_offset(int index, int field);
    return WP_OFFSET + ADDR_W'(APB_WP_STRIDE * index + field);
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic       [    BP_W-1:0] bp_sel;
  logic       [    WP_W-1:0] lo_sel;
  logic       [    WP_W-1:0] hi_sel;
  logic       [    WP_W-1:0] cfg_sel;
  logic                      cause_sel;
  logic                      mapped;
  logic                      write;

  pc_t                       bp_addr_r    [BP_W];
  logic       [    BP_W-1:0] bp_kernel_r;
  logic       [    BP_W-1:0] bp_en_r;
  byte_addr_t                wp_lo_r      [WP_W];
  byte_addr_t                wp_hi_r      [WP_W];
  logic       [WP_CFG_W-1:0] wp_cfg_r     [WP_W];
  logic       [    BP_W-1:0] cause_bp_r;
  logic       [    WP_W-1:0] cause_wp_r;
  logic                      cause_step_r;
  logic                      cause_halt_r;

  always_comb begin
    for (int i = 0; i < BP_W; i++) bp_sel[i] = i_apb_req.addr == bp_offset(i);
    for (int w = 0; w < WP_W; w++) begin
      lo_sel[w]  = i_apb_req.addr == wp_offset(w, APB_WP_LO);
      hi_sel[w]  = i_apb_req.addr == wp_offset(w, APB_WP_HI);
      cfg_sel[w] = i_apb_req.addr == wp_offset(w, APB_WP_CFG);
    end
    cause_sel = i_apb_req.addr == CAUSE_OFFSET;
  end

  assign mapped = |{bp_sel, lo_sel, hi_sel, cfg_sel, cause_sel};
  assign write  = i_apb_req.sel && i_apb_req.write;

  // Breakpoint fields as one word, for the byte strobes
  function automatic logic [31:0] bp_word(pc_t addr, logic kernel, logic enable);
    logic [31:0] word;
    word                    = '0;
    word[BP_ADDR_LSB+:PC_W] = addr;
    word[BP_KERNEL]         = kernel;
    word[BP_EN]             = enable;
    return word;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < BP_W; i++) bp_addr_r[i] <= '0;
      bp_kernel_r <= '0;
      bp_en_r     <= '0;
      for (int w = 0; w < WP_W; w++) begin
        wp_lo_r[w]  <= '0;
        wp_hi_r[w]  <= '0;
        wp_cfg_r[w] <= '0;
      end
    end else if (write) begin
      for (int i = 0; i < BP_W; i++) begin
        if (bp_sel[i]) begin
          logic [31:0] word;
          word = apb_merge(bp_word(bp_addr_r[i], bp_kernel_r[i], bp_en_r[i]), i_apb_req.wdata,
                           i_apb_req.strb);
          bp_addr_r[i]   <= word[BP_ADDR_LSB+:PC_W];
          bp_kernel_r[i] <= word[BP_KERNEL];
          bp_en_r[i]     <= word[BP_EN];
        end
      end
      for (int w = 0; w < WP_W; w++) begin
        if (lo_sel[w]) begin
          wp_lo_r[w] <= VMEM_ADDR_W'(apb_merge(32'(wp_lo_r[w]), i_apb_req.wdata, i_apb_req.strb));
        end
        if (hi_sel[w]) begin
          wp_hi_r[w] <= VMEM_ADDR_W'(apb_merge(32'(wp_hi_r[w]), i_apb_req.wdata, i_apb_req.strb));
        end
        if (cfg_sel[w]) begin
          wp_cfg_r[w] <= WP_CFG_W'(apb_merge(32'(wp_cfg_r[w]), i_apb_req.wdata, i_apb_req.strb));
        end
      end
    end
  end

  // Read data and error
  logic [31:0] rdata;

  always_comb begin
    rdata = '0;
    for (int i = 0; i < BP_W; i++) begin
      if (bp_sel[i]) rdata = bp_word(bp_addr_r[i], bp_kernel_r[i], bp_en_r[i]);
    end
    for (int w = 0; w < WP_W; w++) begin
      if (lo_sel[w]) rdata = 32'(wp_lo_r[w]);
      if (hi_sel[w]) rdata = 32'(wp_hi_r[w]);
      if (cfg_sel[w]) rdata = 32'(wp_cfg_r[w]);
    end
    if (cause_sel) begin
      rdata[DBG_CAUSE_BP+:BP_W] = cause_bp_r;
      rdata[DBG_CAUSE_WP+:WP_W] = cause_wp_r;
      rdata[DBG_CAUSE_STEP]     = cause_step_r;
      rdata[DBG_CAUSE_HALT]     = cause_halt_r;
    end
  end

  assign o_apb_rsp.rdata  = rdata;
  assign o_apb_rsp.slverr = i_apb_req.sel && !mapped;

  // ===========================================================================
  // Step
  // ===========================================================================

  logic step_armed_r;
  logic step_req_r;
  logic issue_any;

  assign issue_any = i_su_issue || i_seq_issue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_armed_r <= 1'b0;
      step_req_r   <= 1'b0;
    end else begin
      step_req_r <= step_armed_r && issue_any;
      if (i_start) step_armed_r <= i_step_req;
      else if (issue_any || i_halted) step_armed_r <= 1'b0;
    end
  end

  // ===========================================================================
  // Breakpoints
  // ===========================================================================

  // A short compare of registered PCs, because it blocks issue in its own
  // cycle. After a match, a stream matches no breakpoint until it moves on,
  // so the core resumes past the breakpoint that halted it.
  logic [BP_W-1:0] bp_match;
  logic            su_open;
  logic            seq_open;
  logic            su_held_r;
  logic            seq_held_r;
  logic            su_match;
  logic            seq_match;

  assign su_open  = i_active && !i_window && i_su_next_valid && !su_held_r;
  assign seq_open = i_active && !i_window && i_seq_next_valid && !seq_held_r;

  always_comb begin
    for (int i = 0; i < BP_W; i++) begin
      bp_match[i] = bp_en_r[i] && (bp_kernel_r[i] ?
          seq_open && i_seq_next_pc == bp_addr_r[i] : su_open && i_su_next_pc == bp_addr_r[i]);
    end
  end

  assign su_match  = |(bp_match & ~bp_kernel_r);
  assign seq_match = |(bp_match & bp_kernel_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      su_held_r  <= 1'b0;
      seq_held_r <= 1'b0;
    end else begin
      if (su_match) su_held_r <= 1'b1;
      else if (i_su_issue || i_entry || i_start_pc_write) su_held_r <= 1'b0;
      if (seq_match) seq_held_r <= 1'b1;
      else if (i_seq_issue || i_entry || !i_seq_busy) seq_held_r <= 1'b0;
    end
  end

  // ===========================================================================
  // Watchpoints
  // ===========================================================================

  // One byte of [addr, addr + span], wrapped inside its half, lies in
  // [lo, hi]. The end compare sums three terms in carry-save form, so the
  // stage holds one carry chain.
  function automatic logic range_hit(byte_addr_t addr, logic [DBG_SPAN_W-1:0] access_span,
                                     byte_addr_t lo, byte_addr_t hi);
    logic [      SUM_W-1:0] start;
    logic [      SUM_W-1:0] span;
    logic [      SUM_W-1:0] lo_not;
    logic [      SUM_W-1:0] sum_bits;
    logic [      SUM_W-1:0] carry_bits;
    logic [      SUM_W-1:0] end_less_lo;
    logic [VMEM_ADDR_W-1:0] low_end;
    logic                   half;
    logic                   wrap;
    logic                   start_le_hi;
    logic                   end_ge_lo;
    logic                   wrapped_ge_lo;
    logic                   first;
    logic                   second;

    start = SUM_W'(addr);
    span = SUM_W'(access_span);
    lo_not = ~SUM_W'(lo);
    sum_bits = start ^ span ^ lo_not;
    carry_bits = {
      (start[SUM_W-2:0] & span[SUM_W-2:0]) | (start[SUM_W-2:0] & lo_not[SUM_W-2:0])
        | (span[SUM_W-2:0] & lo_not[SUM_W-2:0]),
      1'b1
    };
    end_less_lo = sum_bits + carry_bits;

    low_end = {1'b0, addr[HALF_BIT-1:0]} + VMEM_ADDR_W'(access_span);
    half = addr[HALF_BIT];
    wrap = low_end[HALF_BIT];
    start_le_hi = addr <= hi;
    end_ge_lo = !end_less_lo[SUM_W-1];
    wrapped_ge_lo = end_ge_lo && end_less_lo[SUM_W-2:HALF_BIT] != '0;

    first = start_le_hi && (wrap ? half || !lo[HALF_BIT] : end_ge_lo);
    second = wrap && (!half || hi[HALF_BIT]) && wrapped_ge_lo;
    return first || second;
  endfunction

  logic [WP_W-1:0] wp_hit;
  logic [WP_W-1:0] wp_hit_r;

  // A watchpoint takes the DMEM access, or the two vector slots with VMEM set
  function automatic logic access_hit(dbg_access_t access, logic [WP_CFG_W-1:0] cfg, byte_addr_t lo,
                                      byte_addr_t hi);
    logic kind;
    kind = access.write ? cfg[WP_WRITE] : cfg[WP_READ];
    return access.valid && kind && range_hit(access.addr, access.span, lo, hi);
  endfunction

  always_comb begin
    for (int w = 0; w < WP_W; w++) begin
      logic vmem;
      logic lo_le_hi;
      logic first_hit;
      logic second_hit;

      vmem = wp_cfg_r[w][WP_VMEM];
      lo_le_hi = wp_lo_r[w] <= wp_hi_r[w];
      first_hit =
          access_hit(vmem ? i_vmem_access[0] : i_dmem_access, wp_cfg_r[w], wp_lo_r[w], wp_hi_r[w]);
      second_hit = vmem && access_hit(i_vmem_access[1], wp_cfg_r[w], wp_lo_r[w], wp_hi_r[w]);
      wp_hit[w] = lo_le_hi && (first_hit || second_hit);
    end
  end

  // A kill drops the packets of ages 1 to 3, so it clears the hit of age 2
  // and masks that of age 3
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wp_hit_r <= '0;
    else wp_hit_r <= i_kill ? '0 : wp_hit;
  end

  // ===========================================================================
  // Requests and cause
  // ===========================================================================

  logic [WP_W-1:0] wp_req;
  logic            cause_clear;

  assign wp_req      = (i_active && !i_kill) ? wp_hit_r : '0;
  assign o_halt_req  = i_active && (i_halt_req || step_req_r);
  assign o_break_req = |bp_match;
  assign o_watch_req = |wp_req;
  assign cause_clear = i_start_write;

  // A watchpoint whose own packet traps in its request cycle sets no bit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cause_bp_r   <= '0;
      cause_wp_r   <= '0;
      cause_step_r <= 1'b0;
      cause_halt_r <= 1'b0;
    end else begin
      cause_bp_r   <= (cause_clear ? '0 : cause_bp_r) | bp_match;
      cause_wp_r   <= (cause_clear ? '0 : cause_wp_r) | (i_precise ? '0 : wp_req);
      cause_step_r <= (cause_step_r && !cause_clear) || (i_active && step_req_r);
      cause_halt_r <= (cause_halt_r && !cause_clear) || (i_active && i_halt_req);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_known :
  assert property (!$isunknown(
      {o_halt_req, o_break_req, o_watch_req, i_start, i_active, i_window, i_kill, i_apb_req.sel}
  ));

  a_no_request_unless_active :
  assert property (o_halt_req || o_break_req || o_watch_req |-> i_active);

  a_no_request_halted :
  assert property (i_halted |-> !o_halt_req && !o_break_req && !o_watch_req);

  a_one_match_per_stop :
  assert property (su_held_r |-> !su_match);

  a_no_breakpoint_in_window :
  assert property (i_window |-> bp_match == '0);

  a_step_after_issue :
  assert property (step_req_r |-> $past(issue_any));

  a_step_request_pulse :
  assert property (step_req_r |=> !step_req_r);

  a_no_watch_in_kill :
  assert property (i_kill |-> !o_watch_req);

  a_start_when_halted :
  assert property (i_start |-> i_halted);

  a_error_only_in_window :
  assert property (o_apb_rsp.slverr |-> i_apb_req.sel);

endmodule
