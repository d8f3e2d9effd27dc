// -----------------------------------------------------------------------------
// mvd_axi_sub.sv
// 64-bit AXI4 subordinate to the core memories
// -----------------------------------------------------------------------------

module mvd_axi_sub
  import mvd_pkg::*;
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

  // ===========================================================================
  // Local types and sizes
  // ===========================================================================

  localparam int OFFSET_W = VMEM_ADDR_W;
  localparam int BEAT_B = AXI_S_DATA_W / 8;
  localparam int NUM_MEMS = 4;
  localparam int REQ_DEPTH = 2;
  localparam int B_DEPTH = 2;
  localparam int CREDIT_W = $clog2(RD_DEPTH + 1);
  localparam int IMEM_WORDS = PACKET_W / AXI_S_DATA_W;
  localparam int TMEM_WORDS = TEMPLATE_W / AXI_S_DATA_W;
  localparam int PIPE_LEN = VMEM_RD_LATENCY;
  localparam int IMEM_REGION_W = $clog2(AXI_IMEM_SIZE);
  localparam int DMEM_REGION_W = $clog2(AXI_DMEM_SIZE);
  localparam int VMEM_REGION_W = $clog2(AXI_VMEM_SIZE);
  localparam int TMEM_REGION_W = $clog2(AXI_TMEM_SIZE);
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] MAX_SIZE = 3'($clog2(BEAT_B));
  localparam int BLOCK_W = 12;
  localparam int PORT_IMEM = 0;
  localparam int PORT_DMEM = 1;
  localparam int PORT_VMEM = 2;
  localparam int PORT_TMEM = 3;

  // Values double as the index of the memory port
  typedef enum logic [2:0] {
    TGT_IMEM = 3'd0,
    TGT_DMEM = 3'd1,
    TGT_VMEM = 3'd2,
    TGT_TMEM = 3'd3,
    TGT_NONE = 3'd4
  } target_e;

  typedef struct packed {
    logic                  valid;
    logic [AXI_S_ID_W-1:0] id;
    target_e               target;
    axi_resp_e             resp;
    logic [OFFSET_W-1:0]   offset;
    logic [2:0]            size;
    logic [7:0]            count;
  } burst_t;

  typedef struct packed {
    logic [AXI_S_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
  } addr_beat_t;

  typedef struct packed {
    logic [AXI_S_DATA_W-1:0] data;
    logic [BEAT_B-1:0]       strb;
    logic                    last;
  } wr_beat_t;

  typedef struct packed {
    logic                    valid;
    target_e                 target;
    logic [2:0]              dword;
    logic [BEAT_B-1:0]       lanes;
    logic [AXI_S_ID_W-1:0]   id;
    logic                    last;
    axi_resp_e               resp;
    logic [AXI_S_DATA_W-1:0] data;
  } rd_tag_t;

  typedef struct packed {
    logic [AXI_S_ID_W-1:0]   id;
    logic [AXI_S_DATA_W-1:0] data;
    axi_resp_e               resp;
    logic                    last;
  } rd_rsp_t;

  typedef struct packed {
    logic [AXI_S_ID_W-1:0] id;
    axi_resp_e             resp;
  } wr_rsp_t;

  typedef enum logic [1:0] {
    FL_IDLE,
    FL_READ,
    FL_WAIT,
    FL_WRITE
  } flush_state_e;

  // ===========================================================================
  // Burst decode
  // ===========================================================================

  // Every region is a whole number of 4 KiB blocks and a burst spans at most
  // 2 KiB, so a burst leaves its region only by carrying out of the region's
  // last block
  function automatic logic fits(logic [AXI_ADDR_W-1:0] addr, logic carry,
                                logic [AXI_ADDR_W-1:0] base, int region_w);
    logic [AXI_ADDR_W-1:0] region_mask;
    logic [AXI_ADDR_W-1:0] block_mask;
    region_mask = ~((AXI_ADDR_W'(1) << region_w) - 1'b1);
    block_mask  = ~region_mask & ~AXI_ADDR_W'((1 << BLOCK_W) - 1);
    if ((addr & region_mask) != (base & region_mask)) return 1'b0;
    return !carry || ((addr & block_mask) != block_mask);
  endfunction

  // The whole burst is checked up front, so every beat of a burst that
  // fails shares one response and no beat of it reaches a memory
  function automatic burst_t decode(addr_beat_t ab, logic tmem_present);
    burst_t               result;
    logic   [BLOCK_W-1:0] aligned;
    logic   [BLOCK_W-1:0] span;
    logic   [  BLOCK_W:0] end_in_block;
    logic                 carry;
    logic                 size_ok;
    logic   [        2:0] size;

    size_ok       = (ab.size <= MAX_SIZE);
    size          = size_ok ? ab.size : MAX_SIZE;
    aligned       = ab.addr[BLOCK_W-1:0] & ~BLOCK_W'((1 << size) - 1);
    span          = (BLOCK_W'(ab.len) + 1'b1) << size;
    end_in_block  = {1'b0, aligned} + {1'b0, span} - 1'b1;
    carry         = end_in_block[BLOCK_W];

    result.valid  = 1'b1;
    result.id     = ab.id;
    result.offset = ab.addr[OFFSET_W-1:0];
    result.size   = size;
    result.count  = ab.len;
    result.resp   = AXI_RESP_OKAY;
    result.target = TGT_NONE;

    if (fits(ab.addr, carry, AXI_IMEM_BASE, IMEM_REGION_W)) result.target = TGT_IMEM;
    else if (fits(ab.addr, carry, AXI_DMEM_BASE, DMEM_REGION_W)) result.target = TGT_DMEM;
    else if (fits(ab.addr, carry, AXI_VMEM_BASE, VMEM_REGION_W)) result.target = TGT_VMEM;
    else if (fits(ab.addr, carry, AXI_TMEM_BASE, TMEM_REGION_W)) result.target = TGT_TMEM;

    if (result.target == TGT_NONE) result.resp = AXI_RESP_DECERR;
    else if (ab.burst != BURST_INCR || !size_ok) result.resp = AXI_RESP_SLVERR;
    else if (result.target == TGT_TMEM && !tmem_present) result.resp = AXI_RESP_SLVERR;

    if (result.resp != AXI_RESP_OKAY) result.target = TGT_NONE;
    return result;
  endfunction

  // Byte lanes of the 64-bit bus that one beat moves
  function automatic logic [BEAT_B-1:0] beat_lanes(logic [2:0] low, logic [2:0] size);
    logic [       2:0] top;
    logic [BEAT_B-1:0] lanes;
    top = low | 3'((1 << size) - 1);
    for (int lane = 0; lane < BEAT_B; lane++) begin
      lanes[lane] = (3'(lane) >= low) && (3'(lane) <= top);
    end
    return lanes;
  endfunction

  function automatic logic [OFFSET_W-1:0] next_offset(logic [OFFSET_W-1:0] offset,
                                                      logic [2:0] size);
    logic [OFFSET_W-1:0] step;
    step = OFFSET_W'(1) << size;
    return (offset & ~(step - 1'b1)) + step;
  endfunction

  // Template bytes 48 to 63 have no storage, so beats there skip the port
  function automatic target_e beat_target(target_e target, logic [2:0] dword);
    if (target == TGT_TMEM && dword >= 3'(TMEM_WORDS)) return TGT_NONE;
    return target;
  endfunction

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
  logic [NUM_MEMS-1:0] rd_pick;
  logic [NUM_MEMS-1:0] mem_grant;
  logic [NUM_MEMS-1:0] rd_first_r;
  logic [NUM_MEMS-1:0] rd_first_nxt;
  logic [NUM_MEMS-1:0] waiting_r;
  logic [NUM_MEMS-1:0] waiting_nxt;
  logic [NUM_MEMS-1:0] waiting_rd_r;
  logic [NUM_MEMS-1:0] rd_granted;
  logic [NUM_MEMS-1:0] wr_granted;

  assign mem_grant = {i_tmem_grant, i_vmem_grant, i_dmem_grant, i_imem_grant};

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
  // Read bursts
  // ===========================================================================

  burst_t                 rd_burst_r;
  burst_t                 rd_burst_nxt;
  target_e                rd_target;
  logic                   rd_beat_valid;
  logic                   rd_beat_last;
  logic                   rd_beat_go;
  logic    [CREDIT_W-1:0] rd_credits_used_r;
  logic    [CREDIT_W-1:0] rd_credits_used_nxt;
  logic                   rd_rsp_pop;
  rd_tag_t                rd_tag              [PIPE_LEN+1];
  rd_tag_t                rd_captured         [PIPE_LEN+1];
  rd_tag_t                rd_stage_r          [1:PIPE_LEN];

  // Every beat in flight owns a slot of the response FIFO, so returning
  // data never meets a full FIFO
  assign rd_beat_valid = rd_burst_r.valid && (rd_credits_used_r != CREDIT_W'(RD_DEPTH));
  assign rd_beat_last  = (rd_burst_r.count == '0);
  assign rd_target     = beat_target(rd_burst_r.target, rd_burst_r.offset[5:3]);

  always_comb begin
    rd_want = '0;
    if (rd_beat_valid && rd_target != TGT_NONE) rd_want[rd_target[1:0]] = 1'b1;
  end

  assign rd_beat_go = rd_beat_valid && (rd_target == TGT_NONE || rd_granted[rd_target[1:0]]);
  assign ar_pop     = ar_head_valid && (!rd_burst_r.valid || (rd_beat_go && rd_beat_last));

  always_comb begin
    rd_burst_nxt = rd_burst_r;
    if (rd_beat_go) begin
      rd_burst_nxt.offset = next_offset(rd_burst_r.offset, rd_burst_r.size);
      rd_burst_nxt.count  = rd_burst_r.count - 1'b1;
      if (rd_beat_last) rd_burst_nxt.valid = 1'b0;
    end
    if (ar_pop) rd_burst_nxt = ar_head;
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
    rd_burst_r.id     <= rd_burst_nxt.id;
    rd_burst_r.target <= rd_burst_nxt.target;
    rd_burst_r.resp   <= rd_burst_nxt.resp;
    rd_burst_r.offset <= rd_burst_nxt.offset;
    rd_burst_r.size   <= rd_burst_nxt.size;
    rd_burst_r.count  <= rd_burst_nxt.count;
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

  // Read response FIFO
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

  assign rd_rsp_pop = o_s_rvalid && i_s_rready;
  assign o_s_rid    = rd_rsp_head.id;
  assign o_s_rdata  = rd_rsp_head.data;
  assign o_s_rresp  = rd_rsp_head.resp;
  assign o_s_rlast  = rd_rsp_head.last;

  // ===========================================================================
  // Write bursts
  // ===========================================================================

  burst_t               wr_burst_r;
  burst_t               wr_burst_nxt;
  target_e              wr_target;
  logic                 wr_beat_valid;
  logic                 wr_beat_last;
  logic                 wr_beat_go;
  logic    [BEAT_B-1:0] wr_lanes;
  logic                 wr_rsp_room;
  logic                 wr_direct_rsp;
  logic                 imem_rsp_pending;
  logic                 collect_take;
  logic                 flush_want;
  logic                 b_push;
  wr_rsp_t              b_in;
  wr_rsp_t              b_head;
  logic                 b_fifo_ready;

  assign wr_beat_valid = wr_burst_r.valid && w_head_valid;
  assign wr_beat_last  = (wr_burst_r.count == '0);
  assign wr_target     = beat_target(wr_burst_r.target, wr_burst_r.offset[5:3]);
  assign wr_lanes      = w_head.strb & beat_lanes(wr_burst_r.offset[2:0], wr_burst_r.size);

  // A response that a later packet flush will give must leave first, so a
  // burst that ends here waits for it
  assign wr_rsp_room   = b_fifo_ready && !imem_rsp_pending;
  assign wr_direct_rsp = wr_beat_last && wr_burst_r.target != TGT_IMEM;

  always_comb begin
    wr_want = '0;
    if (wr_beat_valid && wr_target != TGT_NONE && wr_target != TGT_IMEM
        && (!wr_direct_rsp || wr_rsp_room)) begin
      wr_want[wr_target[1:0]] = 1'b1;
    end
    wr_want[PORT_IMEM] = flush_want;
  end

  always_comb begin
    wr_beat_go = 1'b0;
    if (wr_beat_valid) begin
      unique case (wr_target)
        TGT_IMEM: wr_beat_go = collect_take;
        TGT_NONE: wr_beat_go = !wr_direct_rsp || wr_rsp_room;
        default:  wr_beat_go = wr_granted[wr_target[1:0]];
      endcase
    end
  end

  assign w_pop  = wr_beat_go;
  assign aw_pop = aw_head_valid && (!wr_burst_r.valid || (wr_beat_go && wr_beat_last));

  always_comb begin
    wr_burst_nxt = wr_burst_r;
    if (wr_beat_go) begin
      wr_burst_nxt.offset = next_offset(wr_burst_r.offset, wr_burst_r.size);
      wr_burst_nxt.count  = wr_burst_r.count - 1'b1;
      if (wr_beat_last) wr_burst_nxt.valid = 1'b0;
    end
    if (aw_pop) wr_burst_nxt = aw_head;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wr_burst_r.valid <= 1'b0;
    else wr_burst_r.valid <= wr_burst_nxt.valid;
  end

  always_ff @(posedge i_clk) begin
    wr_burst_r.id     <= wr_burst_nxt.id;
    wr_burst_r.target <= wr_burst_nxt.target;
    wr_burst_r.resp   <= wr_burst_nxt.resp;
    wr_burst_r.offset <= wr_burst_nxt.offset;
    wr_burst_r.size   <= wr_burst_nxt.size;
    wr_burst_r.count  <= wr_burst_nxt.count;
  end

  // ===========================================================================
  // IMEM packet collect and flush
  // ===========================================================================

  // The IMEM macros have no write mask. Beats are gathered into a packet
  // buffer, a complete packet is written at once, and a partial packet is
  // read, merged and written back by the flush stage.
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

  assign handover = collect_valid_r && collect_closed_r && flush_state_r == FL_IDLE;
  assign collect_take = !collect_valid_r || !collect_closed_r || handover;

  assign beat_closes = wr_beat_last || (next_offset(
      wr_burst_r.offset, wr_burst_r.size
  ) >> 5) != (wr_burst_r.offset >> 5);

  always_comb begin
    beat_mask                                        = '0;
    beat_mask[BEAT_B*wr_burst_r.offset[4:3]+:BEAT_B] = wr_lanes;
    beat_bits                                        = {IMEM_WORDS{w_head.data}};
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

    if (wr_beat_go && wr_target == TGT_IMEM) begin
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
      collect_packet_nxt = wr_burst_r.offset[PC_W+4:5];
      collect_rsp_nxt    = wr_beat_last;
      collect_b_nxt      = '{id: wr_burst_r.id, resp: AXI_RESP_OKAY};
    end
  end

  assign flush_read_due = (flush_state_r == FL_WAIT) && (flush_wait_r == '0);
  assign flush_done     = (flush_state_r == FL_WRITE) && wr_granted[PORT_IMEM];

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
        if (wr_granted[PORT_IMEM]) begin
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

  assign imem_rsp_pending = (collect_valid_r && collect_rsp_r)
      || (flush_state_r != FL_IDLE && flush_rsp_r);

  assign flush_want = (flush_state_r == FL_READ)
      || (flush_state_r == FL_WRITE && (!flush_rsp_r || b_fifo_ready));

  // ===========================================================================
  // Write responses
  // ===========================================================================

  always_comb begin
    b_push = 1'b0;
    b_in   = '{id: wr_burst_r.id, resp: wr_burst_r.resp};
    if (flush_done && flush_rsp_r) begin
      b_push = 1'b1;
      b_in   = flush_b_r;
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

  assign o_s_bid   = b_head.id;
  assign o_s_bresp = b_head.resp;

  // ===========================================================================
  // Memory requests
  // ===========================================================================

  // Write data is zero in a read request, so that a waiting request holds
  // every bit still
  always_comb begin
    o_imem_req.valid  = rd_want[PORT_IMEM] || wr_want[PORT_IMEM];
    o_imem_req.write  = !rd_pick[PORT_IMEM] && flush_state_r == FL_WRITE;
    o_imem_req.packet = rd_pick[PORT_IMEM] ? rd_burst_r.offset[PC_W+4:5] : flush_packet_r;
    o_imem_req.wdata  = o_imem_req.write ? flush_data_r : '0;
    o_imem_req.wbe    = o_imem_req.write ? '1 : '0;

    o_dmem_req.valid  = rd_want[PORT_DMEM] || wr_want[PORT_DMEM];
    o_dmem_req.write  = !rd_pick[PORT_DMEM];
    o_dmem_req.line   = wr_burst_r.offset[DMEM_ADDR_W-1:5];
    if (rd_pick[PORT_DMEM]) o_dmem_req.line = rd_burst_r.offset[DMEM_ADDR_W-1:5];
    o_dmem_req.wdata = o_dmem_req.write ? {(DMEM_LINE_W / AXI_S_DATA_W) {w_head.data}} : '0;
    o_dmem_req.wbe   = '0;
    if (o_dmem_req.write) o_dmem_req.wbe[BEAT_B*wr_burst_r.offset[4:3]+:BEAT_B] = wr_lanes;

    o_vmem_req.valid = rd_want[PORT_VMEM] || wr_want[PORT_VMEM];
    o_vmem_req.write = !rd_pick[PORT_VMEM];
    o_vmem_req.line  = wr_burst_r.offset[VMEM_ADDR_W-1:6];
    if (rd_pick[PORT_VMEM]) o_vmem_req.line = rd_burst_r.offset[VMEM_ADDR_W-1:6];
    o_vmem_req.wdata = o_vmem_req.write ? {(512 / AXI_S_DATA_W) {w_head.data}} : '0;
    o_vmem_req.wbe   = '0;
    if (o_vmem_req.write) o_vmem_req.wbe[BEAT_B*wr_burst_r.offset[5:3]+:BEAT_B] = wr_lanes;

    o_tmem_req.valid = rd_want[PORT_TMEM] || wr_want[PORT_TMEM];
    o_tmem_req.write = !rd_pick[PORT_TMEM];
    o_tmem_req.index = rd_pick[PORT_TMEM] ? rd_burst_r.offset[11:6] : wr_burst_r.offset[11:6];
    o_tmem_req.wdata = o_tmem_req.write ? {TMEM_WORDS{w_head.data}} : '0;
    o_tmem_req.wbe   = '0;
    for (int word = 0; word < TMEM_WORDS; word++) begin
      if (o_tmem_req.write && wr_burst_r.offset[5:3] == 3'(word))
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

  // Subordinate side
  a_b_held :
  assert property (o_s_bvalid && !i_s_bready |=> o_s_bvalid && $stable({o_s_bid, o_s_bresp}));

  a_r_held :
  assert property (o_s_rvalid && !i_s_rready |=> o_s_rvalid && $stable(
      {o_s_rid, o_s_rdata, o_s_rresp, o_s_rlast}
  ));

  a_wlast_matches :
  assert property (wr_beat_go |-> w_head.last == wr_beat_last);

  a_resp_fifo_room :
  assert property (rd_captured[PIPE_LEN].valid |-> rd_rsp_ready);

  a_b_fifo_room :
  assert property (b_push |-> b_fifo_ready);

  a_one_b_push :
  assert property (!(flush_done && flush_rsp_r && wr_beat_go && wr_direct_rsp));

  a_collect_same_packet :
  assert property (wr_beat_go && wr_target == TGT_IMEM && collect_valid_r && !collect_closed_r
                   |-> collect_packet_r == wr_burst_r.offset[PC_W+4:5]);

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

  // Each memory returns data exactly when a read of this block is due
  a_imem_rvalid_expected :
  assert property (i_imem_rvalid == ((rd_tag[IMEM_RD_LATENCY].valid
                                      && rd_tag[IMEM_RD_LATENCY].target == TGT_IMEM)
                                     || flush_read_due));

  a_dmem_rvalid_expected :
  assert property (i_dmem_rvalid == (rd_tag[DMEM_RD_LATENCY].valid
                                     && rd_tag[DMEM_RD_LATENCY].target == TGT_DMEM));

  a_vmem_rvalid_expected :
  assert property (i_vmem_rvalid == (rd_tag[VMEM_RD_LATENCY].valid
                                     && rd_tag[VMEM_RD_LATENCY].target == TGT_VMEM));

  a_tmem_rvalid_expected :
  assert property (i_tmem_rvalid == (rd_tag[TMEM_RD_LATENCY].valid
                                     && rd_tag[TMEM_RD_LATENCY].target == TGT_TMEM));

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
  assign r_last_take = rd_rsp_pop && o_s_rlast;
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
