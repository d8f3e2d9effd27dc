// -----------------------------------------------------------------------------
// mvd_dma_buf.sv
// DMA burst buffer: slots, two RAM banks, sink queues
// -----------------------------------------------------------------------------

module mvd_dma_buf
  import mvd_pkg::*;
  import mvd_dma_pkg::*;
#(
    parameter int SLOT_COUNT = 16
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // Allocation
    output logic                           o_free,
    output logic      [               3:0] o_free_slot,
    input  logic                           i_alloc,
    input  dma_slot_t                      i_alloc_info,
    // Fill
    input  logic      [               1:0] i_we,
    // Slot numbers are 4 bits wide for both buffer sizes
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [               3:0] i_wslot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [               2:0] i_wrow,
    input  logic      [AXI_M_DATA_W*2-1:0] i_wdata,
    input  logic                           i_err_mark,
    input  logic      [               3:0] i_err_slot,
    input  logic                           i_fill,
    input  logic      [               3:0] i_fill_slot,
    // Sinks, SINK_AXI and SINK_LOCAL
    output logic      [               1:0] o_head_valid,
    output logic      [               3:0] o_head_slot   [2],
    output dma_slot_t                      o_head_info   [2],
    output logic      [               1:0] o_head_err,
    input  logic      [               1:0] i_pop,
    input  logic      [               1:0] i_rd_req,
    input  logic      [               3:0] i_rd_slot     [2],
    input  logic      [               2:0] i_rd_row      [2],
    input  logic      [               1:0] i_rd_banks    [2],
    output logic      [               1:0] o_rd_grant,
    output logic      [AXI_M_DATA_W*2-1:0] o_rdata,
    input  logic      [               1:0] i_release,
    input  logic      [               3:0] i_release_slot[2],
    // Every slot free, for the idle check
    output logic                           o_empty
);

  localparam int SLOT_IDX_W = $clog2(SLOT_COUNT);
  localparam int DEPTH = SLOT_COUNT * SLOT_ROWS;
  localparam int ADDR_W = $clog2(DEPTH);

  logic      [SLOT_COUNT-1:0] used_r;
  logic      [SLOT_COUNT-1:0] used_nxt;
  logic                       free_r;
  logic                       free_nxt;
  logic                       free_kept;
  logic                       free_taken;
  logic      [           3:0] free_slot_kept;
  logic      [           3:0] free_slot_taken;
  logic      [           3:0] free_slot_r;
  logic      [           3:0] free_slot_nxt;
  logic      [SLOT_COUNT-1:0] err_r;
  logic      [           1:0] release_r;
  logic      [           3:0] release_slot_r  [         2];
  dma_slot_t                  info_r          [SLOT_COUNT];
  logic                       prio_r;
  logic      [           1:0] queue_push;
  logic      [           1:0] queue_ready;
  logic      [           3:0] queue_head      [         2];
  logic                       read_sink;
  logic      [           1:0] read_banks;
  logic      [    ADDR_W-1:0] read_addr;

  // ===========================================================================
  // Allocation
  // ===========================================================================

  // The lowest free slot is found from the next state and registered, so
  // that the scheduler sees it at the start of the cycle. Both outcomes of
  // an allocation are searched ahead of the allocation itself, which comes
  // late in the cycle. Releases come late too, from the sinks' choice of
  // their next burst, so they are registered and free their slot one cycle
  // later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) release_r <= '0;
    else release_r <= i_release;
  end

  always_ff @(posedge i_clk) begin
    release_slot_r <= i_release_slot;
  end

  always_comb begin
    logic [SLOT_COUNT-1:0] kept;
    logic [SLOT_COUNT-1:0] taken;
    kept = used_r;
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      for (int sink = 0; sink < 2; sink++) begin
        if (release_r[sink] && release_slot_r[sink] == 4'(slot)) kept[slot] = 1'b0;
      end
    end
    taken                              = kept;
    taken[free_slot_r[SLOT_IDX_W-1:0]] = 1'b1;

    free_kept                          = 1'b0;
    free_slot_kept                     = '0;
    free_taken                         = 1'b0;
    free_slot_taken                    = '0;
    for (int slot = SLOT_COUNT - 1; slot >= 0; slot--) begin
      if (!kept[slot]) begin
        free_kept      = 1'b1;
        free_slot_kept = 4'(slot);
      end
      if (!taken[slot]) begin
        free_taken      = 1'b1;
        free_slot_taken = 4'(slot);
      end
    end

    used_nxt      = i_alloc ? taken : kept;
    free_nxt      = i_alloc ? free_taken : free_kept;
    free_slot_nxt = i_alloc ? free_slot_taken : free_slot_kept;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r      <= '0;
      err_r       <= '0;
      free_r      <= 1'b1;
      free_slot_r <= '0;
    end else begin
      used_r      <= used_nxt;
      free_r      <= free_nxt;
      free_slot_r <= free_slot_nxt;
      for (int slot = 0; slot < SLOT_COUNT; slot++) begin
        if (i_alloc && free_slot_r == 4'(slot)) err_r[slot] <= 1'b0;
        else if (i_err_mark && i_err_slot == 4'(slot)) err_r[slot] <= 1'b1;
      end
    end
  end

  assign o_free      = free_r;
  assign o_free_slot = free_slot_r;
  assign o_empty     = used_r == '0;

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      if (i_alloc && free_slot_r == 4'(slot)) info_r[slot] <= i_alloc_info;
    end
  end

  // ===========================================================================
  // Sink queues
  // ===========================================================================

  // A filled slot waits in the queue of its destination. Each queue holds
  // every slot, so a push is never refused.
  assign queue_push[SINK_AXI] = i_fill && info_r[i_fill_slot[SLOT_IDX_W-1:0]].dst_ep == DMA_EP_AXI;
  assign queue_push[SINK_LOCAL] = i_fill && info_r[i_fill_slot[SLOT_IDX_W-1:0]].dst_ep != DMA_EP_AXI;

  for (genvar sink = 0; sink < 2; sink++) begin : g_queue
    mvd_fifo #(
        .DEPTH(SLOT_COUNT),
        .WIDTH(4)
    ) u_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(queue_push[sink]),
        .o_ready(queue_ready[sink]),
        .i_data (i_fill_slot),
        .o_valid(o_head_valid[sink]),
        .i_ready(i_pop[sink]),
        .o_data (queue_head[sink])
    );

    assign o_head_slot[sink] = queue_head[sink];
    assign o_head_info[sink] = info_r[queue_head[sink][SLOT_IDX_W-1:0]];
    assign o_head_err[sink]  = err_r[queue_head[sink][SLOT_IDX_W-1:0]];
  end

  // ===========================================================================
  // Banks
  // ===========================================================================

  // Two sinks share the read port, and contested cycles alternate
  always_comb begin
    o_rd_grant[SINK_AXI]   = i_rd_req[SINK_AXI] && (!i_rd_req[SINK_LOCAL] || !prio_r);
    o_rd_grant[SINK_LOCAL] = i_rd_req[SINK_LOCAL] && (!i_rd_req[SINK_AXI] || prio_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) prio_r <= 1'b0;
    else if (i_rd_req == 2'b11) prio_r <= !prio_r;
  end

  assign read_sink  = o_rd_grant[SINK_LOCAL];
  assign read_banks = (o_rd_grant != '0) ? i_rd_banks[read_sink] : 2'b00;
  assign read_addr  = {i_rd_slot[read_sink][SLOT_IDX_W-1:0], i_rd_row[read_sink]};

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    mvd_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(AXI_M_DATA_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (i_we[bank]),
        .i_waddr({i_wslot[SLOT_IDX_W-1:0], i_wrow}),
        .i_wdata(i_wdata[bank*AXI_M_DATA_W+:AXI_M_DATA_W]),
        .i_re   (read_banks[bank]),
        .i_raddr(read_addr),
        .o_rdata(o_rdata[bank*AXI_M_DATA_W+:AXI_M_DATA_W])
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_alloc_needs_free :
  assert property (i_alloc |-> o_free);

  a_write_to_used_slot :
  assert property (i_we != '0 |-> used_r[i_wslot[SLOT_IDX_W-1:0]]);

  a_fill_of_used_slot :
  assert property (i_fill |-> used_r[i_fill_slot[SLOT_IDX_W-1:0]]);

  a_queue_never_full :
  assert property ((queue_push & ~queue_ready) == '0);

  a_free_slot_unused :
  assert property (o_free |-> !used_r[free_slot_r[SLOT_IDX_W-1:0]]);

  a_release_of_used_slot :
  assert property (i_release[0] |-> used_r[i_release_slot[0][SLOT_IDX_W-1:0]]);

  a_release_of_used_slot_local :
  assert property (i_release[1] |-> used_r[i_release_slot[1][SLOT_IDX_W-1:0]]);

  a_registered_release_of_used_slot :
  assert property (release_r[0] |-> used_r[release_slot_r[0][SLOT_IDX_W-1:0]]);

  a_registered_release_of_used_slot_local :
  assert property (release_r[1] |-> used_r[release_slot_r[1][SLOT_IDX_W-1:0]]);

  a_no_double_release :
  assert property (i_release == 2'b11 |-> i_release_slot[0] != i_release_slot[1]);

  // A read never meets the write of the same row on one edge
  a_no_read_write_clash :
  assert property (i_we[0] && read_banks[0] |-> {i_wslot[SLOT_IDX_W-1:0], i_wrow} != read_addr);

endmodule
