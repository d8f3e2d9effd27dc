// -----------------------------------------------------------------------------
// mvd_dma_local_rd.sv
// DMA local reader: VMEM and DMEM lines into the buffer
// -----------------------------------------------------------------------------

module mvd_dma_local_rd
  import mvd_pkg::*;
  import mvd_dma_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    // Bursts from the scheduler
    input  logic                                i_push,
    input  dma_local_rd_t                       i_push_burst,
    output logic                                o_space,
    // Line requests, one at a time to the port arbiters
    output logic                                o_req_valid,
    output logic          [                1:0] o_req_ep,
    output logic          [    VMEM_ADDR_W-7:0] o_req_vmem_line,
    output logic          [DMEM_LINE_IDX_W-1:0] o_req_dmem_line,
    input  logic                                i_grant,
    // Read returns
    input  logic                                i_vmem_rvalid,
    input  logic          [              511:0] i_vmem_rdata,
    input  logic          [               63:0] i_vmem_rerror,
    input  logic                                i_dmem_rvalid,
    input  logic          [    DMEM_LINE_W-1:0] i_dmem_rdata,
    // Buffer fill
    output logic          [                1:0] o_we,
    output logic          [                3:0] o_wslot,
    output logic          [                2:0] o_wrow,
    output logic          [ AXI_M_DATA_W*2-1:0] o_wdata,
    output logic                                o_err_mark,
    output logic                                o_fill,
    output logic          [                3:0] o_slot,
    output dma_err_t                            o_err
);

  // Grant to data: both memories answer here VMEM_RD_LATENCY cycles after
  // the grant, the DMEM through one extra register
  localparam int STAGES = VMEM_RD_LATENCY;

  typedef struct packed {
    logic                valid;
    logic                vmem;
    logic                two;
    logic                last;
    logic [POS_W-1:0]    position;
    logic [3:0]          slot;
    logic [DMA_CH_W-1:0] ch;
  } track_t;

  logic                            queue_valid;
  dma_local_rd_t                   queue_burst;
  logic                            queue_pop;

  logic                            req_valid_r;
  logic          [            1:0] ep_r;
  logic          [VMEM_ADDR_W-1:0] addr_r;
  logic          [    BEATS_W-1:0] left_r;
  logic          [      POS_W-1:0] position_r;
  logic          [            3:0] slot_r;
  logic          [   DMA_CH_W-1:0] ch_r;
  logic                            two;
  logic                            last;
  logic                            advance;

  track_t                          track_r       [STAGES];
  track_t                          ret;
  logic          [DMEM_LINE_W-1:0] dmem_data_r;
  logic          [           63:0] error_columns;

  // ===========================================================================
  // Burst queue
  // ===========================================================================

  mvd_fifo #(
      .DEPTH(2),
      .WIDTH($bits(dma_local_rd_t))
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_push),
      .o_ready(o_space),
      .i_data (i_push_burst),
      .o_valid(queue_valid),
      .i_ready(queue_pop),
      .o_data (queue_burst)
  );

  // ===========================================================================
  // Requests
  // ===========================================================================

  // A VMEM request takes the whole line when the next beat of the burst
  // lies in it
  assign two       = ep_r == DMA_EP_VMEM && !addr_r[5] && left_r >= BEATS_W'(2);
  assign last      = two ? (left_r == BEATS_W'(2)) : (left_r == BEATS_W'(1));
  assign advance   = req_valid_r && i_grant;
  assign queue_pop = queue_valid && (!req_valid_r || (advance && last));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) req_valid_r <= 1'b0;
    else if (queue_pop) req_valid_r <= 1'b1;
    else if (advance && last) req_valid_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (queue_pop) begin
      ep_r       <= queue_burst.ep;
      addr_r     <= queue_burst.addr;
      left_r     <= queue_burst.beats;
      position_r <= POS_W'(queue_burst.addr[5]);
      slot_r     <= queue_burst.slot;
      ch_r       <= queue_burst.ch;
    end else if (advance) begin
      addr_r     <= addr_r + (two ? VMEM_ADDR_W'(64) : VMEM_ADDR_W'(32));
      left_r     <= left_r - (two ? BEATS_W'(2) : BEATS_W'(1));
      position_r <= position_r + (two ? POS_W'(2) : POS_W'(1));
    end
  end

  assign o_req_valid     = req_valid_r;
  assign o_req_ep        = ep_r;
  assign o_req_vmem_line = addr_r[VMEM_ADDR_W-1:6];
  assign o_req_dmem_line = addr_r[DMEM_ADDR_W-1:5];

  // ===========================================================================
  // Returns
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    for (int stage = 0; stage < STAGES; stage++) begin
      if (!i_rst_n) begin
        track_r[stage] <= '0;
      end else if (stage == 0) begin
        track_r[stage].valid    <= advance;
        track_r[stage].vmem     <= ep_r == DMA_EP_VMEM;
        track_r[stage].two      <= two;
        track_r[stage].last     <= last;
        track_r[stage].position <= position_r;
        track_r[stage].slot     <= slot_r;
        track_r[stage].ch       <= ch_r;
      end else begin
        track_r[stage] <= track_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_dmem_rvalid) dmem_data_r <= i_dmem_rdata;
  end

  assign ret = track_r[STAGES-1];

  always_comb begin
    error_columns = '0;
    if (ret.two) error_columns = i_vmem_rerror;
    else if (ret.position[0]) error_columns[63:32] = i_vmem_rerror[63:32];
    else error_columns[31:0] = i_vmem_rerror[31:0];
  end

  always_comb begin
    o_we    = '0;
    o_wslot = ret.slot;
    o_wrow  = ret.position[3:1];
    o_wdata = ret.vmem ? i_vmem_rdata : {dmem_data_r, dmem_data_r};
    if (ret.valid) begin
      if (ret.two) o_we = 2'b11;
      else o_we[ret.position[0]] = 1'b1;
    end
    o_err_mark  = ret.valid && ret.vmem && error_columns != '0;
    o_fill      = ret.valid && ret.last;
    o_slot      = ret.slot;
    o_err       = '0;
    o_err.valid = o_err_mark;
    o_err.ch    = ret.ch;
    o_err.cause = DMA_CAUSE_PARITY;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_push_needs_space :
  assert property (i_push |-> o_space);

  a_vmem_return_on_time :
  assert property (ret.valid && ret.vmem |-> i_vmem_rvalid);

  a_dmem_return_on_time :
  assert property (track_r[STAGES-2].valid && !track_r[STAGES-2].vmem |-> i_dmem_rvalid);

  a_no_stray_vmem_return :
  assert property (i_vmem_rvalid |-> ret.valid && ret.vmem);

  a_no_stray_dmem_return :
  assert property (i_dmem_rvalid |-> track_r[STAGES-2].valid && !track_r[STAGES-2].vmem);

  a_request_held :
  assert property (o_req_valid && !i_grant |=> o_req_valid && $stable(
      {o_req_ep, o_req_vmem_line, o_req_dmem_line}
  ));

endmodule
