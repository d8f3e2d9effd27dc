// -----------------------------------------------------------------------------
// mvd_couple_copy_formal.sv
// Copy-wait harness of the I-Buff and prefetch engine
// -----------------------------------------------------------------------------

// The I-Buff alone, with its three request sources and the sequencer state
// reduced to free choices under the rules of the Coupling Control datasheet.
// Before the wait any request may come. The wait is either a held start_l of
// kernel K with the sequencer idle, or kernel X resumed after rti, during
// which the SU may hold a start_l of its own. Kernels have 1 or 2 packets and
// start in the first eight entries, so that requests overlap often.
module mvd_couple_copy_formal
  import mvd_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_begin,
    input logic [1:0] i_busy_step,
    input logic       i_dispatch_valid,
    input logic       i_dispatch_ibpf,
    input logic [3:0] i_dispatch_kernel,
    input logic       i_trigger_valid,
    input logic [3:0] i_trigger_kernel,
    input logic       i_fetch_busy
);

  // ===========================================================================
  // Limits
  // ===========================================================================

  localparam int MAX_PACKETS = 2;
  localparam int BOUND = (PREFETCH_QUEUE + 2) * MAX_PACKETS + PREFETCH_QUEUE + 6;

  localparam logic [1:0] BUSY_IDLE = 2'd0;
  localparam logic [1:0] BUSY_RUN = 2'd1;
  localparam logic [1:0] BUSY_SUSPEND = 2'd2;
  localparam logic [1:0] BUSY_REFILL = 2'd3;

  function automatic kdesc_t small_kernel(logic [3:0] code);
    kdesc_t kernel;
    kernel.start = PC_W'(code[2:0]);
    kernel.count = 7'(code[3]) + 7'd1;
    return kernel;
  endfunction

  // ===========================================================================
  // Choices held for the whole proof
  // ===========================================================================

  // Their initial values are the solver's: the kind of wait, kernel K of the
  // held start_l, the sequencer's kernel X, and the start_l that the SU may
  // hold while X waits
  logic       choice_resume_r;
  logic [3:0] choice_held_r;
  logic [3:0] choice_busy_r;
  logic       choice_other_r;
  logic [3:0] choice_other_kernel_r;

  always_ff @(posedge i_clk) begin
    choice_resume_r       <= choice_resume_r;
    choice_held_r         <= choice_held_r;
    choice_busy_r         <= choice_busy_r;
    choice_other_r        <= choice_other_r;
    choice_other_kernel_r <= choice_other_kernel_r;
  end

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r)
      assume (!i_rst_n);
      else assume (i_rst_n);
  end

  // ===========================================================================
  // Sequencer state and sources
  // ===========================================================================

  logic   [                1:0] busy_r;
  logic                         waiting_r;
  logic                         begin_wait;
  kdesc_t                       busy_kernel;
  kdesc_t                       held_kernel;
  kdesc_t                       other_kernel;
  kdesc_t                       dispatch_kernel;
  kdesc_t                       trigger_kernel;
  logic                         busy_valid;
  logic                         refill;

  logic                         req_valid       [  PF_SOURCES];
  kdesc_t                       req_kernel      [  PF_SOURCES];
  logic                         req_accept      [  PF_SOURCES];
  kdesc_t                       lookup          [IBUF_LOOKUPS];
  logic                         resident        [IBUF_LOOKUPS];
  logic                         queued          [IBUF_LOOKUPS];
  logic                         held_valid;
  kdesc_t                       held_lookup;
  logic                         head_waits;
  logic                         imem_valid;
  pc_t                          imem_pc;
  logic                         imem_grant;
  logic   [IMEM_RD_LATENCY-1:0] grant_age_r;
  logic   [       PACKET_W-1:0] rd_packet;
  logic                         rd_hit;

  assign busy_kernel = small_kernel(choice_busy_r);
  assign held_kernel = small_kernel(choice_held_r);
  assign other_kernel = small_kernel(choice_other_kernel_r);
  assign dispatch_kernel = small_kernel(i_dispatch_kernel);
  assign trigger_kernel = small_kernel(i_trigger_kernel);
  assign busy_valid = busy_r != BUSY_IDLE;
  assign refill = busy_r == BUSY_REFILL && !resident[LOOKUP_SEQUENCER];

  // The held start_l's wait begins with the sequencer idle, and the resumed
  // kernel's wait at its rti
  assign begin_wait = i_rst_n && !waiting_r && i_begin
      && (choice_resume_r ? busy_r == BUSY_SUSPEND : busy_r == BUSY_IDLE);

  // Before the wait the sequencer may claim X when it is resident, end it,
  // suspend it, resume it or drop it. A resumed kernel that becomes resident
  // runs on. During a held start_l's wait nothing claims the sequencer.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r    <= BUSY_IDLE;
      waiting_r <= 1'b0;
    end else begin
      if (begin_wait) waiting_r <= 1'b1;
      case (busy_r)
        BUSY_IDLE: begin
          if (!waiting_r && !begin_wait && i_busy_step == 2'd1 && resident[LOOKUP_SEQUENCER]) begin
            busy_r <= BUSY_RUN;
          end
        end
        BUSY_RUN: begin
          if (!waiting_r && i_busy_step == 2'd1) busy_r <= BUSY_IDLE;
          if (!waiting_r && i_busy_step == 2'd2) busy_r <= BUSY_SUSPEND;
        end
        BUSY_SUSPEND: begin
          if (begin_wait) busy_r <= BUSY_REFILL;
          else if (!waiting_r && i_busy_step == 2'd1) busy_r <= BUSY_IDLE;
          else if (!waiting_r && i_busy_step == 2'd3) busy_r <= BUSY_REFILL;
        end
        default: begin
          if (resident[LOOKUP_SEQUENCER]) busy_r <= BUSY_RUN;
          else if (!waiting_r && i_busy_step == 2'd2) busy_r <= BUSY_SUSPEND;
        end
      endcase
    end
  end

  // Dispatch. Before the wait it offers an ibpf or a held start_l of any
  // kernel that does not overlap the busy one, which would trap. During the
  // wait it holds the start_l of K, or the SU's own start_l while X waits.
  logic dispatch_start_l;
  logic dispatch_overlaps;
  logic other_start_l;

  assign dispatch_overlaps = busy_valid && kernel_overlap(dispatch_kernel, busy_kernel);
  assign other_start_l     = choice_other_r && !kernel_overlap(other_kernel, busy_kernel);

  always_comb begin
    lookup[LOOKUP_DISPATCH] = dispatch_kernel;
    held_lookup             = dispatch_kernel;
    dispatch_start_l        = 1'b0;
    req_valid[PF_DISPATCH]  = 1'b0;
    if (!waiting_r) begin
      dispatch_start_l = i_dispatch_valid && !i_dispatch_ibpf && !dispatch_overlaps
          && !resident[LOOKUP_DISPATCH];
      req_valid[PF_DISPATCH] = (i_dispatch_valid && i_dispatch_ibpf && !dispatch_overlaps)
          || (dispatch_start_l && !queued[LOOKUP_DISPATCH]);
    end else if (!choice_resume_r) begin
      lookup[LOOKUP_DISPATCH] = held_kernel;
      dispatch_start_l        = !resident[LOOKUP_DISPATCH];
      req_valid[PF_DISPATCH]  = dispatch_start_l && !queued[LOOKUP_DISPATCH];
    end else begin
      lookup[LOOKUP_DISPATCH] = other_kernel;
      dispatch_start_l        = other_start_l && !resident[LOOKUP_DISPATCH];
      req_valid[PF_DISPATCH]  = dispatch_start_l && !queued[LOOKUP_DISPATCH];
    end
    held_valid              = dispatch_start_l;
    held_lookup             = lookup[LOOKUP_DISPATCH];
    req_kernel[PF_DISPATCH] = lookup[LOOKUP_DISPATCH];
  end

  // The sequencer asks for X while it waits for its copy
  assign lookup[LOOKUP_SEQUENCER] = busy_kernel;
  assign req_valid[PF_SEQUENCER] = refill && !queued[LOOKUP_SEQUENCER];
  assign req_kernel[PF_SEQUENCER] = busy_kernel;

  // The trigger unit prefetches an armed kernel unless it is resident or
  // queued. The bound assumes no trigger prefetch during the wait.
  assign lookup[LOOKUP_TRIGGER] = busy_kernel;
  assign lookup[LOOKUP_PREFETCH] = trigger_kernel;
  assign req_valid[PF_TRIGGER]     = !waiting_r && i_trigger_valid && !resident[LOOKUP_PREFETCH]
      && !queued[LOOKUP_PREFETCH];
  assign req_kernel[PF_TRIGGER] = trigger_kernel;

  // Fetch takes the block of the engine's packet in any cycle it chooses
  assign imem_grant = imem_valid && !i_fetch_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) grant_age_r <= '0;
    else grant_age_r <= {grant_age_r[IMEM_RD_LATENCY-2:0], imem_grant};
  end

  // ===========================================================================
  // Design
  // ===========================================================================

  mvd_ibuf u_ibuf (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_req_valid     (req_valid),
      .i_req_kernel    (req_kernel),
      .o_req_accept    (req_accept),
      .i_busy_valid    (busy_valid),
      .i_busy_suspended(busy_r == BUSY_SUSPEND),
      .i_busy_refill   (refill),
      .i_busy_kernel   (busy_kernel),
      .i_held_valid    (held_valid),
      .i_held_kernel   (held_lookup),
      .o_head_waits    (head_waits),
      .i_lookup        (lookup),
      .o_resident      (resident),
      .o_queued        (queued),
      .o_imem_valid    (imem_valid),
      .o_imem_pc       (imem_pc),
      .i_imem_grant    (imem_grant),
      .i_imem_rvalid   (grant_age_r[IMEM_RD_LATENCY-1]),
      .i_imem_rdata    ('0),
      .i_rd_en         (1'b0),
      .i_rd_pc         ('0),
      .o_rd_packet     (rd_packet),
      .o_rd_hit        (rd_hit)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================

  // Section 3.5: the waiting kernel is resident after at most BOUND free
  // cycles of its wait
  // The free cycles of the wait are counted in thermometer code, one bit per
  // cycle, which the solvers follow far more easily than a binary counter
  logic             kernel_waits;
  logic             done_r;
  logic             free;
  logic [BOUND-1:0] wait_r;

  // The wait ends for good when the kernel is resident, because the start_l
  // then issues and the resumed kernel runs on
  assign kernel_waits = waiting_r && !done_r
      && (choice_resume_r ? refill : !resident[LOOKUP_DISPATCH]);
  assign free = !(imem_valid && i_fetch_busy);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) done_r <= 1'b0;
    else if (waiting_r && !kernel_waits) done_r <= 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !kernel_waits) wait_r <= '0;
    else if (free) wait_r <= {wait_r[BOUND-2:0], 1'b1};
  end

  // The bound is checked to a depth, and the head of the queue without one,
  // by separate proofs of this harness
`ifdef COPY_WAIT
  a_wait_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !kernel_waits || !free || !wait_r[BOUND-1]);
`else
  // Section 3.3: a request at the head that neither reads nor is dropped
  // waits only on a running kernel that has its copy
  a_head_on_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !head_waits || (busy_r == BUSY_RUN || (busy_r == BUSY_REFILL && !refill)));
`endif

  // The waits that the bound covers are reached
  c_resume_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      choice_resume_r && kernel_waits && wait_r[7]);

  c_held_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      !choice_resume_r && kernel_waits && wait_r[7]);

endmodule
