// -----------------------------------------------------------------------------
// mvd_dma_axi_wr.sv
// DMA AXI write engine: AW, W from the buffers, B
// -----------------------------------------------------------------------------

module mvd_dma_axi_wr
  import mvd_pkg::*;
  import mvd_dma_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // Filled slots bound for AXI, per buffer (0 AXI read, 1 local read)
    input  logic      [               1:0] i_head_valid,
    input  logic      [               3:0] i_head_slot     [2],
    input  dma_slot_t                      i_head_info     [2],
    input  logic      [               1:0] i_head_err,
    output logic      [               1:0] o_pop,
    input  logic      [  DMA_CHANNELS-1:0] i_discard,
    // Buffer reads
    output logic      [               1:0] o_rd_req,
    output logic      [               3:0] o_rd_slot,
    output logic      [               2:0] o_rd_row,
    output logic      [               1:0] o_rd_banks,
    input  logic      [               1:0] i_rd_grant,
    input  logic      [AXI_M_DATA_W*2-1:0] i_rdata         [2],
    output logic      [               1:0] o_release,
    output logic      [               3:0] o_release_slot,
    // AXI write address, data and response
    output logic      [    AXI_M_ID_W-1:0] o_m_awid,
    output logic      [    AXI_ADDR_W-1:0] o_m_awaddr,
    output logic      [               7:0] o_m_awlen,
    output logic      [               2:0] o_m_awsize,
    output logic      [               1:0] o_m_awburst,
    output logic                           o_m_awvalid,
    input  logic                           i_m_awready,
    output logic      [  AXI_M_DATA_W-1:0] o_m_wdata,
    output logic      [AXI_M_DATA_W/8-1:0] o_m_wstrb,
    output logic                           o_m_wlast,
    output logic                           o_m_wvalid,
    input  logic                           i_m_wready,
    input  logic      [    AXI_M_ID_W-1:0] i_m_bid,
    input  logic      [               1:0] i_m_bresp,
    input  logic                           i_m_bvalid,
    output logic                           o_m_bready,
    // Channel events
    output dma_done_t                      o_done_b,
    output dma_done_t                      o_done_discard,
    output dma_err_t                       o_err,
    output logic      [               1:0] o_credit_release
);

  localparam int SKID_DEPTH = 3;
  localparam int PIPE_LIMIT = SKID_DEPTH + 1;
  localparam int PIPE_W = $clog2(PIPE_LIMIT + 1);

  // Burst being read out
  logic                         active_r;
  logic                         source_r;
  logic      [             3:0] slot_r;
  logic      [     BEATS_W-1:0] beats_r;
  logic                         par_r;
  logic      [     BEATS_W-1:0] beat_r;
  logic      [       POS_W-1:0] position;
  logic                         read_grant;
  logic                         read_last;
  logic                         free;

  // Next burst
  logic                         pick;
  logic                         pick_prio_r;
  logic                         take;
  logic                         take_discard;
  // Every slot in these queues is bound for AXI
  /* verilator lint_off UNUSEDSIGNAL */
  dma_slot_t                    pick_info;
  /* verilator lint_on UNUSEDSIGNAL */

  // Data pipeline
  logic                         aw_free;
  logic                         awvalid_r;
  logic      [  AXI_M_ID_W-1:0] awid_r;
  logic      [  AXI_ADDR_W-1:0] awaddr_r;
  logic      [             7:0] awlen_r;
  logic                         read_valid_r;
  logic                         read_source_r;
  logic                         read_bank_r;
  logic                         read_last_r;
  logic      [      PIPE_W-1:0] pipe_count_r;
  logic                         skid_ready;
  logic                         skid_valid;
  logic      [  AXI_M_DATA_W:0] skid_data;
  logic                         w_load;
  logic                         wvalid_r;
  logic                         wlast_r;
  logic      [AXI_M_DATA_W-1:0] wdata_r;
  logic                         w_done;

  // B register stage
  logic                         bready_r;
  logic                         b_valid_r;
  logic      [    DMA_CH_W-1:0] b_id_r;
  logic      [             1:0] b_resp_r;

  // ===========================================================================
  // Burst selection
  // ===========================================================================

  // Between the two buffers, contested starts alternate. A discarded burst
  // is taken only between bursts, so that one slot is released per cycle.
  always_comb begin
    pick      = i_head_valid[1] && (!i_head_valid[0] || pick_prio_r);
    pick_info = i_head_info[pick];
  end

  assign position     = POS_W'(beat_r) + POS_W'(par_r);
  assign read_last    = (beat_r == beats_r - 1'b1);
  assign read_grant   = active_r && i_rd_grant[source_r];
  assign free         = !active_r || (read_grant && read_last);
  assign aw_free      = !awvalid_r || i_m_awready;
  assign take_discard = i_head_err[pick] || i_discard[pick_info.ch];
  assign take         = i_head_valid != '0 && (take_discard ? !active_r : free && aw_free);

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
      source_r <= pick;
      slot_r   <= i_head_slot[pick];
      beats_r  <= pick_info.beats;
      par_r    <= pick_info.par;
      beat_r   <= '0;
    end else if (read_grant) begin
      beat_r <= beat_r + 1'b1;
    end
  end

  // ===========================================================================
  // AW channel
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) awvalid_r <= 1'b0;
    else if (take && !take_discard) awvalid_r <= 1'b1;
    else if (i_m_awready) awvalid_r <= 1'b0;
  end

  // The payloads are reset too, so that no port is unknown after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awid_r   <= '0;
      awaddr_r <= '0;
      awlen_r  <= '0;
    end else if (take && !take_discard) begin
      awid_r   <= AXI_M_ID_W'(pick_info.ch);
      awaddr_r <= pick_info.dst_addr;
      awlen_r  <= 8'(pick_info.beats - 1'b1);
    end
  end

  assign o_m_awid    = awid_r;
  assign o_m_awaddr  = awaddr_r;
  assign o_m_awlen   = awlen_r;
  assign o_m_awsize  = 3'd5;
  assign o_m_awburst = 2'b01;
  assign o_m_awvalid = awvalid_r && i_rst_n;

  // ===========================================================================
  // Buffer reads
  // ===========================================================================

  // A beat is read only when the skid queue and the W register have room
  // for every read in flight
  always_comb begin
    o_rd_req           = '0;
    o_rd_req[source_r] = active_r && (pipe_count_r < PIPE_W'(PIPE_LIMIT));
    o_rd_slot          = slot_r;
    o_rd_row           = position[3:1];
    o_rd_banks         = position[0] ? 2'b10 : 2'b01;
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
      read_bank_r   <= position[0];
      read_last_r   <= read_last;
    end
  end

  assign w_done = wvalid_r && i_m_wready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pipe_count_r <= '0;
    else pipe_count_r <= pipe_count_r + PIPE_W'(read_grant) - PIPE_W'(w_done);
  end

  // ===========================================================================
  // W channel
  // ===========================================================================

  mvd_fifo #(
      .DEPTH(SKID_DEPTH),
      .WIDTH(AXI_M_DATA_W + 1)
  ) u_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(read_valid_r),
      .o_ready(skid_ready),
      .i_data ({read_last_r, i_rdata[read_source_r][read_bank_r*AXI_M_DATA_W+:AXI_M_DATA_W]}),
      .o_valid(skid_valid),
      .i_ready(w_load),
      .o_data (skid_data)
  );

  assign w_load = skid_valid && (!wvalid_r || i_m_wready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wvalid_r <= 1'b0;
    else if (w_load) wvalid_r <= 1'b1;
    else if (i_m_wready) wvalid_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) {wlast_r, wdata_r} <= '0;
    else if (w_load) {wlast_r, wdata_r} <= skid_data;
  end

  assign o_m_wdata  = wdata_r;
  assign o_m_wstrb  = '1;
  assign o_m_wlast  = wlast_r;
  assign o_m_wvalid = wvalid_r && i_rst_n;

  // ===========================================================================
  // B channel
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bready_r  <= 1'b0;
      b_valid_r <= 1'b0;
    end else begin
      bready_r  <= 1'b1;
      b_valid_r <= i_m_bvalid && bready_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_m_bvalid && bready_r) begin
      b_id_r   <= DMA_CH_W'(i_m_bid);
      b_resp_r <= i_m_bresp;
    end
  end

  assign o_m_bready = bready_r && i_rst_n;

  // ===========================================================================
  // Channel events
  // ===========================================================================

  always_comb begin
    o_done_b             = '0;
    o_done_b.valid       = b_valid_r;
    o_done_b.ch          = b_id_r;
    o_done_discard       = '0;
    o_done_discard.valid = take && take_discard;
    o_done_discard.ch    = pick_info.ch;
    o_err                = '0;
    o_err.valid          = b_valid_r && b_resp_r[1];
    o_err.ch             = b_id_r;
    o_err.cause          = (b_resp_r == AXI_RESP_DECERR) ? DMA_CAUSE_DECERR : DMA_CAUSE_SLVERR;
    o_credit_release     = {o_done_discard.valid, b_valid_r};
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_awvalid_held :
  assert property (o_m_awvalid && !i_m_awready |=> o_m_awvalid && $stable(
      {o_m_awid, o_m_awaddr, o_m_awlen}
  ));

  a_wvalid_held :
  assert property (o_m_wvalid && !i_m_wready |=> o_m_wvalid && $stable(
      {o_m_wdata, o_m_wstrb, o_m_wlast}
  ));

  a_skid_never_full :
  assert property (read_valid_r |-> skid_ready);

  a_b_id_in_range :
  assert property (i_m_bvalid && o_m_bready |-> 32'(i_m_bid) < DMA_CHANNELS);

  a_page_kept :
  assert property (o_m_awvalid |-> 13'(o_m_awaddr[11:0]) + 13'({o_m_awlen, 5'd0}) < 13'h1000);

endmodule
