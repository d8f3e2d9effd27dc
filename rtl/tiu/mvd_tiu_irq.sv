// -----------------------------------------------------------------------------
// mvd_tiu_irq.sv
// Interrupt pending, enable and priority logic
// -----------------------------------------------------------------------------

module mvd_tiu_irq
  import mvd_pkg::*;
  import mvd_tiu_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Lines and internal events
    input logic [IRQ_LINES-1:0] i_irq,
    input logic                 i_dma_done,
    input logic                 i_dma_error,
    input logic                 i_late,

    // Interrupt entry
    output logic                    o_irq_req,
    output logic [TRAP_CAUSE_W-1:0] o_irq_line,
    input  logic                    i_ack,
    input  logic [TRAP_CAUSE_W-1:0] i_ack_line,

    // Request to the SoC
    output logic o_irq,

    // Register writes and contents
    input  tiu_wr_t                 i_wr_core,
    input  tiu_wr_t                 i_wr_apb,
    output logic    [IRQ_LINES-1:0] o_pending,
    output logic    [IRQ_LINES-1:0] o_enable,
    output logic    [IRQ_LINES-1:0] o_out_enable,
    output logic    [IRQ_LINES-1:0] o_lines
);

  logic [IRQ_LINES-1:0] lines_r;
  logic [IRQ_LINES-1:0] pending_r;
  logic [IRQ_LINES-1:0] pending_nxt;
  logic [IRQ_LINES-1:0] enable_r;
  logic [IRQ_LINES-1:0] enable_nxt;
  logic [IRQ_LINES-1:0] out_enable_r;
  logic [IRQ_LINES-1:0] out_enable_nxt;
  logic                 irq_r;
  logic [IRQ_LINES-1:0] rising;
  logic [IRQ_LINES-1:0] events;
  logic [IRQ_LINES-1:0] set;
  logic [IRQ_LINES-1:0] clear;
  logic [IRQ_LINES-1:0] ready;

  // ===========================================================================
  // Edges and events
  // ===========================================================================

  // The lines are sampled through reset as well, so that a line that rises
  // in the first cycle after reset is seen as an edge and one that was high
  // all along is not.
  always_ff @(posedge i_clk) lines_r <= i_irq;

  assign rising = i_irq & ~lines_r;

  always_comb begin
    events                     = '0;
    events[IRQ_LINE_DMA_DONE]  = i_dma_done;
    events[IRQ_LINE_DMA_ERROR] = i_dma_error;
    events[IRQ_LINE_LATE_TRIG] = i_late;
  end

  // ===========================================================================
  // Register updates
  // ===========================================================================

  // The core's write and the bus write never name one word here. A new event
  // wins over a clear in the same cycle, so that it is never lost.
  always_comb begin
    set = rising | events | ones_written(i_wr_core, W_IRQ_SET) | ones_written(i_wr_apb, W_IRQ_SET);
    clear = ones_written(i_wr_core, W_IRQ_PENDING) | ones_written(i_wr_apb, W_IRQ_PENDING);
    if (i_ack) clear[i_ack_line] = 1'b1;
    pending_nxt = (pending_r & ~clear) | set;

    enable_nxt  = enable_r;
    if (write_hit(i_wr_apb, W_IRQ_ENABLE)) enable_nxt = merge(enable_r, i_wr_apb);
    if (write_hit(i_wr_core, W_IRQ_ENABLE)) enable_nxt = merge(enable_r, i_wr_core);

    out_enable_nxt = out_enable_r;
    if (write_hit(i_wr_apb, W_IRQ_OUT_EN)) out_enable_nxt = merge(out_enable_r, i_wr_apb);
    if (write_hit(i_wr_core, W_IRQ_OUT_EN)) out_enable_nxt = merge(out_enable_r, i_wr_core);
    out_enable_nxt &= IRQ_OUT_LINES;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r    <= '0;
      enable_r     <= '0;
      out_enable_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      pending_r    <= pending_nxt;
      enable_r     <= enable_nxt;
      out_enable_r <= out_enable_nxt;
      irq_r        <= |(pending_nxt & out_enable_nxt);
    end
  end

  // ===========================================================================
  // Request to the core
  // ===========================================================================

  // Combinational from the registers, because the entry window must open in
  // the cycle after the edge
  assign ready     = pending_r & enable_r;
  assign o_irq_req = |ready;

  always_comb begin
    o_irq_line = '0;
    for (int line = IRQ_LINES - 1; line >= 0; line--) begin
      if (ready[line]) o_irq_line = TRAP_CAUSE_W'(line);
    end
  end

  assign o_irq        = irq_r;
  assign o_pending    = pending_r;
  assign o_enable     = enable_r;
  assign o_out_enable = out_enable_r;
  assign o_lines      = lines_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_irq_known :
  assert property (!$isunknown({i_irq, i_dma_done, i_dma_error, i_late, i_ack}));

  a_one_writer_per_word :
  assert property (!(i_wr_core.valid && i_wr_apb.valid && i_wr_core.word == i_wr_apb.word));

  a_line_is_ready :
  assert property (o_irq_req |-> ready[o_irq_line] && (ready & ((32'd1 << o_irq_line) - 1)) == '0);

  a_rise_sets_pending :
  assert property (rising != '0 |=> (pending_r & $past(rising)) == $past(rising));

  a_out_lines_only :
  assert property ((out_enable_r & ~IRQ_OUT_LINES) == '0);

endmodule
