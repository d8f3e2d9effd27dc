// -----------------------------------------------------------------------------
// mvd_dma_chan.sv
// DMA channel: descriptor check and 3-D burst generator
// -----------------------------------------------------------------------------

module mvd_dma_chan
  import mvd_pkg::*;
  import mvd_dma_pkg::*;
#(
    parameter int CHANNEL = 0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    // Control
    // The event enables belong to the registers
    /* verilator lint_off UNUSEDSIGNAL */
    input  dma_desc_t        i_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             i_start,
    input  logic             i_stop,
    output logic             o_busy,
    output logic             o_discard,
    // Bursts
    output logic             o_req,
    output dma_burst_t       o_burst,
    input  logic             i_grant,
    // Completions and errors of this channel this cycle
    input  logic       [2:0] i_complete,
    // Routed by channel already
    /* verilator lint_off UNUSEDSIGNAL */
    input  dma_err_t         i_err,
    /* verilator lint_on UNUSEDSIGNAL */
    // End of the transfer
    output logic             o_finish,
    output logic             o_finish_error,
    output logic       [2:0] o_finish_cause
);

  typedef enum logic [1:0] {
    IDLE,
    CHECK,
    RUN,
    DRAIN
  } state_e;

  localparam logic [7:0] PAGE_BEATS = 8'd128;

  state_e                   state_r;
  state_e                   state_nxt;
  logic   [ AXI_ADDR_W-1:0] src_frame_r;
  logic   [ AXI_ADDR_W-1:0] dst_frame_r;
  logic   [ AXI_ADDR_W-1:0] src_row_r;
  logic   [ AXI_ADDR_W-1:0] dst_row_r;
  logic   [ AXI_ADDR_W-1:0] src_cur_r;
  logic   [ AXI_ADDR_W-1:0] dst_cur_r;
  logic   [ROW_BEATS_W-1:0] row_left_r;
  logic   [DMA_COUNT_W-1:0] rows_left_r;
  logic   [DMA_COUNT_W-1:0] frames_left_r;
  logic   [ OUTSTAND_W-1:0] outstanding_r;
  logic                     error_r;
  logic   [            2:0] cause_r;
  logic                     stop_r;

  logic   [    BEATS_W-1:0] length_r;
  logic                     row_end_r;
  logic                     frame_end_r;
  logic                     last_burst_r;

  logic                     invalid;
  logic   [ROW_BEATS_W-1:0] acnt_beats;
  logic   [ROW_BEATS_W-1:0] length;
  logic                     row_end;
  logic                     frame_end;
  logic                     last_burst;
  logic                     advance;
  logic   [ROW_BEATS_W-1:0] row_left_nxt;
  logic   [DMA_COUNT_W-1:0] rows_left_nxt;
  logic   [DMA_COUNT_W-1:0] frames_left_nxt;
  logic   [            6:0] src_page_nxt;
  logic   [            6:0] dst_page_nxt;
  logic   [    BEATS_W-1:0] length_nxt;
  logic                     row_end_nxt;
  logic                     frame_end_nxt;
  logic   [ AXI_ADDR_W-1:0] src_step;
  logic   [ AXI_ADDR_W-1:0] dst_step;
  logic   [ AXI_ADDR_W-1:0] src_next_row;
  logic   [ AXI_ADDR_W-1:0] dst_next_row;
  logic   [ AXI_ADDR_W-1:0] src_next_frame;
  logic   [ AXI_ADDR_W-1:0] dst_next_frame;
  logic                     error_any;

  // ===========================================================================
  // Descriptor check
  // ===========================================================================

  assign acnt_beats = i_desc.acnt[DMA_COUNT_W-1:5];

  assign invalid = (i_desc.acnt[4:0] != '0) || (acnt_beats == '0) ||
      (i_desc.bcnt == '0) || (i_desc.ccnt == '0) ||
      (i_desc.src[4:0] != '0) || (i_desc.dst[4:0] != '0) ||
      (i_desc.src_bstride[4:0] != '0) || (i_desc.dst_bstride[4:0] != '0) ||
      (i_desc.src_cstride[4:0] != '0) || (i_desc.dst_cstride[4:0] != '0) ||
      (i_desc.src_ep == 2'd3) || (i_desc.dst_ep == 2'd3);

  // ===========================================================================
  // Burst length
  // ===========================================================================

  // The length of the next burst and its row and frame ends are found one
  // cycle ahead and registered, so that an address step starts from flops.
  // Only bits [11:5] of the next addresses matter for the 4 KiB limit, and
  // they come from 7-bit adds beside the full ones.
  assign advance = o_req && i_grant;

  always_comb begin
    row_left_nxt    = row_left_r;
    rows_left_nxt   = rows_left_r;
    frames_left_nxt = frames_left_r;
    src_page_nxt    = src_cur_r[11:5];
    dst_page_nxt    = dst_cur_r[11:5];
    if (state_r == CHECK) begin
      row_left_nxt    = acnt_beats;
      rows_left_nxt   = i_desc.bcnt;
      frames_left_nxt = i_desc.ccnt;
      src_page_nxt    = i_desc.src[11:5];
      dst_page_nxt    = i_desc.dst[11:5];
    end else if (advance) begin
      if (!row_end) begin
        row_left_nxt = row_left_r - length;
        src_page_nxt = src_cur_r[11:5] + 7'(length);
        dst_page_nxt = dst_cur_r[11:5] + 7'(length);
      end else if (!frame_end) begin
        row_left_nxt  = acnt_beats;
        rows_left_nxt = rows_left_r - 1'b1;
        src_page_nxt  = src_row_r[11:5] + i_desc.src_bstride[11:5];
        dst_page_nxt  = dst_row_r[11:5] + i_desc.dst_bstride[11:5];
      end else begin
        row_left_nxt    = acnt_beats;
        rows_left_nxt   = i_desc.bcnt;
        frames_left_nxt = frames_left_r - 1'b1;
        src_page_nxt    = src_frame_r[11:5] + i_desc.src_cstride[11:5];
        dst_page_nxt    = dst_frame_r[11:5] + i_desc.dst_cstride[11:5];
      end
    end
  end

  // Beats left before the next 4 KiB boundary of an AXI-side address
  always_comb begin
    logic [7:0] src_left;
    logic [7:0] dst_left;
    src_left   = PAGE_BEATS - {1'b0, src_page_nxt};
    dst_left   = PAGE_BEATS - {1'b0, dst_page_nxt};
    length_nxt = BEATS_W'(DMA_BURST_MAX);
    if (row_left_nxt < ROW_BEATS_W'(length_nxt)) length_nxt = BEATS_W'(row_left_nxt);
    if (i_desc.src_ep == DMA_EP_AXI && src_left < 8'(length_nxt)) length_nxt = BEATS_W'(src_left);
    if (i_desc.dst_ep == DMA_EP_AXI && dst_left < 8'(length_nxt)) length_nxt = BEATS_W'(dst_left);
    row_end_nxt = (row_left_nxt <= ROW_BEATS_W'(DMA_BURST_MAX)) &&
        (i_desc.src_ep != DMA_EP_AXI || row_left_nxt <= ROW_BEATS_W'(src_left)) &&
        (i_desc.dst_ep != DMA_EP_AXI || row_left_nxt <= ROW_BEATS_W'(dst_left));
  end

  assign frame_end_nxt = row_end_nxt && (rows_left_nxt == DMA_COUNT_W'(1));

  always_ff @(posedge i_clk) begin
    if (state_r == CHECK || advance) begin
      length_r     <= length_nxt;
      row_end_r    <= row_end_nxt;
      frame_end_r  <= frame_end_nxt;
      last_burst_r <= frame_end_nxt && (frames_left_nxt == DMA_COUNT_W'(1));
    end
  end

  assign length     = ROW_BEATS_W'(length_r);
  assign row_end    = row_end_r;
  assign frame_end  = frame_end_r;
  assign last_burst = last_burst_r;

  assign o_req      = (state_r == RUN) && !error_r && !stop_r;

  always_comb begin
    o_burst          = '0;
    o_burst.ch       = DMA_CH_W'(CHANNEL);
    o_burst.src_ep   = i_desc.src_ep;
    o_burst.dst_ep   = i_desc.dst_ep;
    o_burst.src_addr = src_cur_r;
    o_burst.dst_addr = dst_cur_r;
    o_burst.beats    = BEATS_W'(length);
  end

  // ===========================================================================
  // Address steps
  // ===========================================================================

  assign src_step       = src_cur_r + AXI_ADDR_W'({length, 5'd0});
  assign dst_step       = dst_cur_r + AXI_ADDR_W'({length, 5'd0});
  assign src_next_row   = src_row_r + i_desc.src_bstride;
  assign dst_next_row   = dst_row_r + i_desc.dst_bstride;
  assign src_next_frame = src_frame_r + i_desc.src_cstride;
  assign dst_next_frame = dst_frame_r + i_desc.dst_cstride;

  always_ff @(posedge i_clk) begin
    if (state_r == CHECK) begin
      src_frame_r <= i_desc.src;
      dst_frame_r <= i_desc.dst;
      src_row_r   <= i_desc.src;
      dst_row_r   <= i_desc.dst;
      src_cur_r   <= i_desc.src;
      dst_cur_r   <= i_desc.dst;
    end else if (advance) begin
      if (!row_end) begin
        src_cur_r <= src_step;
        dst_cur_r <= dst_step;
      end else if (!frame_end) begin
        src_row_r <= src_next_row;
        dst_row_r <= dst_next_row;
        src_cur_r <= src_next_row;
        dst_cur_r <= dst_next_row;
      end else begin
        src_frame_r <= src_next_frame;
        dst_frame_r <= dst_next_frame;
        src_row_r   <= src_next_frame;
        dst_row_r   <= dst_next_frame;
        src_cur_r   <= src_next_frame;
        dst_cur_r   <= dst_next_frame;
      end
    end
  end

  // The counts take the values that the length lookahead already formed
  always_ff @(posedge i_clk) begin
    if (state_r == CHECK || advance) begin
      row_left_r    <= row_left_nxt;
      rows_left_r   <= rows_left_nxt;
      frames_left_r <= frames_left_nxt;
    end
  end

  // ===========================================================================
  // State
  // ===========================================================================

  assign error_any = i_err.valid || stop_r || error_r;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      IDLE:    if (i_start) state_nxt = CHECK;
      CHECK: begin
        if (invalid) state_nxt = IDLE;
        else if (i_stop) state_nxt = DRAIN;
        else state_nxt = RUN;
      end
      RUN: begin
        if ((advance && last_burst) || i_err.valid || error_r || stop_r || i_stop) begin
          state_nxt = DRAIN;
        end
      end
      DRAIN: begin
        if (outstanding_r == OUTSTAND_W'(i_complete)) state_nxt = IDLE;
      end
      default: state_nxt = IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= IDLE;
      outstanding_r <= '0;
      error_r       <= 1'b0;
      cause_r       <= DMA_CAUSE_NONE;
      stop_r        <= 1'b0;
    end else begin
      state_r       <= state_nxt;
      outstanding_r <= outstanding_r + OUTSTAND_W'(advance) - OUTSTAND_W'(i_complete);
      if (state_r == IDLE) begin
        error_r <= 1'b0;
        cause_r <= DMA_CAUSE_NONE;
        stop_r  <= 1'b0;
      end else begin
        if (i_err.valid && !error_r) begin
          error_r <= 1'b1;
          cause_r <= i_err.cause;
        end
        if (i_stop) stop_r <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign o_busy    = (state_r != IDLE);
  assign o_discard = (state_r != IDLE) && error_any;

  always_comb begin
    o_finish       = 1'b0;
    o_finish_error = 1'b0;
    o_finish_cause = DMA_CAUSE_NONE;
    if (state_r == CHECK && invalid) begin
      o_finish       = 1'b1;
      o_finish_error = 1'b1;
      o_finish_cause = DMA_CAUSE_INVALID;
    end else if (state_r == DRAIN && state_nxt == IDLE) begin
      o_finish = 1'b1;
      if (error_r) begin
        o_finish_error = 1'b1;
        o_finish_cause = cause_r;
      end else if (i_err.valid) begin
        o_finish_error = 1'b1;
        o_finish_cause = i_err.cause;
      end else if (stop_r) begin
        o_finish_error = 1'b1;
        o_finish_cause = DMA_CAUSE_STOPPED;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_grant_needs_request :
  assert property (i_grant |-> o_req);

  a_no_completion_underflow :
  assert property (OUTSTAND_W'(i_complete) <= outstanding_r + OUTSTAND_W'(o_req && i_grant));

  a_row_end_consistent :
  assert property (o_req |-> row_end == (length == row_left_r));

  a_burst_length :
  assert property (o_req |-> length != '0 && length <= ROW_BEATS_W'(DMA_BURST_MAX));

  a_no_page_crossing :
  assert property (o_req && i_desc.src_ep == DMA_EP_AXI |->
                   17'(src_cur_r[11:0]) + 17'({length, 5'd0}) <= 17'h1000);

  a_no_page_crossing_dst :
  assert property (o_req && i_desc.dst_ep == DMA_EP_AXI |->
                   17'(dst_cur_r[11:0]) + 17'({length, 5'd0}) <= 17'h1000);

  a_outstanding_bound :
  assert property (outstanding_r < OUTSTAND_W'(RB_SLOTS + LB_SLOTS + DMA_INFLIGHT_MAX));

  a_no_error_when_idle :
  assert property (state_r == IDLE |-> !i_err.valid && i_complete == '0);

endmodule
