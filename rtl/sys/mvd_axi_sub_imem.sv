// -----------------------------------------------------------------------------
// mvd_axi_sub_imem.sv
// AXI subordinate IMEM packet collector and flush
// -----------------------------------------------------------------------------

// The IMEM macros have no write mask. Beats are gathered into a packet
// buffer, a complete packet is written at once, and a partial packet is
// read, merged and written back by the flush stage.
module mvd_axi_sub_imem
  import mvd_pkg::*;
  import mvd_axi_sub_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Write beats bound for the IMEM
    input  logic                    i_beat,
    input  logic [    OFFSET_W-1:0] i_offset,
    input  logic [             2:0] i_size,
    input  logic [             1:0] i_kind,
    input  logic [      WRAP_W-1:0] i_wrap_mask,
    input  logic [  AXI_S_ID_W-1:0] i_id,
    input  logic                    i_beat_last,
    input  logic [      BEAT_B-1:0] i_lanes,
    input  logic [AXI_S_DATA_W-1:0] i_data,
    output logic                    o_take,

    // IMEM port
    output logic                o_want,
    output logic                o_write,
    output pc_t                 o_packet,
    output logic [PACKET_W-1:0] o_wdata,
    input  logic                i_granted,
    input  logic [PACKET_W-1:0] i_imem_rdata,
    output logic                o_read_due,

    // Write responses
    output logic    o_rsp_pending,
    input  logic    i_b_ready,
    output logic    o_b_push,
    output wr_rsp_t o_b
);

  typedef enum logic [1:0] {
    FL_IDLE,
    FL_READ,
    FL_WAIT,
    FL_WRITE
  } flush_state_e;

  logic                          collect_valid_r;
  logic                          collect_valid_nxt;
  logic                          collect_closed_r;
  logic                          collect_closed_nxt;
  logic                          collect_rsp_r;
  logic                          collect_rsp_nxt;
  wr_rsp_t                       collect_b_r;
  wr_rsp_t                       collect_b_nxt;
  pc_t                           collect_packet_r;
  pc_t                           collect_packet_nxt;
  logic         [  PACKET_W-1:0] collect_data_r;
  logic         [  PACKET_W-1:0] collect_data_nxt;
  logic         [PACKET_W/8-1:0] collect_mask_r;
  logic         [PACKET_W/8-1:0] collect_mask_nxt;
  logic                          handover;
  logic                          beat_closes;
  logic         [PACKET_W/8-1:0] beat_mask;
  logic         [  PACKET_W-1:0] beat_bits;

  flush_state_e                  flush_state_r;
  flush_state_e                  flush_state_nxt;
  logic         [           1:0] flush_wait_r;
  logic         [           1:0] flush_wait_nxt;
  logic                          flush_rsp_r;
  logic                          flush_rsp_nxt;
  wr_rsp_t                       flush_b_r;
  wr_rsp_t                       flush_b_nxt;
  pc_t                           flush_packet_r;
  pc_t                           flush_packet_nxt;
  logic         [  PACKET_W-1:0] flush_data_r;
  logic         [  PACKET_W-1:0] flush_data_nxt;
  logic         [PACKET_W/8-1:0] flush_mask_r;
  logic         [PACKET_W/8-1:0] flush_mask_nxt;
  logic                          flush_read_due;
  logic                          flush_done;

  // ===========================================================================
  // Collect
  // ===========================================================================

  assign handover = collect_valid_r && collect_closed_r && flush_state_r == FL_IDLE;
  assign o_take = !collect_valid_r || !collect_closed_r || handover;

  // A packet closes when the next beat of the burst lies in another packet,
  // which a WRAP burst reaches by wrapping back as well
  assign beat_closes = i_beat_last || (next_offset(
      i_offset, i_size, i_kind, i_wrap_mask
  ) >> 5) != (i_offset >> 5);

  always_comb begin
    beat_mask                               = '0;
    beat_mask[BEAT_B*i_offset[4:3]+:BEAT_B] = i_lanes;
    beat_bits                               = {IMEM_WORDS{i_data}};
  end

  always_comb begin
    collect_valid_nxt  = collect_valid_r;
    collect_closed_nxt = collect_closed_r;
    collect_rsp_nxt    = collect_rsp_r;
    collect_b_nxt      = collect_b_r;
    collect_packet_nxt = collect_packet_r;
    collect_data_nxt   = collect_data_r;
    collect_mask_nxt   = collect_mask_r;

    if (handover) begin
      collect_valid_nxt = 1'b0;
      collect_rsp_nxt   = 1'b0;
    end

    if (i_beat) begin
      if (!collect_valid_r || handover) begin
        collect_data_nxt = '0;
        collect_mask_nxt = '0;
      end
      for (int b = 0; b < PACKET_W / 8; b++) begin
        if (beat_mask[b]) collect_data_nxt[8*b+:8] = beat_bits[8*b+:8];
      end
      collect_mask_nxt   = collect_mask_nxt | beat_mask;
      collect_valid_nxt  = 1'b1;
      collect_closed_nxt = beat_closes;
      collect_packet_nxt = i_offset[PC_W+4:5];
      collect_rsp_nxt    = i_beat_last;
      collect_b_nxt      = '{id: i_id, resp: AXI_RESP_OKAY};
    end
  end

  // ===========================================================================
  // Flush
  // ===========================================================================

  assign flush_read_due = (flush_state_r == FL_WAIT) && (flush_wait_r == '0);
  assign flush_done     = (flush_state_r == FL_WRITE) && i_granted;

  always_comb begin
    flush_state_nxt  = flush_state_r;
    flush_wait_nxt   = flush_wait_r;
    flush_rsp_nxt    = flush_rsp_r;
    flush_b_nxt      = flush_b_r;
    flush_packet_nxt = flush_packet_r;
    flush_data_nxt   = flush_data_r;
    flush_mask_nxt   = flush_mask_r;

    unique case (flush_state_r)
      FL_IDLE: begin
        if (handover) begin
          flush_state_nxt  = (&collect_mask_r) ? FL_WRITE : FL_READ;
          flush_rsp_nxt    = collect_rsp_r;
          flush_b_nxt      = collect_b_r;
          flush_packet_nxt = collect_packet_r;
          flush_data_nxt   = collect_data_r;
          flush_mask_nxt   = collect_mask_r;
        end
      end
      FL_READ: begin
        if (i_granted) begin
          flush_state_nxt = FL_WAIT;
          flush_wait_nxt  = 2'(IMEM_RD_LATENCY - 1);
        end
      end
      FL_WAIT: begin
        if (flush_read_due) begin
          for (int b = 0; b < PACKET_W / 8; b++) begin
            if (!flush_mask_r[b]) flush_data_nxt[8*b+:8] = i_imem_rdata[8*b+:8];
          end
          flush_state_nxt = FL_WRITE;
        end else begin
          flush_wait_nxt = flush_wait_r - 1'b1;
        end
      end
      FL_WRITE: begin
        if (flush_done) begin
          flush_state_nxt = FL_IDLE;
          flush_rsp_nxt   = 1'b0;
        end
      end
      default: flush_state_nxt = FL_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      collect_valid_r <= 1'b0;
      collect_rsp_r   <= 1'b0;
      flush_state_r   <= FL_IDLE;
      flush_rsp_r     <= 1'b0;
    end else begin
      collect_valid_r <= collect_valid_nxt;
      collect_rsp_r   <= collect_rsp_nxt;
      flush_state_r   <= flush_state_nxt;
      flush_rsp_r     <= flush_rsp_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    collect_closed_r <= collect_closed_nxt;
    collect_b_r      <= collect_b_nxt;
    collect_packet_r <= collect_packet_nxt;
    collect_data_r   <= collect_data_nxt;
    collect_mask_r   <= collect_mask_nxt;
    flush_wait_r     <= flush_wait_nxt;
    flush_b_r        <= flush_b_nxt;
    flush_packet_r   <= flush_packet_nxt;
    flush_data_r     <= flush_data_nxt;
    flush_mask_r     <= flush_mask_nxt;
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign o_rsp_pending = (collect_valid_r && collect_rsp_r)
      || (flush_state_r != FL_IDLE && flush_rsp_r);

  assign o_want = (flush_state_r == FL_READ)
      || (flush_state_r == FL_WRITE && (!flush_rsp_r || i_b_ready));

  assign o_write = flush_state_r == FL_WRITE;
  assign o_packet = flush_packet_r;
  assign o_wdata = flush_data_r;
  assign o_read_due = flush_read_due;
  assign o_b_push = flush_done && flush_rsp_r;
  assign o_b = flush_b_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_collect_same_packet :
  assert property (i_beat && collect_valid_r && !collect_closed_r
                   |-> collect_packet_r == i_offset[PC_W+4:5]);

  a_beat_taken :
  assert property (i_beat |-> o_take);

  a_grant_only_when_wanted :
  assert property (i_granted |-> flush_state_r == FL_READ || flush_state_r == FL_WRITE);

endmodule
