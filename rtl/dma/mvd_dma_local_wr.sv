// -----------------------------------------------------------------------------
// mvd_dma_local_wr.sv
// DMA local writer: buffer beats into VMEM and DMEM lines
// -----------------------------------------------------------------------------

module mvd_dma_local_wr
  import mvd_pkg::*;
  import mvd_dma_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // Filled slots bound for a local memory, per buffer
    input  logic      [                1:0] i_head_valid,
    input  logic      [                3:0] i_head_slot    [2],
    input  dma_slot_t                       i_head_info    [2],
    input  logic      [                1:0] i_head_err,
    output logic      [                1:0] o_pop,
    input  logic      [   DMA_CHANNELS-1:0] i_discard,
    // Buffer reads
    output logic      [                1:0] o_rd_req,
    output logic      [                3:0] o_rd_slot,
    output logic      [                2:0] o_rd_row,
    output logic      [                1:0] o_rd_banks,
    input  logic      [                1:0] i_rd_grant,
    input  logic      [ AXI_M_DATA_W*2-1:0] i_rdata        [2],
    output logic      [                1:0] o_release,
    output logic      [                3:0] o_release_slot,
    // Line writes to the port arbiters
    output logic                            o_req_valid,
    output logic      [                1:0] o_req_ep,
    output logic      [    VMEM_ADDR_W-7:0] o_req_vmem_line,
    output logic      [DMEM_LINE_IDX_W-1:0] o_req_dmem_line,
    output logic      [              511:0] o_req_wdata,
    output logic      [               63:0] o_req_wbe,
    input  logic                            i_grant,
    // Channel events
    output dma_done_t                       o_done,
    output dma_done_t                       o_done_discard
);

  localparam int QUEUE_DEPTH = 3;
  localparam int PIPE_W = $clog2(QUEUE_DEPTH + 1);

  typedef struct packed {
    logic [1:0]             ep;
    logic [VMEM_ADDR_W-1:0] addr;
    logic [511:0]           wdata;
    logic [63:0]            wbe;
    logic                   last;
    logic [DMA_CH_W-1:0]    ch;
  } write_t;

  // Burst being read out
  logic                         active_r;
  logic                         source_r;
  logic      [             3:0] slot_r;
  logic      [             1:0] ep_r;
  logic      [ VMEM_ADDR_W-1:0] addr_r;
  logic      [     BEATS_W-1:0] left_r;
  logic      [       POS_W-1:0] position_r;
  logic      [    DMA_CH_W-1:0] ch_r;
  logic                         two;
  logic                         read_last;
  logic                         read_grant;
  logic                         free;

  // Next burst
  logic                         pick;
  logic                         pick_prio_r;
  logic                         take;
  logic                         take_discard;
  dma_slot_t                    pick_info;

  // Read return and write queue
  logic                         read_valid_r;
  logic                         read_source_r;
  logic                         read_two_r;
  logic                         read_bank_r;
  logic                         read_last_r;
  logic      [             1:0] read_ep_r;
  logic      [ VMEM_ADDR_W-1:0] read_addr_r;
  logic      [    DMA_CH_W-1:0] read_ch_r;
  logic      [      PIPE_W-1:0] pipe_count_r;
  write_t                       write_in;
  write_t                       write_head;
  logic                         queue_ready;
  logic                         queue_valid;
  logic      [AXI_M_DATA_W-1:0] beat;

  // ===========================================================================
  // Burst selection
  // ===========================================================================

  // Contested starts alternate between the buffers. A discarded burst is
  // taken only between bursts, so that one slot is released per cycle.
  always_comb begin
    pick      = i_head_valid[1] && (!i_head_valid[0] || pick_prio_r);
    pick_info = i_head_info[pick];
  end

  assign two = ep_r == DMA_EP_VMEM && !addr_r[5] && !position_r[0] && left_r >= BEATS_W'(2);
  assign read_last = two ? (left_r == BEATS_W'(2)) : (left_r == BEATS_W'(1));
  assign read_grant = active_r && i_rd_grant[source_r];
  assign free = !active_r || (read_grant && read_last);
  assign take_discard = i_head_err[pick] || i_discard[pick_info.ch];
  assign take = i_head_valid != '0 && (take_discard ? !active_r : free);

  always_comb begin
    o_pop       = '0;
    o_pop[pick] = take;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r    <= 1'b0;
      pick_prio_r <= 1'b0;
    end else begin
      if (take && !take_discard) active_r <= 1'b1;
      else if (read_grant && read_last) active_r <= 1'b0;
      if (take && i_head_valid == 2'b11) pick_prio_r <= !pick_prio_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && !take_discard) begin
      source_r   <= pick;
      slot_r     <= i_head_slot[pick];
      ep_r       <= pick_info.dst_ep;
      addr_r     <= pick_info.dst_addr[VMEM_ADDR_W-1:0];
      left_r     <= pick_info.beats;
      position_r <= POS_W'(pick_info.par);
      ch_r       <= pick_info.ch;
    end else if (read_grant) begin
      addr_r     <= addr_r + (two ? VMEM_ADDR_W'(64) : VMEM_ADDR_W'(32));
      left_r     <= left_r - (two ? BEATS_W'(2) : BEATS_W'(1));
      position_r <= position_r + (two ? POS_W'(2) : POS_W'(1));
    end
  end

  // ===========================================================================
  // Buffer reads
  // ===========================================================================

  always_comb begin
    o_rd_req           = '0;
    o_rd_req[source_r] = active_r && (pipe_count_r < PIPE_W'(QUEUE_DEPTH));
    o_rd_slot          = slot_r;
    o_rd_row           = position_r[3:1];
    o_rd_banks         = two ? 2'b11 : (position_r[0] ? 2'b10 : 2'b01);
  end

  always_comb begin
    o_release           = '0;
    o_release[source_r] = read_grant && read_last;
    o_release_slot      = slot_r;
    if (take && take_discard) begin
      o_release[pick] = 1'b1;
      o_release_slot  = i_head_slot[pick];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) read_valid_r <= 1'b0;
    else read_valid_r <= read_grant;
  end

  always_ff @(posedge i_clk) begin
    if (read_grant) begin
      read_source_r <= source_r;
      read_two_r    <= two;
      read_bank_r   <= position_r[0];
      read_last_r   <= read_last;
      read_ep_r     <= ep_r;
      read_addr_r   <= addr_r;
      read_ch_r     <= ch_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pipe_count_r <= '0;
    else pipe_count_r <= pipe_count_r + PIPE_W'(read_grant) - PIPE_W'(o_req_valid && i_grant);
  end

  // ===========================================================================
  // Line assembly
  // ===========================================================================

  // A single beat goes to the half of the line that its address names
  assign beat = i_rdata[read_source_r][read_bank_r*AXI_M_DATA_W+:AXI_M_DATA_W];

  always_comb begin
    write_in      = '0;
    write_in.ep   = read_ep_r;
    write_in.addr = read_addr_r;
    write_in.last = read_last_r;
    write_in.ch   = read_ch_r;
    if (read_two_r) begin
      write_in.wdata = i_rdata[read_source_r];
      write_in.wbe   = '1;
    end else begin
      write_in.wdata = {beat, beat};
      if (read_ep_r == DMA_EP_DMEM || !read_addr_r[5]) write_in.wbe[31:0] = '1;
      else write_in.wbe[63:32] = '1;
    end
  end

  mvd_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(write_t))
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(read_valid_r),
      .o_ready(queue_ready),
      .i_data (write_in),
      .o_valid(queue_valid),
      .i_ready(i_grant),
      .o_data (write_head)
  );

  assign o_req_valid     = queue_valid;
  assign o_req_ep        = write_head.ep;
  assign o_req_vmem_line = write_head.addr[VMEM_ADDR_W-1:6];
  assign o_req_dmem_line = write_head.addr[DMEM_ADDR_W-1:5];
  assign o_req_wdata     = write_head.wdata;
  assign o_req_wbe       = write_head.wbe;

  // ===========================================================================
  // Channel events
  // ===========================================================================

  always_comb begin
    o_done               = '0;
    o_done.valid         = o_req_valid && i_grant && write_head.last;
    o_done.ch            = write_head.ch;
    o_done_discard       = '0;
    o_done_discard.valid = take && take_discard;
    o_done_discard.ch    = pick_info.ch;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_queue_never_full :
  assert property (read_valid_r |-> queue_ready);

  a_grant_needs_request :
  assert property (i_grant |-> o_req_valid);

  a_request_held :
  assert property (o_req_valid && !i_grant |=> o_req_valid && $stable(write_head));

endmodule
