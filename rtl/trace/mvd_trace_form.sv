// -----------------------------------------------------------------------------
// mvd_trace_form.sv
// Trace packet formation, atoms, positions and drops
// -----------------------------------------------------------------------------

module mvd_trace_form
  import mvd_pkg::*;
  import mvd_trace_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Controls and events of one cycle
    input logic                         i_enable,
    input logic                         i_su_on,
    input logic                         i_k_on,
    input logic                         i_ts_on,
    input logic        [TRC_SYNC_W-1:0] i_period,
    input trc_events_t                  i_events,

    // FIFO space left by the FIFO and the later stages
    input logic [FIFO_COUNT_W-1:0] i_free,

    // Packets of the cycle, registered
    output logic      [8*SLOT_TOTAL-1:0] o_bytes,
    output slot_len_t                    o_len   [TRC_SLOTS],
    output logic      [ CYCLE_LEN_W-1:0] o_offset[TRC_SLOTS],
    output logic      [ CYCLE_LEN_W-1:0] o_total,
    output logic                         o_flush,

    // Status
    output logic o_start,
    output logic o_overflow_event,
    output logic o_overflow,
    output logic o_idle
);

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef enum logic [2:0] {
    ST_OFF      = 3'd0,
    ST_START    = 3'd1,
    ST_RUN      = 3'd2,
    ST_OVERFLOW = 3'd3,
    ST_END      = 3'd4
  } state_e;

  localparam int ACC_N_W = 3;
  localparam int ATOM_BOUND = 8;
  localparam int SU_ATOMS = 3;
  localparam int LARGEST_CYCLE = ATOM_BOUND + LEN_VALUE + LEN_KSTART + LEN_RETURN + LEN_KDROP
      + LEN_ENTRY + LEN_HALT + LEN_RESUME + LEN_TS + LEN_FLUSH;

  // Open atoms of one stream. A run and open atoms are never held together.
  typedef struct packed {
    logic [ATOMS_PER_BYTE-2:0] bits;
    logic [ACC_N_W-1:0]        count;
    logic [RUN_W-1:0]          run;
  } atoms_t;

  typedef struct packed {
    logic [1:0] len;
    logic [7:0] second;
    logic [7:0] first;
  } atom_out_t;

  // Written-out form of the open atoms
  function automatic atom_out_t close(atoms_t acc, logic stream);
    atom_out_t       result;
    logic      [5:0] field;
    result = '0;
    field  = 6'(1) << acc.count;
    for (int b = 0; b < ATOMS_PER_BYTE - 1; b++) begin
      if (ACC_N_W'(b) < acc.count) field[b] = acc.bits[b];
    end
    if (acc.run != '0) begin
      result.len    = 2'd2;
      result.first  = stream ? HDR_RUN_K : HDR_RUN_SU;
      result.second = acc.run;
    end else if (acc.count != '0) begin
      result.len   = 2'd1;
      result.first = {1'b1, stream, field};
    end
    return result;
  endfunction

  typedef struct packed {
    atoms_t    acc;
    atom_out_t out;
  } step_t;

  // Adds the cycle's atoms to the open atoms, oldest first in bit 0
  function automatic step_t add_atoms(atoms_t acc, logic [SU_ATOMS-1:0] bits, logic [1:0] count,
                                      logic stream);
    step_t               result;
    logic  [        2:0] mask;
    logic  [    RUN_W:0] run_sum;
    logic  [        7:0] joined;
    logic  [ACC_N_W-1:0] total;
    result.acc = acc;
    result.out = '0;
    mask       = 3'((4'(1) << count) - 4'(1));
    run_sum    = {1'b0, acc.run} + (RUN_W + 1)'(count);
    joined     = 8'(acc.bits) | (8'(bits & mask) << acc.count);
    total      = acc.count + ACC_N_W'(count);
    if (count != '0) begin
      if (acc.count == '0 && (bits & mask) == mask) begin
        if (run_sum > (RUN_W + 1)'(RUN_MAX)) begin
          result.out     = close(acc, stream);
          result.acc.run = RUN_W'(count);
        end else begin
          result.acc.run = run_sum[RUN_W-1:0];
        end
      end else if (acc.run != '0) begin
        result.out       = close(acc, stream);
        result.acc.run   = '0;
        result.acc.bits  = 4'(bits & mask);
        result.acc.count = ACC_N_W'(count);
      end else if (total >= ACC_N_W'(ATOMS_PER_BYTE)) begin
        result.out.len   = 2'd1;
        result.out.first = {1'b1, stream, 1'b1, joined[ATOMS_PER_BYTE-1:0]};
        result.acc.bits  = 4'(joined >> ATOMS_PER_BYTE);
        result.acc.count = total - ACC_N_W'(ATOMS_PER_BYTE);
      end else begin
        result.acc.bits  = joined[ATOMS_PER_BYTE-2:0];
        result.acc.count = total;
      end
    end
    return result;
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  state_e                     state_r;
  atoms_t                     su_acc_r;
  atoms_t                     k_acc_r;
  logic   [     SU_POS_W-1:0] su_pos_r;
  logic   [      K_POS_W-1:0] k_pos_r;
  pc_t                        addr_ref_r;
  logic                       sync_due_r;
  logic   [   TRC_SYNC_W-1:0] since_sync_r;
  logic   [CANCEL_CYCLES-2:0] su_history_r;
  logic   [CANCEL_CYCLES-2:0] k_history_r;
  logic                       su_on_r;
  logic                       k_on_r;
  logic                       su_wait_r;
  logic                       k_wait_r;
  logic                       flush_wait_r;

  // ===========================================================================
  // Events of the cycle
  // ===========================================================================

  logic                       tracing;
  logic                       end_now;
  logic                       su_issue;
  logic                       k_issue;
  logic   [     SU_ATOMS-1:0] su_bits;
  logic   [              1:0] su_count;
  logic   [     SU_ATOMS-1:0] k_bits;
  logic   [              1:0] k_count;
  logic                       value;
  logic                       kstart;
  logic                       kdrop;
  logic                       jr;
  logic                       rti;
  logic                       entry;
  logic                       halt;
  logic                       resume;
  logic                       stamp;
  logic                       flush;

  logic                       su_raw;
  logic                       k_raw;
  logic                       su_rise;
  logic                       k_rise;
  logic                       su_wait;
  logic                       k_wait;
  logic                       su_live;
  logic                       k_live;
  logic                       value_raw;
  logic                       kstart_raw;
  logic                       kdrop_raw;
  logic                       rti_raw;
  logic                       sync_go;

  // Events count while the trace runs, and the disable cycle traces none. A
  // stream switched on while the trace runs stays silent until the next sync,
  // which gives the decoder its new start point.
  assign tracing    = i_enable && state_r != ST_OFF && state_r != ST_END;
  assign end_now    = !i_enable && (state_r == ST_RUN);
  assign su_raw     = tracing && i_su_on;
  assign k_raw      = tracing && i_k_on;
  assign su_rise    = i_su_on && !su_on_r;
  assign k_rise     = i_k_on && !k_on_r;
  assign su_wait    = su_wait_r || su_rise;
  assign k_wait     = k_wait_r || k_rise;
  assign su_live    = su_raw && (!su_wait || sync_go);
  assign k_live     = k_raw && (!k_wait || sync_go);
  assign value_raw  = su_raw && i_events.value_valid;
  assign kstart_raw = k_raw && i_events.seq.kernel.claim;
  assign kdrop_raw  = k_raw && i_events.seq.kernel.drop;
  assign rti_raw    = (su_raw || k_raw) && i_events.ctl.rti_taken;

  assign su_issue   = su_live && i_events.su_issue;
  assign k_issue    = k_live && i_events.k_issue;
  assign value      = value_raw && !su_wait;
  assign kstart     = kstart_raw && !k_wait;
  assign kdrop      = kdrop_raw && !k_wait;
  assign jr         = su_live && i_events.ctl.jr_taken;
  assign rti        = rti_raw && ((su_raw && !su_wait) || (k_raw && !k_wait));
  assign entry      = tracing && i_events.entry_valid;
  assign halt       = tracing && i_events.halt_valid;
  assign resume     = tracing && i_events.resume_valid;
  assign stamp      = i_ts_on && (kstart || (entry && i_events.entry_irq));
  assign flush      = i_events.flush;

  // A flush closes the atoms with a FLUSH packet while the trace runs. In the
  // overflow state its mark waits for an OVERFLOW, so the flushed bytes end
  // with the mark of the drop.
  logic flush_close;
  logic ovf_flush_go;

  assign flush_close = flush && (end_now || (i_enable && (state_r == ST_RUN || state_r == ST_START)));
  assign ovf_flush_go = state_r == ST_OVERFLOW && i_enable && (flush_wait_r || flush) && !sync_go
      && i_free != '0;

  // SU atoms: CTL operation, LP1 end, LP0 end
  always_comb begin
    su_bits  = '0;
    su_count = '0;
    if (su_live) begin
      if (i_events.ctl.atom_valid) begin
        su_bits[su_count] = i_events.ctl.atom;
        su_count          = su_count + 2'd1;
      end
      if (i_events.su_loop.inner_hit) begin
        su_bits[su_count] = i_events.su_loop.inner_back;
        su_count          = su_count + 2'd1;
      end
      if (i_events.su_loop.outer_hit) begin
        su_bits[su_count] = i_events.su_loop.outer_back;
        su_count          = su_count + 2'd1;
      end
    end
  end

  // Kernel atoms: SLP1 end, SLP0 end
  always_comb begin
    k_bits  = '0;
    k_count = '0;
    if (k_live) begin
      if (i_events.seq.loops.inner_hit) begin
        k_bits[k_count] = i_events.seq.loops.inner_back;
        k_count         = k_count + 2'd1;
      end
      if (i_events.seq.loops.outer_hit) begin
        k_bits[k_count] = i_events.seq.loops.outer_back;
        k_count         = k_count + 2'd1;
      end
    end
  end

  // ===========================================================================
  // Sync decision and groups
  // ===========================================================================

  logic blocking;
  logic pre_group;
  logic post_group;

  // A sync waits for a cycle without the larger packets, which bounds the
  // cycle's length. The events of a silent stream count too, which keeps the
  // decision off the stream gates.
  assign blocking = value_raw || kstart_raw || rti_raw || kdrop_raw || entry || halt || resume
      || (i_ts_on && (kstart_raw || (entry && i_events.entry_irq)));

  always_comb begin
    unique case (state_r)
      ST_START:    sync_go = i_enable && !blocking;
      ST_RUN:      sync_go = i_enable && !blocking && sync_due_r;
      ST_OVERFLOW: sync_go = i_enable && !blocking && i_free >= FIFO_COUNT_W'(RECOVER_FREE);
      default:     sync_go = 1'b0;
    endcase
  end

  assign pre_group = sync_go || value || kstart;
  assign post_group = jr || rti || kdrop || entry || halt || resume || stamp || flush_close
      || end_now;

  // ===========================================================================
  // Atoms
  // ===========================================================================

  atom_out_t su_close1;
  atom_out_t k_close1;
  step_t     su_step;
  step_t     k_step;
  atom_out_t su_close2;
  atom_out_t k_close2;
  atoms_t    su_acc_nxt;
  atoms_t    k_acc_nxt;

  always_comb begin
    atoms_t su_acc;
    atoms_t k_acc;
    su_acc    = su_acc_r;
    k_acc     = k_acc_r;
    su_close1 = '0;
    k_close1  = '0;
    if (pre_group) begin
      su_close1 = close(su_acc, 1'b0);
      k_close1  = close(k_acc, 1'b1);
      su_acc    = '0;
      k_acc     = '0;
    end

    su_step   = add_atoms(su_acc, su_bits, su_count, 1'b0);
    k_step    = add_atoms(k_acc, k_bits, k_count, 1'b1);
    su_acc    = su_step.acc;
    k_acc     = k_step.acc;

    su_close2 = '0;
    k_close2  = '0;
    if (post_group) begin
      su_close2 = close(su_acc, 1'b0);
      k_close2  = close(k_acc, 1'b1);
      su_acc    = '0;
      k_acc     = '0;
    end
    su_acc_nxt = su_acc;
    k_acc_nxt  = k_acc;
  end

  // ===========================================================================
  // Positions
  // ===========================================================================

  logic [SU_POS_W-1:0] su_pos_pre;
  logic [SU_POS_W-1:0] su_pos_post;
  logic [ K_POS_W-1:0] k_pos_pre;
  logic [ K_POS_W-1:0] k_pos_post;
  logic [  DROP_W-1:0] su_drop;
  logic [  DROP_W-1:0] k_drop;

  function automatic logic [SU_POS_W-1:0] su_step_pos(logic [SU_POS_W-1:0] pos, logic issue);
    return (issue && pos != '1) ? pos + SU_POS_W'(1) : pos;
  endfunction

  function automatic logic [K_POS_W-1:0] k_step_pos(logic [K_POS_W-1:0] pos, logic issue);
    return (issue && pos != '1) ? pos + K_POS_W'(1) : pos;
  endfunction

  assign su_pos_pre  = sync_go ? '0 : su_pos_r;
  assign su_pos_post = (su_count != '0) ? '0 : su_step_pos(su_pos_pre, su_issue);
  assign k_pos_pre   = (sync_go || kstart) ? '0 : k_pos_r;
  assign k_pos_post  = (k_count != '0) ? '0 : k_step_pos(k_pos_pre, k_issue);

  // A precise trap cancels the issues of its last five cycles
  always_comb begin
    su_drop = '0;
    k_drop  = '0;
    if (i_events.entry_precise) begin
      su_drop = DROP_W'(su_issue);
      k_drop  = DROP_W'(k_issue);
      for (int a = 0; a < CANCEL_CYCLES - 1; a++) begin
        su_drop = su_drop + DROP_W'(su_history_r[a]);
        k_drop  = k_drop + DROP_W'(k_history_r[a]);
      end
    end
  end

  // ===========================================================================
  // Packets
  // ===========================================================================

  // The disable cycle traces no event, so its END and FLUSH count under the
  // stream enables of the cycle before, which a write of TRC_CTRL = 0 clears
  // together with EN
  logic su_counted;
  logic k_counted;

  assign su_counted = end_now ? su_on_r : i_su_on;
  assign k_counted  = end_now ? k_on_r : i_k_on;

  pc_t     addr_ref;
  logic    addr_short;
  value_t  value_pl;
  kstart_t kstart_pl;
  return_t return_pl;
  entry_t  entry_pl;
  halt_t   halt_pl;
  resume_t resume_pl;
  sync_t   sync_pl;
  end_t    end_pl;
  end_t    flush_pl;

  assign addr_ref   = sync_go ? '0 : addr_ref_r;
  assign addr_short = i_events.ctl.target[PC_W-1:ADDR_SHORT_W] == addr_ref[PC_W-1:ADDR_SHORT_W];

  always_comb begin
    value_pl            = '0;
    value_pl.index      = i_events.value_index;
    value_pl.pos        = su_pos_pre;
    value_pl.data       = i_events.value_data;

    kstart_pl           = '0;
    kstart_pl.trigger   = i_events.seq.kernel.trigger;
    kstart_pl.kernel    = i_events.seq.kernel.claim_kernel;

    return_pl           = '0;
    return_pl.target    = i_events.ctl.target;
    return_pl.mode      = i_events.estatus_mode;
    return_pl.eseq      = i_events.eseq;
    return_pl.k_pos     = i_k_on ? k_pos_post : '0;

    entry_pl            = '0;
    entry_pl.irq        = i_events.entry_irq;
    entry_pl.code       = i_events.entry_code;
    entry_pl.precise    = i_events.entry_precise;
    entry_pl.entered    = i_events.entry_entered;
    entry_pl.su_pos     = i_su_on ? su_pos_post : '0;
    entry_pl.su_drop    = i_su_on ? su_drop : '0;
    entry_pl.k_pos      = (i_k_on && !rti) ? k_pos_post : '0;
    entry_pl.k_drop     = i_k_on ? k_drop : '0;
    entry_pl.epc        = i_events.entry_epc;
    entry_pl.eseq       = i_events.entry_irq ? i_events.entry_eseq : '0;
    entry_pl.handler    = i_events.entry_handler;

    halt_pl             = '0;
    halt_pl.su_pos      = (i_su_on && !entry) ? su_pos_post : '0;
    halt_pl.k_pos       = (i_k_on && !entry && !rti) ? k_pos_post : '0;
    halt_pl.su_next     = i_events.halt_pc;
    halt_pl.k_run       = i_events.seq.kernel.running;
    halt_pl.k_next      = i_events.seq.kernel.running ? i_events.seq.kernel.next_pc : '0;

    resume_pl           = '0;
    resume_pl.start     = i_events.resume_pc;
    resume_pl.k_run     = i_events.seq.kernel.running;
    resume_pl.k_next    = i_events.seq.kernel.running ? i_events.seq.kernel.next_pc : '0;

    sync_pl             = '0;
    sync_pl.su_next     = i_events.su_next;
    sync_pl.mode        = i_events.mode;
    sync_pl.handler     = i_events.handler;
    sync_pl.lp0         = i_events.su_loop.outer;
    sync_pl.lp1         = i_events.su_loop.inner;
    sync_pl.k_valid     = i_events.seq.kernel.running || i_events.seq.kernel.suspended;
    sync_pl.k_suspended = i_events.seq.kernel.suspended;
    sync_pl.k_next      = i_events.seq.kernel.next_pc;
    sync_pl.kernel      = i_events.seq.kernel.kernel;
    sync_pl.slp0        = i_events.seq.loops.outer;
    sync_pl.slp1        = i_events.seq.loops.inner;
    sync_pl.time_now    = i_events.time_now;
    sync_pl.su_pos      = i_su_on ? su_pos_r : '0;
    sync_pl.k_pos       = i_k_on ? k_pos_r : '0;
    sync_pl.su_on       = i_su_on;
    sync_pl.k_on        = i_k_on;

    end_pl              = '0;
    end_pl.su_pos       = su_counted ? su_pos_r : '0;
    end_pl.k_pos        = k_counted ? k_pos_r : '0;

    flush_pl            = '0;
    flush_pl.su_pos     = (su_counted && !entry && !resume) ? su_pos_post : '0;
    flush_pl.k_pos      = (k_counted && !entry && !resume && !rti) ? k_pos_post : '0;
  end

  // ===========================================================================
  // Slots and lengths
  // ===========================================================================

  logic      [8*SLOT_TOTAL-1:0] bytes;
  slot_len_t                    len         [TRC_SLOTS];
  logic      [ CYCLE_LEN_W-1:0] total;
  logic      [ CYCLE_LEN_W-1:0] offset      [TRC_SLOTS];
  logic                         fits;
  logic                         write;
  logic                         end_pending;

  always_comb begin
    bytes = '0;
    for (int k = 0; k < TRC_SLOTS; k++) len[k] = '0;

    bytes[8*slot_base(S_SU_CLOSE1)+:16] = {su_close1.second, su_close1.first};
    bytes[8*slot_base(S_K_CLOSE1)+:16]  = {k_close1.second, k_close1.first};
    bytes[8*slot_base(S_SU_ATOMS)+:16]  = {su_step.out.second, su_step.out.first};
    bytes[8*slot_base(S_K_ATOMS)+:16]   = {k_step.out.second, k_step.out.first};
    bytes[8*slot_base(S_SU_CLOSE2)+:16] = {su_close2.second, su_close2.first};
    bytes[8*slot_base(S_K_CLOSE2)+:16]  = {k_close2.second, k_close2.first};
    len[S_SU_CLOSE1]                    = SLOT_LEN_W'(su_close1.len);
    len[S_K_CLOSE1]                     = SLOT_LEN_W'(k_close1.len);
    len[S_SU_ATOMS]                     = SLOT_LEN_W'(su_step.out.len);
    len[S_K_ATOMS]                      = SLOT_LEN_W'(k_step.out.len);
    len[S_SU_CLOSE2]                    = SLOT_LEN_W'(su_close2.len);
    len[S_K_CLOSE2]                     = SLOT_LEN_W'(k_close2.len);

    bytes[8*slot_base(S_OVERFLOW)+:8]   = HDR_OVERFLOW;
    if ((state_r == ST_OVERFLOW && (sync_go || ovf_flush_go)) || end_pending) begin
      len[S_OVERFLOW] = SLOT_LEN_W'(1);
    end

    bytes[8*slot_base(S_SYNC)+:8*LEN_SYNC] = {sync_pl, HDR_SYNC};
    if (sync_go) len[S_SYNC] = SLOT_LEN_W'(LEN_SYNC);

    bytes[8*slot_base(S_VALUE)+:8*LEN_VALUE] = {value_pl, HDR_VALUE};
    if (value) len[S_VALUE] = SLOT_LEN_W'(LEN_VALUE);

    bytes[8*slot_base(S_KSTART)+:8*LEN_KSTART] = {kstart_pl, HDR_KSTART};
    if (kstart) len[S_KSTART] = SLOT_LEN_W'(LEN_KSTART);

    if (rti) begin
      bytes[8*slot_base(S_TARGET)+:8*LEN_RETURN] = {return_pl, HDR_RETURN};
      len[S_TARGET]                              = SLOT_LEN_W'(LEN_RETURN);
    end else if (addr_short) begin
      bytes[8*slot_base(S_TARGET)+:8] = {HDR_ADDR, 1'b0, i_events.ctl.target[ADDR_SHORT_W-1:0]};
      if (jr) len[S_TARGET] = SLOT_LEN_W'(1);
    end else begin
      bytes[8*slot_base(
        S_TARGET
      )+:16] = {
        2'b00,
        i_events.ctl.target[PC_W-1:ADDR_SHORT_W],
        HDR_ADDR,
        1'b1,
        i_events.ctl.target[ADDR_SHORT_W-1:0]
      };
      if (jr) len[S_TARGET] = SLOT_LEN_W'(2);
    end

    bytes[8*slot_base(S_KDROP)+:8] = HDR_KDROP;
    if (kdrop) len[S_KDROP] = SLOT_LEN_W'(LEN_KDROP);

    bytes[8*slot_base(S_ENTRY)+:8*LEN_ENTRY] = {entry_pl, HDR_ENTRY};
    if (entry) len[S_ENTRY] = SLOT_LEN_W'(LEN_ENTRY);

    bytes[8*slot_base(S_HALT)+:8*LEN_HALT] = {halt_pl, HDR_HALT};
    if (halt) len[S_HALT] = SLOT_LEN_W'(LEN_HALT);

    bytes[8*slot_base(S_RESUME)+:8*LEN_RESUME] = {resume_pl, HDR_RESUME};
    if (resume) len[S_RESUME] = SLOT_LEN_W'(LEN_RESUME);

    bytes[8*slot_base(S_TS)+:8*LEN_TS] = {i_events.time_now[31:0], HDR_TS};
    if (stamp) len[S_TS] = SLOT_LEN_W'(LEN_TS);

    bytes[8*slot_base(S_FLUSH)+:8*LEN_FLUSH] = {flush_pl, HDR_FLUSH};
    if (flush_close) len[S_FLUSH] = SLOT_LEN_W'(LEN_FLUSH);

    bytes[8*slot_base(S_END)+:8*LEN_END] = {end_pl, HDR_END};
    if (end_now || end_pending) len[S_END] = SLOT_LEN_W'(LEN_END);

    if (ovf_flush_go) begin
      for (int k = 0; k < TRC_SLOTS; k++) if (k != S_OVERFLOW) len[k] = '0;
    end
  end

  always_comb begin
    logic [CYCLE_LEN_W-1:0] pre_sum;
    logic [CYCLE_LEN_W-1:0] atom_sum;
    logic [CYCLE_LEN_W-1:0] post_sum;

    // The lengths of groups 1, 2 and 5 follow from the event flags, and only
    // the atom slots wait for the atom packing, so their sum is added last
    pre_sum = '0;
    for (int k = 0; k < S_SU_ATOMS; k++) begin
      offset[k] = pre_sum;
      pre_sum   = pre_sum + CYCLE_LEN_W'(len[k]);
    end
    atom_sum = pre_sum;
    for (int k = S_SU_ATOMS; k <= S_K_CLOSE2; k++) begin
      offset[k] = atom_sum;
      atom_sum  = atom_sum + CYCLE_LEN_W'(len[k]);
    end
    post_sum = '0;
    for (int k = S_K_CLOSE2 + 1; k < TRC_SLOTS; k++) begin
      offset[k] = atom_sum + post_sum;
      post_sum  = post_sum + CYCLE_LEN_W'(len[k]);
    end
    total = atom_sum + post_sum;
  end

  // The fit check counts the atom slots at their widest, so that it does not
  // wait for the atom packing and the offsets
  logic [CYCLE_LEN_W-1:0] need;

  always_comb begin
    need = CYCLE_LEN_W'(ATOM_BOUND);
    for (int k = 0; k < TRC_SLOTS; k++) begin
      if (!(k inside {S_SU_CLOSE1, S_K_CLOSE1, S_SU_ATOMS, S_K_ATOMS, S_SU_CLOSE2, S_K_CLOSE2})) begin
        need = need + CYCLE_LEN_W'(len[k]);
      end
    end
  end

  assign fits        = FIFO_COUNT_W'(need) <= i_free;
  assign end_pending = state_r == ST_END && i_free >= FIFO_COUNT_W'(LEN_OVERFLOW + LEN_END);

  // A cycle is written whole or not at all. Before the first sync and while
  // dropping after an overflow only a sync cycle is written.
  always_comb begin
    unique case (state_r)
      ST_START:    write = sync_go && fits;
      ST_RUN:      write = fits;
      ST_OVERFLOW: write = sync_go || ovf_flush_go;
      ST_END:      write = end_pending;
      default:     write = 1'b0;
    endcase
  end

  // ===========================================================================
  // State update
  // ===========================================================================

  state_e state_nxt;
  logic   drop;
  logic   flush_defer;
  logic   flush_pending;
  logic   flush_done;

  assign drop          = state_r == ST_RUN && !fits;
  assign flush_defer   = state_r == ST_OVERFLOW || state_r == ST_END || drop;
  assign flush_pending = flush_wait_r || (flush && flush_defer);
  assign flush_done    = write && len[S_OVERFLOW] != '0;

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      ST_OFF:  if (i_enable) state_nxt = ST_START;
      ST_START: begin
        if (!i_enable) state_nxt = ST_OFF;
        else if (write) state_nxt = ST_RUN;
      end
      ST_RUN: begin
        if (end_now) state_nxt = fits ? ST_OFF : ST_END;
        else if (!fits) state_nxt = ST_OVERFLOW;
      end
      ST_OVERFLOW: begin
        if (!i_enable) state_nxt = ST_END;
        else if (sync_go) state_nxt = ST_RUN;
      end
      ST_END:  if (end_pending) state_nxt = ST_OFF;
      default: state_nxt = ST_OFF;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ST_OFF;
      su_acc_r     <= '0;
      k_acc_r      <= '0;
      su_pos_r     <= '0;
      k_pos_r      <= '0;
      addr_ref_r   <= '0;
      sync_due_r   <= 1'b0;
      since_sync_r <= '0;
      su_history_r <= '0;
      k_history_r  <= '0;
      su_on_r      <= 1'b0;
      k_on_r       <= 1'b0;
      su_wait_r    <= 1'b0;
      k_wait_r     <= 1'b0;
      flush_wait_r <= 1'b0;
    end else begin
      su_on_r      <= i_su_on;
      k_on_r       <= i_k_on;
      su_wait_r    <= su_wait && !(write && sync_go) && state_r != ST_OFF;
      k_wait_r     <= k_wait && !(write && sync_go) && state_r != ST_OFF;
      flush_wait_r <= flush_pending && !flush_done;
      state_r      <= state_nxt;
      su_history_r <= {su_history_r[CANCEL_CYCLES-3:0], su_issue};
      k_history_r  <= {k_history_r[CANCEL_CYCLES-3:0], k_issue};
      if (write && (state_r == ST_RUN || sync_go)) begin
        su_acc_r   <= su_acc_nxt;
        k_acc_r    <= k_acc_nxt;
        su_pos_r   <= (entry || resume || !su_live) ? '0 : su_pos_post;
        k_pos_r    <= (entry || resume || rti || !k_live) ? '0 : k_pos_post;
        addr_ref_r <= jr ? i_events.ctl.target : addr_ref;
      end else begin
        su_acc_r   <= '0;
        k_acc_r    <= '0;
        su_pos_r   <= '0;
        k_pos_r    <= '0;
        addr_ref_r <= '0;
      end

      // Periodic and position syncs
      if (sync_go || state_r != ST_RUN) begin
        since_sync_r <= '0;
        sync_due_r   <= 1'b0;
      end else begin
        if (write) begin
          logic [TRC_SYNC_W:0] sum;
          sum = {1'b0, since_sync_r} + (TRC_SYNC_W + 1)'(total);
          since_sync_r <= sum[TRC_SYNC_W] ? '1 : sum[TRC_SYNC_W-1:0];
        end
        // A precise trap, a resume and a stream switched on or off also ask for one
        if ((i_period != '0 && since_sync_r >= i_period) || su_pos_post >= SU_POS_W'(SU_POS_SYNC)
            || (entry && i_events.entry_precise) || resume || i_su_on != su_on_r
            || i_k_on != k_on_r) begin
          sync_due_r <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < TRC_SLOTS; k++) begin
        o_len[k]    <= '0;
        o_offset[k] <= '0;
      end
      o_total <= '0;
      o_flush <= 1'b0;
    end else begin
      for (int k = 0; k < TRC_SLOTS; k++) begin
        o_len[k]    <= write ? len[k] : '0;
        o_offset[k] <= write ? offset[k] : '0;
      end
      o_total <= write ? total : '0;
      o_flush <= (flush && !flush_defer) || (flush_pending && flush_done);
    end
  end

  // Packet bytes carry no control and need no reset
  always_ff @(posedge i_clk) begin
    o_bytes <= bytes;
  end

  assign o_start          = state_r == ST_OFF && i_enable;
  assign o_overflow_event = drop;
  assign o_overflow       = state_r == ST_OVERFLOW || state_r == ST_END;
  assign o_idle           = su_acc_r == '0 && k_acc_r == '0 && state_r != ST_END && !end_now;

  // Default clocking is outside the proof front end, which states the
  // overflow rule in its harness
`ifndef FORMAL

  // ===========================================================================
  // Assertions
  // ===========================================================================

  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_cycle_bound :
  assert property (total <= CYCLE_LEN_W'(CYCLE_BYTES));

  a_largest_cycle :
  assert property (total <= CYCLE_LEN_W'(LARGEST_CYCLE));

  // The RETURN places the kernel packets up to its cycle
  a_return_restarts_kernel :
  assert property (write && rti && state_r == ST_RUN |=> k_pos_r == '0);

  a_atoms_bound :
  assert property (total <= need);

  a_write_fits :
  assert property (write |-> FIFO_COUNT_W'(total) <= i_free);

  a_run_or_atoms :
  assert property ((su_acc_r.run == '0 || su_acc_r.count == '0)
      && (k_acc_r.run == '0 || k_acc_r.count == '0));

  a_open_atoms_bound :
  assert property (su_acc_r.count < ACC_N_W'(ATOMS_PER_BYTE)
      && k_acc_r.count < ACC_N_W'(ATOMS_PER_BYTE));

  // After a drop, no event packet is written before the OVERFLOW
  a_overflow_first :
  assert property (write && (state_r == ST_OVERFLOW || state_r == ST_END)
      |-> len[S_OVERFLOW] != '0);

  a_overflow_then_sync_or_end :
  assert property (len[S_OVERFLOW] != '0 |-> len[S_SYNC] != '0 || len[S_END] != '0 || ovf_flush_go);

  // A flush waiting on a drop completes only with an OVERFLOW
  a_flush_waits_for_overflow :
  assert property (o_flush && $past(flush_pending) |-> $past(flush_done));

  a_no_write_off :
  assert property (state_r == ST_OFF |-> !write);

  a_events_known :
  assert property (!$isunknown(
      {i_enable, i_events.su_issue, i_events.k_issue, i_events.entry_valid, i_events.flush}
  ));

`endif

endmodule
