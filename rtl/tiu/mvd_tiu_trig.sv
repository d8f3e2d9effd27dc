// -----------------------------------------------------------------------------
// mvd_tiu_trig.sv
// Trigger entries, time compare and start decision
// -----------------------------------------------------------------------------

module mvd_tiu_trig
  import mvd_pkg::*;
  import mvd_tiu_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [SYS_TIME_W-1:0] i_sys_time,

    // Coupling control
    input  trig_cmd_t i_cmd,
    output trig_req_t o_req,
    input  trig_rsp_t i_rsp,
    output trig_req_t o_prefetch,
    output logic      o_armed,

    // Late events, interrupt line 31
    output logic       o_late,
    output logic [3:0] o_late_count,

    // Register writes and contents
    input  tiu_wr_t                    i_wr_core,
    input  tiu_wr_t                    i_wr_apb,
    output logic    [TRIG_ENTRIES-1:0] o_armed_mask,
    output logic    [TRIG_ENTRIES-1:0] o_late_mask,
    output logic    [  SYS_TIME_W-1:0] o_time      [TRIG_ENTRIES],
    output kdesc_t                     o_desc      [TRIG_ENTRIES],
    output logic    [  SYS_TIME_W-1:0] o_late_time [TRIG_ENTRIES]
);

  localparam int HALF_W = SYS_TIME_W / 2;

  // ===========================================================================
  // Entries
  // ===========================================================================

  logic   [TRIG_ENTRIES-1:0] armed_r;
  logic   [TRIG_ENTRIES-1:0] armed_nxt;
  logic   [TRIG_ENTRIES-1:0] fresh_r;
  logic   [TRIG_ENTRIES-1:0] fresh_late_r;
  logic   [TRIG_ENTRIES-1:0] arming;
  logic   [TRIG_ENTRIES-1:0] live;
  logic   [  SYS_TIME_W-1:0] at_r          [TRIG_ENTRIES];
  logic   [  SYS_TIME_W-1:0] at_nxt        [TRIG_ENTRIES];
  kdesc_t                    desc_r        [TRIG_ENTRIES];
  kdesc_t                    desc_nxt      [TRIG_ENTRIES];
  logic   [TRIG_ENTRIES-1:0] late_mask_r;
  logic   [TRIG_ENTRIES-1:0] late_mask_nxt;
  logic   [  SYS_TIME_W-1:0] late_time_r   [TRIG_ENTRIES];
  logic   [  SYS_TIME_W-1:0] late_time_nxt [TRIG_ENTRIES];
  logic   [TRIG_ENTRIES-1:0] prefetch_r;
  logic   [TRIG_ENTRIES-1:0] prefetch_nxt;

  // ===========================================================================
  // Time compare
  // ===========================================================================

  // The time is registered at the port. The first stage compares each half
  // against the entry, and the second joins the halves and looks for the
  // crossing, so that no stage holds more than a 32-bit compare.
  logic   [  SYS_TIME_W-1:0] time_r;
  logic   [TRIG_ENTRIES-1:0] high_above_r;
  logic   [TRIG_ENTRIES-1:0] high_equal_r;
  logic   [TRIG_ENTRIES-1:0] low_reached_r;
  logic   [TRIG_ENTRIES-1:0] reached;
  logic   [TRIG_ENTRIES-1:0] reached_r;

  always_ff @(posedge i_clk) time_r <= i_sys_time;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      high_above_r  <= '0;
      high_equal_r  <= '0;
      low_reached_r <= '0;
      reached_r     <= '0;
    end else begin
      for (int e = 0; e < TRIG_ENTRIES; e++) begin
        high_above_r[e]  <= time_r[SYS_TIME_W-1:HALF_W] > at_r[e][SYS_TIME_W-1:HALF_W];
        high_equal_r[e]  <= time_r[SYS_TIME_W-1:HALF_W] == at_r[e][SYS_TIME_W-1:HALF_W];
        low_reached_r[e] <= time_r[HALF_W-1:0] >= at_r[e][HALF_W-1:0];
      end
      reached_r <= reached;
    end
  end

  assign reached = high_above_r | (high_equal_r & low_reached_r);

  // An entry takes part two cycles after it is armed, once both compare
  // results in flight were made against its own time
  assign live    = armed_r & ~fresh_r & ~fresh_late_r;

  // ===========================================================================
  // Decision
  // ===========================================================================

  logic [TRIG_ENTRIES-1:0] due;
  logic [TRIG_ENTRIES-1:0] past;
  logic [  TRIG_IDX_W-1:0] winner;
  logic                    accept;
  logic [TRIG_ENTRIES-1:0] late_now;
  logic                    claim_r;
  logic [  TRIG_IDX_W-1:0] claim_entry_r;
  logic [  SYS_TIME_W-1:0] claim_time_r;
  logic                    cancel_late;

  // A live entry whose previous compare already reached its time was armed
  // too late, because a crossing always disarms the entry.
  assign due  = live & reached & ~reached_r;
  assign past = live & reached_r;

  always_comb begin
    winner = '0;
    for (int e = TRIG_ENTRIES - 1; e >= 0; e--) begin
      if (due[e]) winner = TRIG_IDX_W'(e);
    end
  end

  always_comb begin
    o_req        = '0;
    o_req.valid  = |due;
    o_req.entry  = winner;
    o_req.kernel = desc_r[winner];
  end

  assign accept = o_req.valid && i_rsp.start_ok;

  always_comb begin
    late_now = past | due;
    if (accept) late_now[winner] = 1'b0;
  end

  // The claimed start is closed by the first packet or by a cancel
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_r       <= 1'b0;
      claim_entry_r <= '0;
      claim_time_r  <= '0;
    end else begin
      if (i_rsp.started || i_rsp.cancelled) claim_r <= 1'b0;
      if (accept) begin
        claim_r       <= 1'b1;
        claim_entry_r <= winner;
        claim_time_r  <= at_r[winner];
      end
    end
  end

  assign cancel_late  = i_rsp.cancelled && claim_r;
  assign o_late       = (late_now != '0) || cancel_late;
  assign o_late_count = 4'($countones(late_now)) + 4'(cancel_late);

  // ===========================================================================
  // Register updates
  // ===========================================================================

  logic [TRIG_ENTRIES-1:0] command;
  logic [TRIG_ENTRIES-1:0] arm_written;
  logic [TRIG_ENTRIES-1:0] disarm_written;
  logic [TRIG_ENTRIES-1:0] late_cleared;

  // A command of the core takes the entry, and a bus write to it in the same
  // cycle is lost
  always_comb begin
    command = '0;
    if (i_cmd.valid) command[i_cmd.entry] = 1'b1;
    arm_written =
        TRIG_ENTRIES'(ones_written(i_wr_core, W_TRIG_ARM) | ones_written(i_wr_apb, W_TRIG_ARM));
    disarm_written = TRIG_ENTRIES
        '(ones_written(i_wr_core, W_TRIG_DISARM) | ones_written(i_wr_apb, W_TRIG_DISARM));
    late_cleared =
        TRIG_ENTRIES'(ones_written(i_wr_core, W_TRIG_LATE) | ones_written(i_wr_apb, W_TRIG_LATE));
  end

  function automatic tiu_word_t entry_word(tiu_word_t first, int entry);
    return first + TIU_WORD_W'(entry * TRIG_STRIDE_WORDS);
  endfunction

  // New time and descriptor of an entry from the two write ports, the
  // core's last so that it wins
  function automatic logic [SYS_TIME_W-1:0] time_written(logic [SYS_TIME_W-1:0] old_time,
                                                         tiu_wr_t wr, int entry);
    logic [SYS_TIME_W-1:0] value;
    value = old_time;
    if (write_hit(wr, entry_word(W_TRIG_TIME_LO, entry))) begin
      value[HALF_W-1:0] = merge(old_time[HALF_W-1:0], wr);
    end
    if (write_hit(wr, entry_word(W_TRIG_TIME_HI, entry))) begin
      value[SYS_TIME_W-1:HALF_W] = merge(old_time[SYS_TIME_W-1:HALF_W], wr);
    end
    return value;
  endfunction

  function automatic kdesc_t desc_written(kdesc_t old_desc, tiu_wr_t wr, int entry);
    kdesc_t value;
    value = old_desc;
    if (write_hit(wr, entry_word(W_TRIG_DESC, entry))) begin
      value = KDESC_W'(merge(32'(old_desc), wr));
    end
    return value;
  endfunction

  always_comb begin
    for (int e = 0; e < TRIG_ENTRIES; e++) begin
      // Decisions disarm first, then the writes of this cycle apply
      armed_nxt[e] = armed_r[e] && !due[e] && !past[e];
      at_nxt[e]    = at_r[e];
      desc_nxt[e]  = desc_r[e];
      arming[e]    = 1'b0;

      if (command[e]) begin
        armed_nxt[e] = i_cmd.arm;
        arming[e]    = i_cmd.arm;
        if (i_cmd.arm) begin
          at_nxt[e]   = i_cmd.at;
          desc_nxt[e] = i_cmd.kernel;
        end
      end else begin
        // Time and descriptor of an armed entry are read-only
        if (!armed_r[e]) begin
          at_nxt[e]   = time_written(time_written(at_r[e], i_wr_apb, e), i_wr_core, e);
          desc_nxt[e] = desc_written(desc_written(desc_r[e], i_wr_apb, e), i_wr_core, e);
        end
        if (disarm_written[e]) begin
          armed_nxt[e] = 1'b0;
        end else if (arm_written[e] && !armed_r[e]) begin
          armed_nxt[e] = 1'b1;
          arming[e]    = 1'b1;
        end
      end
    end
  end

  // Late events. A new event wins over a clear in the same cycle.
  always_comb begin
    late_mask_nxt = late_mask_r & ~late_cleared;
    for (int e = 0; e < TRIG_ENTRIES; e++) begin
      late_time_nxt[e] = late_time_r[e];
      if (cancel_late && claim_entry_r == TRIG_IDX_W'(e)) begin
        late_mask_nxt[e] = 1'b1;
        late_time_nxt[e] = claim_time_r;
      end
      if (late_now[e]) begin
        late_mask_nxt[e] = 1'b1;
        late_time_nxt[e] = at_r[e];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r      <= '0;
      fresh_r      <= '0;
      fresh_late_r <= '0;
      late_mask_r  <= '0;
      prefetch_r   <= '0;
      for (int e = 0; e < TRIG_ENTRIES; e++) begin
        at_r[e]        <= '0;
        desc_r[e]      <= '0;
        late_time_r[e] <= '0;
      end
    end else begin
      armed_r      <= armed_nxt;
      fresh_r      <= arming;
      fresh_late_r <= fresh_r;
      late_mask_r  <= late_mask_nxt;
      prefetch_r   <= prefetch_nxt;
      for (int e = 0; e < TRIG_ENTRIES; e++) begin
        at_r[e]        <= at_nxt[e];
        desc_r[e]      <= desc_nxt[e];
        late_time_r[e] <= late_time_nxt[e];
      end
    end
  end

  // ===========================================================================
  // Prefetch requests
  // ===========================================================================

  // Entries armed in one cycle are sent one a cycle, lowest index first. An
  // entry disarmed before its turn is dropped.
  logic [TRIG_IDX_W-1:0] prefetch_entry;

  always_comb begin
    prefetch_entry = '0;
    for (int e = TRIG_ENTRIES - 1; e >= 0; e--) begin
      if (prefetch_r[e]) prefetch_entry = TRIG_IDX_W'(e);
    end
  end

  always_comb begin
    o_prefetch        = '0;
    o_prefetch.valid  = |prefetch_r;
    o_prefetch.entry  = prefetch_entry;
    o_prefetch.kernel = desc_r[prefetch_entry];

    prefetch_nxt      = prefetch_r;
    if (o_prefetch.valid) prefetch_nxt[prefetch_entry] = 1'b0;
    prefetch_nxt = (prefetch_nxt & armed_nxt) | arming;
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign o_armed      = (armed_r != '0) || claim_r;
  assign o_armed_mask = armed_r;
  assign o_late_mask  = late_mask_r;
  assign o_time       = at_r;
  assign o_desc       = desc_r;
  assign o_late_time  = late_time_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_rsp_known :
  assert property (!$isunknown({i_cmd.valid, i_rsp}));

  a_started_claimed :
  assert property (i_rsp.started |-> claim_r && !i_rsp.cancelled);

  a_cancelled_claimed :
  assert property (i_rsp.cancelled |-> claim_r);

  // The first kernel packet issues two cycles after the decision
  a_started_two_after_accept :
  assert property (i_rsp.started |-> $past(accept, 2));

  a_accept_closed :
  assert property ($past(accept, 2) |-> i_rsp.started || i_rsp.cancelled || $past(i_rsp.cancelled));

  a_one_claim :
  assert property (accept |-> !claim_r || i_rsp.started || i_rsp.cancelled);

  a_command_alone :
  assert property (!(i_cmd.valid && i_wr_core.valid));

  a_due_live :
  assert property ((due | past) == ((due | past) & live));

endmodule
