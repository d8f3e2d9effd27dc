// -----------------------------------------------------------------------------
// tb_axi_memory.sv : behavioral AXI4 memory for the manager port
// -----------------------------------------------------------------------------

module tb_axi_memory #(
    parameter int DATA_W = 256,
    parameter int ID_W   = 4
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_requests_allowed,
    input  logic [    ID_W-1:0] i_awid,
    input  logic [        31:0] i_awaddr,
    input  logic [         7:0] i_awlen,
    input  logic [         2:0] i_awsize,
    input  logic [         1:0] i_awburst,
    input  logic                i_awvalid,
    output logic                o_awready,
    input  logic [  DATA_W-1:0] i_wdata,
    input  logic [DATA_W/8-1:0] i_wstrb,
    input  logic                i_wlast,
    input  logic                i_wvalid,
    output logic                o_wready,
    output logic [    ID_W-1:0] o_bid,
    output logic [         1:0] o_bresp,
    output logic                o_bvalid,
    input  logic                i_bready,
    input  logic [    ID_W-1:0] i_arid,
    input  logic [        31:0] i_araddr,
    input  logic [         7:0] i_arlen,
    input  logic [         2:0] i_arsize,
    input  logic [         1:0] i_arburst,
    input  logic                i_arvalid,
    output logic                o_arready,
    output logic [    ID_W-1:0] o_rid,
    output logic [  DATA_W-1:0] o_rdata,
    output logic [         1:0] o_rresp,
    output logic                o_rlast,
    output logic                o_rvalid,
    input  logic                i_rready
);

  localparam int BYTES = DATA_W / 8;

  typedef struct packed {
    logic [ID_W-1:0] id;
    logic [31:0]     addr;
    logic [7:0]      len;
  } burst_t;

  logic   [     7:0] memory       [longint unsigned];

  burst_t            write_bursts [$];
  burst_t            read_bursts  [$];
  logic   [ID_W-1:0] write_done   [$];
  int                write_beat_r;
  int                read_beat_r;

  // Full-rate acceptance on every request channel
  assign o_awready = 1'b1;
  assign o_wready  = 1'b1;
  assign o_arready = 1'b1;

  // ===========================================================================
  // Requests
  // ===========================================================================

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_bursts.delete();
      read_bursts.delete();
      write_done.delete();
      write_beat_r <= 0;
    end else begin
      if (!i_requests_allowed && (i_awvalid || i_wvalid || i_arvalid))
        $error(
            "AXI manager: request while the DMA is not built (aw %0b w %0b ar %0b)",
            i_awvalid,
            i_wvalid,
            i_arvalid
        );

      if (i_awvalid) write_bursts.push_back('{id: i_awid, addr: i_awaddr, len: i_awlen});
      if (i_arvalid) read_bursts.push_back('{id: i_arid, addr: i_araddr, len: i_arlen});

      if (i_wvalid) begin
        if (write_bursts.size() == 0) begin
          $error("AXI manager: write data ahead of its address");
        end else begin
          for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
            longint unsigned address;
            address = longint'(write_bursts[0].addr) + longint'(write_beat_r * BYTES)
                + longint'(byte_index);
            if (i_wstrb[byte_index]) memory[address] = i_wdata[8*byte_index+:8];
          end
          if (i_wlast != (write_beat_r == int'(write_bursts[0].len)))
            $error(
                "AXI manager: WLAST %0b on beat %0d of %0d",
                i_wlast,
                write_beat_r,
                int'(write_bursts[0].len) + 1
            );
          if (i_wlast) begin
            write_done.push_back(write_bursts[0].id);
            void'(write_bursts.pop_front());
            write_beat_r <= 0;
          end else begin
            write_beat_r <= write_beat_r + 1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Responses
  // ===========================================================================

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_bvalid <= 1'b0;
      o_bid    <= '0;
      o_bresp  <= '0;
    end else if (!o_bvalid || i_bready) begin
      o_bvalid <= write_done.size() != 0;
      if (write_done.size() != 0) o_bid <= write_done.pop_front();
      o_bresp <= 2'b00;
    end
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rvalid    <= 1'b0;
      o_rid       <= '0;
      o_rdata     <= '0;
      o_rresp     <= '0;
      o_rlast     <= 1'b0;
      read_beat_r <= 0;
    end else if (!o_rvalid || i_rready) begin
      o_rvalid <= read_bursts.size() != 0;
      if (read_bursts.size() != 0) begin
        o_rid   <= read_bursts[0].id;
        o_rresp <= 2'b00;
        o_rlast <= read_beat_r == int'(read_bursts[0].len);
        for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
          longint unsigned address;
          address = longint'(read_bursts[0].addr) + longint'(read_beat_r * BYTES)
              + longint'(byte_index);
          o_rdata[8*byte_index+:8] <= memory.exists(address) ? memory[address] : 8'h00;
        end
        if (read_beat_r == int'(read_bursts[0].len)) begin
          void'(read_bursts.pop_front());
          read_beat_r <= 0;
        end else begin
          read_beat_r <= read_beat_r + 1;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  aw_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_awvalid, i_wvalid, i_arvalid, i_bready, i_rready}
  ));
  aw_incr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_awvalid |-> i_awburst == 2'b01 && i_awsize == 3'($clog2(
      BYTES
  )));
  ar_incr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_arvalid |-> i_arburst == 2'b01 && i_arsize == 3'($clog2(
      BYTES
  )));

endmodule
