// -----------------------------------------------------------------------------
// mvd_ibuf.sv
// I-Buff, prefetch engine and resident kernel table
// -----------------------------------------------------------------------------

module mvd_ibuf
  import mvd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Prefetch requests: dispatch, sequencer, trigger unit
    input  logic   i_req_valid [PF_SOURCES],
    input  kdesc_t i_req_kernel[PF_SOURCES],
    output logic   o_req_accept[PF_SOURCES],

    // Running or suspended kernel, which a trigger prefetch waits for
    input logic   i_busy_valid,
    input logic   i_busy_suspended,
    input logic   i_busy_refill,
    input kdesc_t i_busy_kernel,

    // Kernel of a held start_l that is not resident
    input  logic   i_held_valid,
    input  kdesc_t i_held_kernel,
    output logic   o_head_waits,

    // Residency lookups
    input  kdesc_t i_lookup  [IBUF_LOOKUPS],
    output logic   o_resident[IBUF_LOOKUPS],
    output logic   o_queued  [IBUF_LOOKUPS],

    // IMEM port of fetch
    output logic                o_imem_valid,
    output pc_t                 o_imem_pc,
    input  logic                i_imem_grant,
    input  logic                i_imem_rvalid,
    input  logic [PACKET_W-1:0] i_imem_rdata,

    // Sequencer read port, data in the next cycle
    input  logic                i_rd_en,
    input  pc_t                 i_rd_pc,
    output logic [PACKET_W-1:0] o_rd_packet,
    output logic                o_rd_hit
);

  // ===========================================================================
  // Types
  // ===========================================================================

  localparam int TAG_W = PC_W - IBUF_IDX_W;
  localparam int QUEUE_W = $clog2(PREFETCH_QUEUE + 1);
  localparam int GRANT_STAGES = IMEM_RD_LATENCY;
  localparam int QINDEX_W = $clog2(PREFETCH_QUEUE);

  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [QUEUE_W-1:0] qcount_t;

  typedef struct packed {
    kdesc_t kernel;
    logic   trigger;
  } request_t;

  typedef struct packed {
    logic   valid;
    logic   last;
    pc_t    pc;
    kdesc_t kernel;
  } grant_t;


  // ===========================================================================
  // Request queue
  // ===========================================================================

  request_t                     queue_r         [PREFETCH_QUEUE];
  request_t                     queue_nxt       [PREFETCH_QUEUE];
  qcount_t                      queue_count_r;
  qcount_t                      queue_count_nxt;
  logic                         head_started_r;
  pc_t                          head_pc_r;
  logic     [KERNEL_SIZE_W-1:0] head_left_r;

  pc_t                          head_pc;
  logic     [KERNEL_SIZE_W-1:0] head_left;
  logic                         head_valid;
  logic                         head_waits;
  logic                         head_drop;
  logic                         dequeue;
  logic                         last_grant;
  qcount_t                      room;
  qcount_t                      slot            [    PF_SOURCES];

  assign head_valid = queue_count_r != '0;
  assign head_pc = head_started_r ? head_pc_r : queue_r[0].kernel.start;
  assign head_left = head_started_r ? head_left_r : kernel_size(queue_r[0].kernel.count);

  // A trigger prefetch never overwrites the running or suspended kernel. It
  // waits at the head until that kernel has ended.
  assign head_waits = queue_r[0].trigger && i_busy_valid && kernel_overlap(
      queue_r[0].kernel, i_busy_kernel
  );

  // A kernel that needs a copy of its own would queue it behind a waiting
  // trigger prefetch, so a prefetch over such a kernel is dropped instead.
  // This covers the suspended kernel, a resumed kernel still waiting for its
  // copy, and the kernel of a held start_l.
  assign head_drop = head_valid && queue_r[0].trigger && !head_started_r
      && ((head_waits && (i_busy_suspended || i_busy_refill))
      || (i_held_valid && kernel_overlap(
      queue_r[0].kernel, i_held_kernel
  )));

  assign o_imem_valid = head_valid && !head_waits && !head_drop;
  assign o_head_waits = head_valid && head_waits && !head_drop;
  assign o_imem_pc = head_pc;
  assign last_grant = i_imem_grant && head_left == KERNEL_SIZE_W'(1);
  assign dequeue = last_grant || head_drop;

  // Accepted in source order while there is room. The room does not count a
  // dequeue in the same cycle, which keeps the grant out of this path.
  assign room = qcount_t'(PREFETCH_QUEUE) - queue_count_r;

  always_comb begin
    qcount_t taken;
    taken = '0;
    for (int k = 0; k < PF_SOURCES; k++) begin
      slot[k]         = taken;
      o_req_accept[k] = i_req_valid[k] && (taken < room);
      if (o_req_accept[k]) taken = taken + qcount_t'(1);
    end
  end

  always_comb begin
    qcount_t base;
    for (int e = 0; e < PREFETCH_QUEUE; e++) queue_nxt[e] = queue_r[e];
    if (dequeue) begin
      for (int e = 0; e < PREFETCH_QUEUE - 1; e++) queue_nxt[e] = queue_r[e+1];
      queue_nxt[PREFETCH_QUEUE-1] = '0;
    end
    base            = queue_count_r - qcount_t'(dequeue);
    queue_count_nxt = base;
    for (int k = 0; k < PF_SOURCES; k++) begin
      if (o_req_accept[k]) begin
        queue_nxt[QINDEX_W'(base+slot[k])] = '{kernel: i_req_kernel[k], trigger: k == PF_TRIGGER};
        queue_count_nxt                    = queue_count_nxt + qcount_t'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < PREFETCH_QUEUE; e++) queue_r[e] <= '0;
      queue_count_r  <= '0;
      head_started_r <= 1'b0;
      head_pc_r      <= '0;
      head_left_r    <= '0;
    end else begin
      queue_r       <= queue_nxt;
      queue_count_r <= queue_count_nxt;
      if (last_grant) begin
        head_started_r <= 1'b0;
      end else if (i_imem_grant) begin
        head_started_r <= 1'b1;
        head_pc_r      <= head_pc + PC_W'(1);
        head_left_r    <= head_left - KERNEL_SIZE_W'(1);
      end
    end
  end

  // ===========================================================================
  // Copy into the I-Buff
  // ===========================================================================

  grant_t grant_r      [GRANT_STAGES];
  grant_t grant_nxt;
  grant_t landing;
  logic   entry_valid_r[IBUF_PACKETS];
  tag_t   entry_tag_r  [IBUF_PACKETS];

  always_comb begin
    grant_nxt        = '0;
    grant_nxt.valid  = i_imem_grant;
    grant_nxt.last   = last_grant;
    grant_nxt.pc     = head_pc;
    grant_nxt.kernel = queue_r[0].kernel;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < GRANT_STAGES; s++) grant_r[s] <= '0;
    end else begin
      grant_r[0] <= grant_nxt;
      for (int s = 1; s < GRANT_STAGES; s++) grant_r[s] <= grant_r[s-1];
    end
  end

  assign landing = grant_r[GRANT_STAGES-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < IBUF_PACKETS; e++) begin
        entry_valid_r[e] <= 1'b0;
        entry_tag_r[e]   <= '0;
      end
    end else if (landing.valid) begin
      entry_valid_r[landing.pc[IBUF_IDX_W-1:0]] <= 1'b1;
      entry_tag_r[landing.pc[IBUF_IDX_W-1:0]]   <= landing.pc[PC_W-1:IBUF_IDX_W];
    end
  end

  mvd_ram_1r1w #(
      .DEPTH(IBUF_PACKETS),
      .WIDTH(PACKET_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (landing.valid),
      .i_waddr(landing.pc[IBUF_IDX_W-1:0]),
      .i_wdata(i_imem_rdata),
      .i_re   (i_rd_en),
      .i_raddr(i_rd_pc[IBUF_IDX_W-1:0]),
      .o_rdata(o_rd_packet)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_rd_hit <= 1'b0;
    else if (i_rd_en) begin
      o_rd_hit <= entry_valid_r[i_rd_pc[IBUF_IDX_W-1:0]] && entry_tag_r[i_rd_pc[IBUF_IDX_W-1:0]] == i_rd_pc[PC_W-1:IBUF_IDX_W];
    end
  end

  // ===========================================================================
  // Resident table
  // ===========================================================================

  // Entries are kept oldest first and packed. An accepted request removes
  // every entry that it will overwrite, and a completed copy enters the table
  // unless a queued, in-flight or newly accepted request will overwrite it.
  logic   table_valid_r   [RESIDENT_SLOTS];
  kdesc_t table_kernel_r  [RESIDENT_SLOTS];
  logic   table_valid_nxt [RESIDENT_SLOTS];
  kdesc_t table_kernel_nxt[RESIDENT_SLOTS];
  logic   completes;

  always_comb begin
    completes = landing.valid && landing.last;
    for (int e = 0; e < PREFETCH_QUEUE; e++) begin
      if (qcount_t'(e) < queue_count_r && kernel_overlap(queue_r[e].kernel, landing.kernel)) begin
        completes = 1'b0;
      end
    end
    for (int k = 0; k < PF_SOURCES; k++) begin
      if (o_req_accept[k] && kernel_overlap(i_req_kernel[k], landing.kernel)) completes = 1'b0;
    end

    // A later request already out of the queue still has packets to land
    for (int s = 0; s < GRANT_STAGES - 1; s++) begin
      if (grant_r[s].valid && kernel_overlap(grant_r[s].kernel, landing.kernel)) completes = 1'b0;
    end
  end

  always_comb begin
    logic   keep         [RESIDENT_SLOTS];
    logic   packed_valid [RESIDENT_SLOTS];
    kdesc_t packed_kernel[RESIDENT_SLOTS];
    int     kept;

    for (int e = 0; e < RESIDENT_SLOTS; e++) begin
      keep[e] = table_valid_r[e];
      for (int k = 0; k < PF_SOURCES; k++) begin
        if (o_req_accept[k] && kernel_overlap(i_req_kernel[k], table_kernel_r[e])) keep[e] = 1'b0;
      end
      packed_valid[e]  = 1'b0;
      packed_kernel[e] = '0;
    end

    kept = 0;
    for (int e = 0; e < RESIDENT_SLOTS; e++) begin
      if (keep[e]) begin
        packed_valid[kept]  = 1'b1;
        packed_kernel[kept] = table_kernel_r[e];
        kept++;
      end
    end

    // With four entries kept, the oldest leaves
    if (completes) begin
      if (kept == RESIDENT_SLOTS) begin
        for (int e = 0; e < RESIDENT_SLOTS - 1; e++) packed_kernel[e] = packed_kernel[e+1];
        packed_kernel[RESIDENT_SLOTS-1] = landing.kernel;
      end else begin
        packed_valid[kept]  = 1'b1;
        packed_kernel[kept] = landing.kernel;
      end
    end

    for (int e = 0; e < RESIDENT_SLOTS; e++) begin
      table_valid_nxt[e]  = packed_valid[e];
      table_kernel_nxt[e] = packed_kernel[e];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < RESIDENT_SLOTS; e++) begin
        table_valid_r[e]  <= 1'b0;
        table_kernel_r[e] <= '0;
      end
    end else begin
      table_valid_r  <= table_valid_nxt;
      table_kernel_r <= table_kernel_nxt;
    end
  end

  // ===========================================================================
  // Lookups
  // ===========================================================================

  always_comb begin
    for (int l = 0; l < IBUF_LOOKUPS; l++) begin
      o_resident[l] = 1'b0;
      o_queued[l]   = 1'b0;
      for (int e = 0; e < RESIDENT_SLOTS; e++) begin
        if (table_valid_r[e] && table_kernel_r[e] == i_lookup[l]) o_resident[l] = 1'b1;
      end
      for (int e = 0; e < PREFETCH_QUEUE; e++) begin
        if (qcount_t'(e) < queue_count_r && queue_r[e].kernel == i_lookup[l]) o_queued[l] = 1'b1;
      end

      // The last packet of a request is still on its way for two cycles
      for (int s = 0; s < GRANT_STAGES; s++) begin
        if (grant_r[s].valid && grant_r[s].last && grant_r[s].kernel == i_lookup[l]) begin
          o_queued[l] = 1'b1;
        end
      end
    end
  end

  // Resident kernel against packets being read or landing
  logic   flight_valid       [GRANT_STAGES+1];
  kdesc_t flight_packet      [GRANT_STAGES+1];
  logic   resident_in_flight;

  always_comb begin
    flight_valid[0]  = i_imem_grant;
    flight_packet[0] = '{start: head_pc, count: 7'd1};
    for (int s = 0; s < GRANT_STAGES; s++) begin
      flight_valid[s+1]  = grant_r[s].valid;
      flight_packet[s+1] = '{start: grant_r[s].pc, count: 7'd1};
    end

    resident_in_flight = 1'b0;
    for (int e = 0; e < RESIDENT_SLOTS; e++) begin
      for (int s = 0; s <= GRANT_STAGES; s++) begin
        if (table_valid_r[e] && flight_valid[s] && kernel_overlap(
                table_kernel_r[e], flight_packet[s]
            )) begin
          resident_in_flight = 1'b1;
        end
      end
    end
  end

  // Sequence and implication operators are outside the proof front end
`ifndef FORMAL

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_count_r <= qcount_t'(PREFETCH_QUEUE));

  a_grant_needs_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_imem_grant |-> o_imem_valid);

  a_data_with_landing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_imem_rvalid == landing.valid);

  a_table_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!table_valid_r[1] || table_valid_r[0]) && (!table_valid_r[2] || table_valid_r[1])
      && (!table_valid_r[3] || table_valid_r[2]));

  a_head_left_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid |-> head_left != '0);

  a_resident_not_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !resident_in_flight);

  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {
        i_imem_grant,
        i_imem_rvalid,
        i_rd_en,
        i_busy_valid,
        i_busy_suspended,
        i_busy_refill,
        i_held_valid
      }
  ));

`endif

endmodule
