// -----------------------------------------------------------------------------
// mvd_axi_sub_rd.sv
// AXI subordinate read path: beats, returns, R channel
// -----------------------------------------------------------------------------

module mvd_axi_sub_rd
  import mvd_pkg::*;
  import mvd_axi_sub_pkg::*;
#(
    parameter int RD_DEPTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Decoded read bursts
    input  burst_t i_ar_head,
    input  logic   i_ar_head_valid,
    output logic   o_ar_pop,

    // Port requests
    output logic [NUM_MEMS-1:0] o_want,
    input  logic [NUM_MEMS-1:0] i_granted,
    output logic [OFFSET_W-1:5] o_line,

    // Memory read data
    input logic                   i_imem_rvalid,
    input logic [   PACKET_W-1:0] i_imem_rdata,
    input logic                   i_dmem_rvalid,
    input logic [DMEM_LINE_W-1:0] i_dmem_rdata,
    input logic                   i_vmem_rvalid,
    input logic [          511:0] i_vmem_rdata,
    input logic [           63:0] i_vmem_rerror,
    input logic                   i_tmem_rvalid,
    input logic [ TEMPLATE_W-1:0] i_tmem_rdata,
    // A flush of the IMEM packet collector reads the IMEM too
    input logic                   i_flush_read_due,

    // R channel
    output logic [  AXI_S_ID_W-1:0] o_s_rid,
    output logic [AXI_S_DATA_W-1:0] o_s_rdata,
    output logic [             1:0] o_s_rresp,
    output logic                    o_s_rlast,
    output logic                    o_s_rvalid,
    input  logic                    i_s_rready
);

  localparam int CREDIT_W = $clog2(RD_DEPTH + 1);

  burst_t                 rd_burst_r;
  burst_t                 rd_burst_nxt;
  target_e                rd_target;
  logic    [OFFSET_W-1:0] rd_offset_next;
  logic                   rd_beat_valid;
  logic                   rd_beat_last;
  logic                   rd_beat_go;
  logic    [CREDIT_W-1:0] rd_credits_used_r;
  logic    [CREDIT_W-1:0] rd_credits_used_nxt;
  logic                   rd_rsp_pop;
  rd_tag_t                rd_tag              [PIPE_LEN+1];
  rd_tag_t                rd_captured         [PIPE_LEN+1];
  rd_tag_t                rd_stage_r          [1:PIPE_LEN];

  // ===========================================================================
  // Read bursts
  // ===========================================================================

  // Every beat in flight owns a slot of the response FIFO, so returning
  // data never meets a full FIFO
  assign rd_beat_valid = rd_burst_r.valid && (rd_credits_used_r != CREDIT_W'(RD_DEPTH));
  assign rd_beat_last = (rd_burst_r.count == '0);
  assign rd_offset_next = next_offset(
      rd_burst_r.offset, rd_burst_r.size, rd_burst_r.kind, rd_burst_r.wrap_mask
  );
  assign rd_target = beat_target(rd_burst_r.target, rd_burst_r.offset[5:3]);

  always_comb begin
    o_want = '0;
    if (rd_beat_valid && rd_target != TGT_NONE) o_want[rd_target[1:0]] = 1'b1;
  end

  assign rd_beat_go = rd_beat_valid && (rd_target == TGT_NONE || i_granted[rd_target[1:0]]);
  assign o_ar_pop   = i_ar_head_valid && (!rd_burst_r.valid || (rd_beat_go && rd_beat_last));
  assign o_line     = rd_burst_r.offset[OFFSET_W-1:5];

  always_comb begin
    rd_burst_nxt = rd_burst_r;
    if (rd_beat_go) begin
      rd_burst_nxt.offset = rd_offset_next;
      rd_burst_nxt.count  = rd_burst_r.count - 1'b1;
      if (rd_beat_last) rd_burst_nxt.valid = 1'b0;
    end
    if (o_ar_pop) rd_burst_nxt = i_ar_head;
  end

  always_comb begin
    rd_credits_used_nxt = rd_credits_used_r;
    if (rd_beat_go && !rd_rsp_pop) rd_credits_used_nxt = rd_credits_used_r + 1'b1;
    if (!rd_beat_go && rd_rsp_pop) rd_credits_used_nxt = rd_credits_used_r - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_burst_r.valid  <= 1'b0;
      rd_credits_used_r <= '0;
    end else begin
      rd_burst_r.valid  <= rd_burst_nxt.valid;
      rd_credits_used_r <= rd_credits_used_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_burst_r.id        <= rd_burst_nxt.id;
    rd_burst_r.target    <= rd_burst_nxt.target;
    rd_burst_r.resp      <= rd_burst_nxt.resp;
    rd_burst_r.offset    <= rd_burst_nxt.offset;
    rd_burst_r.size      <= rd_burst_nxt.size;
    rd_burst_r.kind      <= rd_burst_nxt.kind;
    rd_burst_r.wrap_mask <= rd_burst_nxt.wrap_mask;
    rd_burst_r.count     <= rd_burst_nxt.count;
  end

  // ===========================================================================
  // Read return pipeline
  // ===========================================================================

  // Every read beat, served or not, runs through the same number of stages,
  // so beats leave in issue order whatever the latency of their memory. Each
  // memory's data is captured at the stage that matches its latency.
  always_comb begin
    rd_tag[0] = '{
        valid: rd_beat_go,
        target: rd_target,
        dword: rd_burst_r.offset[5:3],
        lanes: beat_lanes(rd_burst_r.offset[2:0], rd_burst_r.size),
        id: rd_burst_r.id,
        last: rd_beat_last,
        resp: rd_burst_r.resp,
        data: '0
    };
    for (int k = 1; k <= PIPE_LEN; k++) rd_tag[k] = rd_stage_r[k];
  end

  always_comb begin
    for (int k = 0; k <= PIPE_LEN; k++) begin
      rd_captured[k] = rd_tag[k];
      if (rd_tag[k].valid) begin
        unique case (rd_tag[k].target)
          TGT_IMEM: begin
            if (k == IMEM_RD_LATENCY) begin
              rd_captured[k].data = i_imem_rdata[AXI_S_DATA_W*rd_tag[k].dword[1:0]+:AXI_S_DATA_W];
            end
          end
          TGT_DMEM: begin
            if (k == DMEM_RD_LATENCY) begin
              rd_captured[k].data = i_dmem_rdata[AXI_S_DATA_W*rd_tag[k].dword[1:0]+:AXI_S_DATA_W];
            end
          end
          TGT_VMEM: begin
            if (k == VMEM_RD_LATENCY) begin
              rd_captured[k].data = i_vmem_rdata[AXI_S_DATA_W*rd_tag[k].dword+:AXI_S_DATA_W];
              if (|(i_vmem_rerror[BEAT_B*rd_tag[k].dword+:BEAT_B] & rd_tag[k].lanes)) begin
                rd_captured[k].resp = AXI_RESP_SLVERR;
              end
            end
          end
          TGT_TMEM: begin
            if (k == TMEM_RD_LATENCY) begin
              for (int word = 0; word < TMEM_WORDS; word++) begin
                if (rd_tag[k].dword == 3'(word)) begin
                  rd_captured[k].data = i_tmem_rdata[AXI_S_DATA_W*word+:AXI_S_DATA_W];
                end
              end
            end
          end
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 1; k <= PIPE_LEN; k++) rd_stage_r[k].valid <= 1'b0;
    end else begin
      for (int k = 1; k <= PIPE_LEN; k++) rd_stage_r[k].valid <= rd_captured[k-1].valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 1; k <= PIPE_LEN; k++) begin
      rd_stage_r[k].target <= rd_captured[k-1].target;
      rd_stage_r[k].dword  <= rd_captured[k-1].dword;
      rd_stage_r[k].lanes  <= rd_captured[k-1].lanes;
      rd_stage_r[k].id     <= rd_captured[k-1].id;
      rd_stage_r[k].last   <= rd_captured[k-1].last;
      rd_stage_r[k].resp   <= rd_captured[k-1].resp;
      rd_stage_r[k].data   <= rd_captured[k-1].data;
    end
  end

  // ===========================================================================
  // Read response FIFO
  // ===========================================================================

  rd_rsp_t rd_rsp_in;
  rd_rsp_t rd_rsp_head;
  logic    rd_rsp_ready;

  assign rd_rsp_in = '{
          id: rd_captured[PIPE_LEN].id,
          data: rd_captured[PIPE_LEN].data,
          resp: rd_captured[PIPE_LEN].resp,
          last: rd_captured[PIPE_LEN].last
      };

  mvd_fifo #(
      .DEPTH(RD_DEPTH),
      .WIDTH($bits(rd_rsp_t))
  ) u_r_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rd_captured[PIPE_LEN].valid),
      .o_ready(rd_rsp_ready),
      .i_data (rd_rsp_in),
      .o_valid(o_s_rvalid),
      .i_ready(i_s_rready),
      .o_data (rd_rsp_head)
  );

  // The FIFO entries are not reset, so the payload is zero while no beat is
  // offered, which keeps every port known after reset
  assign rd_rsp_pop = o_s_rvalid && i_s_rready;
  assign o_s_rid    = o_s_rvalid ? rd_rsp_head.id : '0;
  assign o_s_rdata  = o_s_rvalid ? rd_rsp_head.data : '0;
  assign o_s_rresp  = o_s_rvalid ? rd_rsp_head.resp : '0;
  assign o_s_rlast  = o_s_rvalid && rd_rsp_head.last;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_r_held :
  assert property (o_s_rvalid && !i_s_rready |=> o_s_rvalid && $stable(
      {o_s_rid, o_s_rdata, o_s_rresp, o_s_rlast}
  ));

  a_resp_fifo_room :
  assert property (rd_captured[PIPE_LEN].valid |-> rd_rsp_ready);

  a_wrap_stays_in_container :
  assert property (rd_beat_go && rd_burst_r.kind == BURST_WRAP |->
                   (rd_offset_next & ~OFFSET_W'(rd_burst_r.wrap_mask)) ==
                   (rd_burst_r.offset & ~OFFSET_W'(rd_burst_r.wrap_mask)));

  // Each memory returns data exactly when a read of this path is due
  a_imem_rvalid_expected :
  assert property (i_imem_rvalid == ((rd_tag[IMEM_RD_LATENCY].valid
                                      && rd_tag[IMEM_RD_LATENCY].target == TGT_IMEM)
                                     || i_flush_read_due));

  a_dmem_rvalid_expected :
  assert property (i_dmem_rvalid == (rd_tag[DMEM_RD_LATENCY].valid
                                     && rd_tag[DMEM_RD_LATENCY].target == TGT_DMEM));

  a_vmem_rvalid_expected :
  assert property (i_vmem_rvalid == (rd_tag[VMEM_RD_LATENCY].valid
                                     && rd_tag[VMEM_RD_LATENCY].target == TGT_VMEM));

  a_tmem_rvalid_expected :
  assert property (i_tmem_rvalid == (rd_tag[TMEM_RD_LATENCY].valid
                                     && rd_tag[TMEM_RD_LATENCY].target == TGT_TMEM));

endmodule
