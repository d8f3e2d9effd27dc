// -----------------------------------------------------------------------------
// mvd_axi_sub_wr.sv
// AXI subordinate write path: beats and B channel
// -----------------------------------------------------------------------------

module mvd_axi_sub_wr
  import mvd_pkg::*;
  import mvd_axi_sub_pkg::*;
#(
    parameter int B_DEPTH = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Decoded write bursts and write beats
    input  burst_t              i_aw_head,
    input  logic                i_aw_head_valid,
    output logic                o_aw_pop,
    input  logic   [BEAT_B-1:0] i_w_strb,
    input  logic                i_w_last,
    input  logic                i_w_head_valid,
    output logic                o_w_pop,

    // Port requests other than the IMEM
    output logic   [NUM_MEMS-1:0] o_want,
    input  logic   [NUM_MEMS-1:0] i_granted,
    output burst_t                o_burst,
    output logic   [  BEAT_B-1:0] o_lanes,

    // IMEM packet collector
    output logic    o_imem_beat,
    output logic    o_beat_last,
    input  logic    i_imem_take,
    input  logic    i_imem_rsp_pending,
    output logic    o_b_ready,
    input  logic    i_imem_b_push,
    input  wr_rsp_t i_imem_b,

    // B channel
    output logic [AXI_S_ID_W-1:0] o_s_bid,
    output logic [           1:0] o_s_bresp,
    output logic                  o_s_bvalid,
    input  logic                  i_s_bready
);

  burst_t                 wr_burst_r;
  burst_t                 wr_burst_nxt;
  target_e                wr_target;
  logic    [OFFSET_W-1:0] wr_offset_next;
  logic                   wr_beat_valid;
  logic                   wr_beat_last;
  logic                   wr_beat_go;
  logic    [  BEAT_B-1:0] wr_lanes;
  logic                   wr_rsp_room;
  logic                   wr_direct_rsp;
  logic                   b_push;
  wr_rsp_t                b_in;
  wr_rsp_t                b_head;
  logic                   b_fifo_ready;

  // ===========================================================================
  // Write bursts
  // ===========================================================================

  assign wr_beat_valid = wr_burst_r.valid && i_w_head_valid;
  assign wr_beat_last = (wr_burst_r.count == '0);
  assign wr_offset_next = next_offset(
      wr_burst_r.offset, wr_burst_r.size, wr_burst_r.kind, wr_burst_r.wrap_mask
  );
  assign wr_target = beat_target(wr_burst_r.target, wr_burst_r.offset[5:3]);
  assign wr_lanes = i_w_strb & beat_lanes(wr_burst_r.offset[2:0], wr_burst_r.size);

  // A response that a later packet flush will give must leave first, so a
  // burst that ends here waits for it
  assign wr_rsp_room = b_fifo_ready && !i_imem_rsp_pending;
  assign wr_direct_rsp = wr_beat_last && wr_burst_r.target != TGT_IMEM;

  always_comb begin
    o_want = '0;
    if (wr_beat_valid && wr_target != TGT_NONE && wr_target != TGT_IMEM
        && (!wr_direct_rsp || wr_rsp_room)) begin
      o_want[wr_target[1:0]] = 1'b1;
    end
  end

  always_comb begin
    wr_beat_go = 1'b0;
    if (wr_beat_valid) begin
      unique case (wr_target)
        TGT_IMEM: wr_beat_go = i_imem_take;
        TGT_NONE: wr_beat_go = !wr_direct_rsp || wr_rsp_room;
        default:  wr_beat_go = i_granted[wr_target[1:0]];
      endcase
    end
  end

  assign o_w_pop  = wr_beat_go;
  assign o_aw_pop = i_aw_head_valid && (!wr_burst_r.valid || (wr_beat_go && wr_beat_last));

  always_comb begin
    wr_burst_nxt = wr_burst_r;
    if (wr_beat_go) begin
      wr_burst_nxt.offset = wr_offset_next;
      wr_burst_nxt.count  = wr_burst_r.count - 1'b1;
      if (wr_beat_last) wr_burst_nxt.valid = 1'b0;
    end
    if (o_aw_pop) wr_burst_nxt = i_aw_head;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wr_burst_r.valid <= 1'b0;
    else wr_burst_r.valid <= wr_burst_nxt.valid;
  end

  always_ff @(posedge i_clk) begin
    wr_burst_r.offset <= wr_burst_nxt.offset;
  end

  always_ff @(posedge i_clk) begin
    wr_burst_r.id        <= wr_burst_nxt.id;
    wr_burst_r.target    <= wr_burst_nxt.target;
    wr_burst_r.resp      <= wr_burst_nxt.resp;
    wr_burst_r.size      <= wr_burst_nxt.size;
    wr_burst_r.kind      <= wr_burst_nxt.kind;
    wr_burst_r.wrap_mask <= wr_burst_nxt.wrap_mask;
    wr_burst_r.count     <= wr_burst_nxt.count;
  end

  assign o_burst     = wr_burst_r;
  assign o_lanes     = wr_lanes;
  assign o_imem_beat = wr_beat_go && wr_target == TGT_IMEM;
  assign o_beat_last = wr_beat_last;
  assign o_b_ready   = b_fifo_ready;

  // ===========================================================================
  // Write responses
  // ===========================================================================

  always_comb begin
    b_push = 1'b0;
    b_in   = '{id: wr_burst_r.id, resp: wr_burst_r.resp};
    if (i_imem_b_push) begin
      b_push = 1'b1;
      b_in   = i_imem_b;
    end else if (wr_beat_go && wr_direct_rsp) begin
      b_push = 1'b1;
    end
  end

  mvd_fifo #(
      .DEPTH(B_DEPTH),
      .WIDTH($bits(wr_rsp_t))
  ) u_b_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(b_push),
      .o_ready(b_fifo_ready),
      .i_data (b_in),
      .o_valid(o_s_bvalid),
      .i_ready(i_s_bready),
      .o_data (b_head)
  );

  // Zero while no response is offered, because the FIFO entries are not reset
  assign o_s_bid   = o_s_bvalid ? b_head.id : '0;
  assign o_s_bresp = o_s_bvalid ? b_head.resp : '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_b_held :
  assert property (o_s_bvalid && !i_s_bready |=> o_s_bvalid && $stable({o_s_bid, o_s_bresp}));

  a_wlast_matches :
  assert property (wr_beat_go |-> i_w_last == wr_beat_last);

  a_b_fifo_room :
  assert property (b_push |-> b_fifo_ready);

  a_one_b_push :
  assert property (!(i_imem_b_push && wr_beat_go && wr_direct_rsp));

  a_wrap_stays_in_container :
  assert property (wr_beat_go && wr_burst_r.kind == BURST_WRAP |->
                   (wr_offset_next & ~OFFSET_W'(wr_burst_r.wrap_mask)) ==
                   (wr_burst_r.offset & ~OFFSET_W'(wr_burst_r.wrap_mask)));

endmodule
