// -----------------------------------------------------------------------------
// mvd_axi_sub.sv
// 64-bit AXI4 subordinate to the core memories
// -----------------------------------------------------------------------------

module mvd_axi_sub
  import mvd_pkg::*;
  import mvd_axi_sub_pkg::*;
#(
    parameter int RD_DEPTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4 write address
    input  logic [AXI_S_ID_W-1:0] i_s_awid,
    input  logic [AXI_ADDR_W-1:0] i_s_awaddr,
    input  logic [           7:0] i_s_awlen,
    input  logic [           2:0] i_s_awsize,
    input  logic [           1:0] i_s_awburst,
    input  logic                  i_s_awvalid,
    output logic                  o_s_awready,

    // AXI4 write data
    input  logic [AXI_S_DATA_W-1:0] i_s_wdata,
    input  logic [             7:0] i_s_wstrb,
    input  logic                    i_s_wlast,
    input  logic                    i_s_wvalid,
    output logic                    o_s_wready,

    // AXI4 write response
    output logic [AXI_S_ID_W-1:0] o_s_bid,
    output logic [           1:0] o_s_bresp,
    output logic                  o_s_bvalid,
    input  logic                  i_s_bready,

    // AXI4 read address
    input  logic [AXI_S_ID_W-1:0] i_s_arid,
    input  logic [AXI_ADDR_W-1:0] i_s_araddr,
    input  logic [           7:0] i_s_arlen,
    input  logic [           2:0] i_s_arsize,
    input  logic [           1:0] i_s_arburst,
    input  logic                  i_s_arvalid,
    output logic                  o_s_arready,

    // AXI4 read data
    output logic [  AXI_S_ID_W-1:0] o_s_rid,
    output logic [AXI_S_DATA_W-1:0] o_s_rdata,
    output logic [             1:0] o_s_rresp,
    output logic                    o_s_rlast,
    output logic                    o_s_rvalid,
    input  logic                    i_s_rready,

    // IMEM port
    output imem_req_t                o_imem_req,
    input  logic                     i_imem_grant,
    input  logic                     i_imem_rvalid,
    input  logic      [PACKET_W-1:0] i_imem_rdata,

    // DMEM port
    output dmem_req_t                   o_dmem_req,
    input  logic                        i_dmem_grant,
    input  logic                        i_dmem_rvalid,
    input  logic      [DMEM_LINE_W-1:0] i_dmem_rdata,

    // VMEM port
    output vmem_req_t         o_vmem_req,
    input  logic              i_vmem_grant,
    input  logic              i_vmem_rvalid,
    input  logic      [511:0] i_vmem_rdata,
    input  logic      [ 63:0] i_vmem_rerror,

    // Template memory port
    input  logic                       i_tmem_present,
    output tmem_req_t                  o_tmem_req,
    input  logic                       i_tmem_grant,
    input  logic                       i_tmem_rvalid,
    input  logic      [TEMPLATE_W-1:0] i_tmem_rdata
);

  localparam int REQ_DEPTH = 2;
  localparam int B_DEPTH = 2;

  // ===========================================================================
  // Channel buffers
  // ===========================================================================

  addr_beat_t aw_in;
  burst_t     aw_decoded;
  burst_t     aw_head;
  logic       aw_fifo_ready;
  logic       aw_head_valid;
  logic       aw_pop;
  addr_beat_t ar_in;
  burst_t     ar_decoded;
  burst_t     ar_head;
  logic       ar_fifo_ready;
  logic       ar_head_valid;
  logic       ar_pop;
  wr_beat_t   w_in;
  wr_beat_t   w_head;
  logic       w_fifo_ready;
  logic       w_head_valid;
  logic       w_pop;

  assign aw_in = '{
          id: i_s_awid,
          addr: i_s_awaddr,
          len: i_s_awlen,
          size: i_s_awsize,
          burst: i_s_awburst
      };
  assign ar_in = '{
          id: i_s_arid,
          addr: i_s_araddr,
          len: i_s_arlen,
          size: i_s_arsize,
          burst: i_s_arburst
      };
  assign w_in = '{data: i_s_wdata, strb: i_s_wstrb, last: i_s_wlast};

  // Bursts are decoded on the way into their FIFO, which keeps the address
  // compare off the path from the FIFO head to the burst registers
  assign aw_decoded = decode(aw_in, i_tmem_present);
  assign ar_decoded = decode(ar_in, i_tmem_present);

  // The ready outputs are held low through reset, so that nothing is taken
  // in a cycle whose register updates the reset discards
  assign o_s_awready = i_rst_n && aw_fifo_ready;
  assign o_s_arready = i_rst_n && ar_fifo_ready;
  assign o_s_wready = i_rst_n && w_fifo_ready;

  mvd_fifo #(
      .DEPTH(REQ_DEPTH),
      .WIDTH($bits(burst_t))
  ) u_aw_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_s_awvalid && o_s_awready),
      .o_ready(aw_fifo_ready),
      .i_data (aw_decoded),
      .o_valid(aw_head_valid),
      .i_ready(aw_pop),
      .o_data (aw_head)
  );

  mvd_fifo #(
      .DEPTH(REQ_DEPTH),
      .WIDTH($bits(burst_t))
  ) u_ar_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_s_arvalid && o_s_arready),
      .o_ready(ar_fifo_ready),
      .i_data (ar_decoded),
      .o_valid(ar_head_valid),
      .i_ready(ar_pop),
      .o_data (ar_head)
  );

  mvd_fifo #(
      .DEPTH(REQ_DEPTH),
      .WIDTH($bits(wr_beat_t))
  ) u_w_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_s_wvalid && o_s_wready),
      .o_ready(w_fifo_ready),
      .i_data (w_in),
      .o_valid(w_head_valid),
      .i_ready(w_pop),
      .o_data (w_head)
  );

  // ===========================================================================
  // Port arbitration
  // ===========================================================================

  // Each memory port is shared by the read side and the write side (the
  // IMEM flush stage on the IMEM port). A contended port alternates, and a
  // request that was not granted is presented again unchanged.
  logic [NUM_MEMS-1:0] rd_want;
  logic [NUM_MEMS-1:0] wr_want;
  logic [NUM_MEMS-1:0] wr_data_want;
  logic [NUM_MEMS-1:0] rd_pick;
  logic [NUM_MEMS-1:0] mem_grant;
  logic [NUM_MEMS-1:0] rd_first_r;
  logic [NUM_MEMS-1:0] rd_first_nxt;
  logic [NUM_MEMS-1:0] waiting_r;
  logic [NUM_MEMS-1:0] waiting_nxt;
  logic [NUM_MEMS-1:0] waiting_rd_r;
  logic [NUM_MEMS-1:0] rd_granted;
  logic [NUM_MEMS-1:0] wr_granted;
  logic                flush_want;

  assign mem_grant = {i_tmem_grant, i_vmem_grant, i_dmem_grant, i_imem_grant};

  always_comb begin
    wr_want            = wr_data_want;
    wr_want[PORT_IMEM] = flush_want;
  end

  always_comb begin
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (waiting_r[m]) rd_pick[m] = waiting_rd_r[m];
      else rd_pick[m] = rd_want[m] && (!wr_want[m] || rd_first_r[m]);
      rd_granted[m]   = rd_pick[m] && mem_grant[m];
      wr_granted[m]   = wr_want[m] && !rd_pick[m] && mem_grant[m];
      waiting_nxt[m]  = (rd_want[m] || wr_want[m]) && !mem_grant[m];
      rd_first_nxt[m] = rd_first_r[m];
      if (rd_want[m] && wr_want[m] && mem_grant[m]) rd_first_nxt[m] = !rd_pick[m];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_first_r <= '1;
      waiting_r  <= '0;
    end else begin
      rd_first_r <= rd_first_nxt;
      waiting_r  <= waiting_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    waiting_rd_r <= rd_pick;
  end

  // ===========================================================================
  // Read path
  // ===========================================================================

  logic [OFFSET_W-1:5] rd_line;
  logic                flush_read_due;

  mvd_axi_sub_rd #(
      .RD_DEPTH(RD_DEPTH)
  ) u_rd (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ar_head       (ar_head),
      .i_ar_head_valid (ar_head_valid),
      .o_ar_pop        (ar_pop),
      .o_want          (rd_want),
      .i_granted       (rd_granted),
      .o_line          (rd_line),
      .i_imem_rvalid   (i_imem_rvalid),
      .i_imem_rdata    (i_imem_rdata),
      .i_dmem_rvalid   (i_dmem_rvalid),
      .i_dmem_rdata    (i_dmem_rdata),
      .i_vmem_rvalid   (i_vmem_rvalid),
      .i_vmem_rdata    (i_vmem_rdata),
      .i_vmem_rerror   (i_vmem_rerror),
      .i_tmem_rvalid   (i_tmem_rvalid),
      .i_tmem_rdata    (i_tmem_rdata),
      .i_flush_read_due(flush_read_due),
      .o_s_rid         (o_s_rid),
      .o_s_rdata       (o_s_rdata),
      .o_s_rresp       (o_s_rresp),
      .o_s_rlast       (o_s_rlast),
      .o_s_rvalid      (o_s_rvalid),
      .i_s_rready      (i_s_rready)
  );

  // ===========================================================================
  // Write path
  // ===========================================================================

  // The collector and the requests read the address fields only
  /* verilator lint_off UNUSEDSIGNAL */
  burst_t                 wr_burst;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [  BEAT_B-1:0] wr_lanes;
  logic                   imem_beat;
  logic                   wr_beat_last;
  logic                   imem_take;
  logic                   imem_rsp_pending;
  logic                   b_ready;
  logic                   imem_b_push;
  wr_rsp_t                imem_b;
  logic                   flush_write;
  pc_t                    flush_packet;
  logic    [PACKET_W-1:0] flush_data;

  mvd_axi_sub_wr #(
      .B_DEPTH(B_DEPTH)
  ) u_wr (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_aw_head         (aw_head),
      .i_aw_head_valid   (aw_head_valid),
      .o_aw_pop          (aw_pop),
      .i_w_strb          (w_head.strb),
      .i_w_last          (w_head.last),
      .i_w_head_valid    (w_head_valid),
      .o_w_pop           (w_pop),
      .o_want            (wr_data_want),
      .i_granted         (wr_granted),
      .o_burst           (wr_burst),
      .o_lanes           (wr_lanes),
      .o_imem_beat       (imem_beat),
      .o_beat_last       (wr_beat_last),
      .i_imem_take       (imem_take),
      .i_imem_rsp_pending(imem_rsp_pending),
      .o_b_ready         (b_ready),
      .i_imem_b_push     (imem_b_push),
      .i_imem_b          (imem_b),
      .o_s_bid           (o_s_bid),
      .o_s_bresp         (o_s_bresp),
      .o_s_bvalid        (o_s_bvalid),
      .i_s_bready        (i_s_bready)
  );

  mvd_axi_sub_imem u_imem (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_beat       (imem_beat),
      .i_offset     (wr_burst.offset),
      .i_size       (wr_burst.size),
      .i_kind       (wr_burst.kind),
      .i_wrap_mask  (wr_burst.wrap_mask),
      .i_id         (wr_burst.id),
      .i_beat_last  (wr_beat_last),
      .i_lanes      (wr_lanes),
      .i_data       (w_head.data),
      .o_take       (imem_take),
      .o_want       (flush_want),
      .o_write      (flush_write),
      .o_packet     (flush_packet),
      .o_wdata      (flush_data),
      .i_granted    (wr_granted[PORT_IMEM]),
      .i_imem_rdata (i_imem_rdata),
      .o_read_due   (flush_read_due),
      .o_rsp_pending(imem_rsp_pending),
      .i_b_ready    (b_ready),
      .o_b_push     (imem_b_push),
      .o_b          (imem_b)
  );

  // ===========================================================================
  // Memory requests
  // ===========================================================================

  // Write data is zero in a read request, so that a waiting request holds
  // every bit still
  always_comb begin
    o_imem_req.valid  = rd_want[PORT_IMEM] || wr_want[PORT_IMEM];
    o_imem_req.write  = !rd_pick[PORT_IMEM] && flush_write;
    o_imem_req.packet = rd_pick[PORT_IMEM] ? rd_line[PC_W+4:5] : flush_packet;
    o_imem_req.wdata  = o_imem_req.write ? flush_data : '0;
    o_imem_req.wbe    = o_imem_req.write ? '1 : '0;

    o_dmem_req.valid  = rd_want[PORT_DMEM] || wr_want[PORT_DMEM];
    o_dmem_req.write  = !rd_pick[PORT_DMEM];
    o_dmem_req.line   = wr_burst.offset[DMEM_ADDR_W-1:5];
    if (rd_pick[PORT_DMEM]) o_dmem_req.line = rd_line[DMEM_ADDR_W-1:5];
    o_dmem_req.wdata = o_dmem_req.write ? {(DMEM_LINE_W / AXI_S_DATA_W) {w_head.data}} : '0;
    o_dmem_req.wbe   = '0;
    if (o_dmem_req.write) o_dmem_req.wbe[BEAT_B*wr_burst.offset[4:3]+:BEAT_B] = wr_lanes;

    o_vmem_req.valid = rd_want[PORT_VMEM] || wr_want[PORT_VMEM];
    o_vmem_req.write = !rd_pick[PORT_VMEM];
    o_vmem_req.line  = wr_burst.offset[VMEM_ADDR_W-1:6];
    if (rd_pick[PORT_VMEM]) o_vmem_req.line = rd_line[VMEM_ADDR_W-1:6];
    o_vmem_req.wdata = o_vmem_req.write ? {(512 / AXI_S_DATA_W) {w_head.data}} : '0;
    o_vmem_req.wbe   = '0;
    if (o_vmem_req.write) o_vmem_req.wbe[BEAT_B*wr_burst.offset[5:3]+:BEAT_B] = wr_lanes;

    o_tmem_req.valid = rd_want[PORT_TMEM] || wr_want[PORT_TMEM];
    o_tmem_req.write = !rd_pick[PORT_TMEM];
    o_tmem_req.index = rd_pick[PORT_TMEM] ? rd_line[11:6] : wr_burst.offset[11:6];
    o_tmem_req.wdata = o_tmem_req.write ? {TMEM_WORDS{w_head.data}} : '0;
    o_tmem_req.wbe   = '0;
    for (int word = 0; word < TMEM_WORDS; word++) begin
      if (o_tmem_req.write && wr_burst.offset[5:3] == 3'(word))
        o_tmem_req.wbe[BEAT_B*word+:BEAT_B] = wr_lanes;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  // Manager side: an offer is held unchanged until it is taken
  a_aw_held :
  assert property (i_s_awvalid && !o_s_awready |=> i_s_awvalid && $stable(aw_in));

  a_ar_held :
  assert property (i_s_arvalid && !o_s_arready |=> i_s_arvalid && $stable(ar_in));

  a_w_held :
  assert property (i_s_wvalid && !o_s_wready |=> i_s_wvalid && $stable(w_in));

  // A request that waits for its grant keeps its side and its content
  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_waiting
    a_waiting_side_wants :
    assert property (waiting_r[m] |-> (waiting_rd_r[m] ? rd_want[m] : wr_want[m]));
  end

  a_imem_request_held :
  assert property (o_imem_req.valid && !i_imem_grant |=> $stable(o_imem_req));

  a_dmem_request_held :
  assert property (o_dmem_req.valid && !i_dmem_grant |=> $stable(o_dmem_req));

  a_vmem_request_held :
  assert property (o_vmem_req.valid && !i_vmem_grant |=> $stable(o_vmem_req));

  a_tmem_request_held :
  assert property (o_tmem_req.valid && !i_tmem_grant |=> $stable(o_tmem_req));

  a_grant_only_on_request :
  assert property (!(rd_granted[0] && wr_granted[0]) && !(rd_granted[1] && wr_granted[1])
                   && !(rd_granted[2] && wr_granted[2]) && !(rd_granted[3] && wr_granted[3]));

  // Response order and IDs. Burst IDs are recorded in acceptance order, and
  // every response must carry the ID of the oldest burst not yet answered.
  localparam int TRACK = 16;

  logic [AXI_S_ID_W-1:0] ar_ids_r      [TRACK];
  logic [AXI_S_ID_W-1:0] aw_ids_r      [TRACK];
  logic [           4:0] ar_accepted_r;
  logic [           4:0] r_answered_r;
  logic [           4:0] aw_accepted_r;
  logic [           4:0] b_answered_r;
  logic                  ar_take;
  logic                  aw_take;
  logic                  r_last_take;
  logic                  b_take;

  assign ar_take     = i_s_arvalid && o_s_arready;
  assign aw_take     = i_s_awvalid && o_s_awready;
  assign r_last_take = o_s_rvalid && i_s_rready && o_s_rlast;
  assign b_take      = o_s_bvalid && i_s_bready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_accepted_r <= '0;
      r_answered_r  <= '0;
      aw_accepted_r <= '0;
      b_answered_r  <= '0;
    end else begin
      if (ar_take) ar_accepted_r <= ar_accepted_r + 1'b1;
      if (r_last_take) r_answered_r <= r_answered_r + 1'b1;
      if (aw_take) aw_accepted_r <= aw_accepted_r + 1'b1;
      if (b_take) b_answered_r <= b_answered_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_take) ar_ids_r[ar_accepted_r[3:0]] <= i_s_arid;
    if (aw_take) aw_ids_r[aw_accepted_r[3:0]] <= i_s_awid;
  end

  a_r_needs_request :
  assert property (o_s_rvalid |-> ar_accepted_r != r_answered_r);

  a_b_needs_request :
  assert property (o_s_bvalid |-> aw_accepted_r != b_answered_r);

  a_r_id_in_order :
  assert property (o_s_rvalid |-> o_s_rid == ar_ids_r[r_answered_r[3:0]]);

  a_b_id_in_order :
  assert property (o_s_bvalid |-> o_s_bid == aw_ids_r[b_answered_r[3:0]]);

  a_tracking_depth :
  assert property (5'(ar_accepted_r - r_answered_r) <= 5'(TRACK)
                   && 5'(aw_accepted_r - b_answered_r) <= 5'(TRACK));

endmodule
