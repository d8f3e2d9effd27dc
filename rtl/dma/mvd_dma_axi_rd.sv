// -----------------------------------------------------------------------------
// mvd_dma_axi_rd.sv
// DMA AXI read engine: AR issue and R into the buffer
// -----------------------------------------------------------------------------

module mvd_dma_axi_rd
  import mvd_pkg::*;
  import mvd_dma_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // Bursts from the scheduler
    input  logic                               i_push,
    input  dma_axi_addr_t                      i_push_addr,
    input  logic          [               3:0] i_push_slot,
    input  logic                               i_push_par,
    output logic                               o_space,
    // AXI read address and data
    output logic          [    AXI_M_ID_W-1:0] o_m_arid,
    output logic          [    AXI_ADDR_W-1:0] o_m_araddr,
    output logic          [               7:0] o_m_arlen,
    output logic          [               2:0] o_m_arsize,
    output logic          [               1:0] o_m_arburst,
    output logic                               o_m_arvalid,
    input  logic                               i_m_arready,
    input  logic          [    AXI_M_ID_W-1:0] i_m_rid,
    input  logic          [  AXI_M_DATA_W-1:0] i_m_rdata,
    input  logic          [               1:0] i_m_rresp,
    input  logic                               i_m_rlast,
    input  logic                               i_m_rvalid,
    output logic                               o_m_rready,
    // Buffer fill
    output logic          [               1:0] o_we,
    output logic          [               3:0] o_wslot,
    output logic          [               2:0] o_wrow,
    output logic          [AXI_M_DATA_W*2-1:0] o_wdata,
    output logic                               o_err_mark,
    output logic                               o_fill,
    output logic          [               3:0] o_slot,
    // Channel events
    output dma_err_t                           o_err,
    output logic                               o_credit_release
);

  localparam int ORDER_W = BEATS_W + 1 + 4;

  // Address queue and AR register
  logic                             queue_valid;
  dma_axi_addr_t                    queue_addr;
  logic                             ar_load;
  logic          [  AXI_M_ID_W-1:0] arid_r;
  logic          [  AXI_ADDR_W-1:0] araddr_r;
  logic          [             7:0] arlen_r;
  logic                             arvalid_r;

  // R register stage
  logic                             rready_r;
  logic                             r_valid_r;
  logic          [    DMA_CH_W-1:0] r_id_r;
  logic          [AXI_M_DATA_W-1:0] r_data_r;
  logic          [             1:0] r_resp_r;
  logic                             r_last_r;

  // Slot order per ID
  logic          [DMA_CHANNELS-1:0] order_push;
  logic          [DMA_CHANNELS-1:0] order_ready;
  logic          [DMA_CHANNELS-1:0] order_valid;
  logic          [DMA_CHANNELS-1:0] order_pop;
  logic          [     ORDER_W-1:0] order_head  [DMA_CHANNELS];
  logic          [     BEATS_W-1:0] beat_r      [DMA_CHANNELS];

  logic          [     BEATS_W-1:0] head_beats;
  logic                             head_par;
  logic          [             3:0] head_slot;
  logic          [     BEATS_W-1:0] beat;
  logic          [       POS_W-1:0] position;

  // ===========================================================================
  // AR channel
  // ===========================================================================

  mvd_fifo #(
      .DEPTH(2),
      .WIDTH($bits(dma_axi_addr_t))
  ) u_ar_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_push),
      .o_ready(o_space),
      .i_data (i_push_addr),
      .o_valid(queue_valid),
      .i_ready(ar_load),
      .o_data (queue_addr)
  );

  assign ar_load = queue_valid && (!arvalid_r || i_m_arready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) arvalid_r <= 1'b0;
    else if (ar_load) arvalid_r <= 1'b1;
    else if (i_m_arready) arvalid_r <= 1'b0;
  end

  // The payload is reset too, so that no port is unknown after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arid_r   <= '0;
      araddr_r <= '0;
      arlen_r  <= '0;
    end else if (ar_load) begin
      arid_r   <= AXI_M_ID_W'(queue_addr.ch);
      araddr_r <= queue_addr.addr;
      arlen_r  <= 8'(queue_addr.beats - 1'b1);
    end
  end

  assign o_m_arid    = arid_r;
  assign o_m_araddr  = araddr_r;
  assign o_m_arlen   = arlen_r;
  assign o_m_arsize  = 3'd5;
  assign o_m_arburst = 2'b01;
  assign o_m_arvalid = arvalid_r && i_rst_n;

  // ===========================================================================
  // R channel
  // ===========================================================================

  // Every read burst has its buffer slot before it is issued, so RREADY
  // stays high from the first cycle after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rready_r  <= 1'b0;
      r_valid_r <= 1'b0;
    end else begin
      rready_r  <= 1'b1;
      r_valid_r <= i_m_rvalid && rready_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_m_rvalid && rready_r) begin
      r_id_r   <= DMA_CH_W'(i_m_rid);
      r_data_r <= i_m_rdata;
      r_resp_r <= i_m_rresp;
      r_last_r <= i_m_rlast;
    end
  end

  assign o_m_rready = rready_r && i_rst_n;

  // ===========================================================================
  // Slot order
  // ===========================================================================

  // Bursts of one ID return in issue order, so each ID keeps a queue of its
  // slots. Up to DMA_INFLIGHT_MAX bursts can wait in one queue.
  for (genvar ch = 0; ch < DMA_CHANNELS; ch++) begin : g_order
    assign order_push[ch] = i_push && o_space && i_push_addr.ch == DMA_CH_W'(ch);
    assign order_pop[ch]  = r_valid_r && r_last_r && r_id_r == DMA_CH_W'(ch);

    mvd_fifo #(
        .DEPTH(DMA_INFLIGHT_MAX),
        .WIDTH(ORDER_W)
    ) u_order (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(order_push[ch]),
        .o_ready(order_ready[ch]),
        .i_data ({i_push_addr.beats, i_push_par, i_push_slot}),
        .o_valid(order_valid[ch]),
        .i_ready(order_pop[ch]),
        .o_data (order_head[ch])
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) beat_r[ch] <= '0;
      else if (order_pop[ch]) beat_r[ch] <= '0;
      else if (r_valid_r && r_id_r == DMA_CH_W'(ch)) beat_r[ch] <= beat_r[ch] + 1'b1;
    end
  end

  assign {head_beats, head_par, head_slot} = order_head[r_id_r];
  assign beat                              = beat_r[r_id_r];
  assign position                          = POS_W'(beat) + POS_W'(head_par);

  // ===========================================================================
  // Buffer fill
  // ===========================================================================

  always_comb begin
    o_we              = '0;
    o_we[position[0]] = r_valid_r;
    o_wslot           = head_slot;
    o_wrow            = position[3:1];
    o_wdata           = {r_data_r, r_data_r};
    o_err_mark        = r_valid_r && r_resp_r[1];
    o_fill            = r_valid_r && r_last_r;
    o_slot            = head_slot;
    o_err             = '0;
    o_err.valid       = r_valid_r && r_resp_r[1];
    o_err.ch          = r_id_r;
    o_err.cause       = (r_resp_r == AXI_RESP_DECERR) ? DMA_CAUSE_DECERR : DMA_CAUSE_SLVERR;
    o_credit_release  = r_valid_r && r_last_r;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_arvalid_held :
  assert property (o_m_arvalid && !i_m_arready |=> o_m_arvalid && $stable(
      {o_m_arid, o_m_araddr, o_m_arlen}
  ));

  a_order_never_full :
  assert property ((order_push & ~order_ready) == '0);

  a_push_needs_space :
  assert property (i_push |-> o_space);

  a_r_has_burst :
  assert property (r_valid_r |-> order_valid[r_id_r]);

  a_r_id_in_range :
  assert property (i_m_rvalid && o_m_rready |-> 32'(i_m_rid) < DMA_CHANNELS);

  a_rlast_matches_length :
  assert property (r_valid_r |-> r_last_r == (beat == head_beats - 1'b1));

  a_page_kept :
  assert property (o_m_arvalid |-> 13'(o_m_araddr[11:0]) + 13'({o_m_arlen, 5'd0}) < 13'h1000);

endmodule
