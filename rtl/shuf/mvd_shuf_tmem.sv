// -----------------------------------------------------------------------------
// mvd_shuf_tmem.sv
// Template memory with two read and two write ports
// -----------------------------------------------------------------------------

module mvd_shuf_tmem
  import mvd_pkg::*;
#(
    localparam int INDEX_W = $clog2(TEMPLATE_COUNT),
    localparam int BYTES_T = TEMPLATE_W / 8
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Core reads (age 1), data in the next cycle
    input  logic                       i_read       [2],
    input  logic      [   INDEX_W-1:0] i_read_index [2],
    output logic      [TEMPLATE_W-1:0] o_read_data  [2],
    // Core writes (age 4, kill applied)
    input  logic                       i_write      [2],
    input  logic      [   INDEX_W-1:0] i_write_index[2],
    input  logic      [TEMPLATE_W-1:0] i_write_data [2],
    // A template write at age 1 to 3
    input  logic                       i_write_block,
    // AXI subordinate port
    input  tmem_req_t                  i_tmem_req,
    output logic                       o_tmem_grant,
    output logic                       o_tmem_rvalid,
    output logic      [TEMPLATE_W-1:0] o_tmem_rdata
);

  typedef struct packed {
    logic                  port;
    logic [INDEX_W-1:0]    index;
    logic [TEMPLATE_W-1:0] wdata;
    logic [BYTES_T-1:0]    wbe;
  } merge_t;

  // ===========================================================================
  // Port arbitration
  // ===========================================================================

  logic                    axi_port;
  logic                    axi_port_ok;
  logic                    axi_read_ok;
  logic                    axi_write_ok;
  logic                    axi_go;
  logic                    axi_read_go;
  logic                    axi_write_go;
  logic                    merge_valid_r;
  merge_t                  merge_r;
  logic   [TEMPLATE_W-1:0] merged;
  logic                    port_read     [  2];
  logic   [   INDEX_W-1:0] port_index    [  2];
  logic                    rd_pipe_r     [1:2];
  logic                    rd_port_r;

  // The core owns each port first. An AXI request takes port 0 when V0 does
  // not shuffle, else port 1.
  assign axi_port = i_read[0];
  assign axi_port_ok = !i_read[0] || !i_read[1];

  // A write is merged and written back in the next cycle. It waits while a
  // template write is at age 1 to 3, because that write commits in the
  // write-back cycle or has read the template it merges into. Nothing is
  // granted in reset, so a granted write always lands.
  assign axi_read_ok = axi_port_ok;
  assign axi_write_ok = axi_port_ok && !i_write_block;

  assign axi_go = i_rst_n && i_tmem_req.valid && (i_tmem_req.write ? axi_write_ok : axi_read_ok);
  assign axi_read_go = axi_go && !i_tmem_req.write;
  assign axi_write_go = axi_go && i_tmem_req.write;
  assign o_tmem_grant = axi_go;

  for (genvar port = 0; port < 2; port++) begin : g_port_use
    logic axi_here;

    assign axi_here         = axi_go && (axi_port == 1'(port));
    assign port_read[port]  = i_read[port] || axi_here;
    assign port_index[port] = i_read[port] ? i_read_index[port] : i_tmem_req.index;
  end

  // ===========================================================================
  // Write sets
  // ===========================================================================

  logic                  set_we   [2];
  logic [   INDEX_W-1:0] set_waddr[2];
  logic [TEMPLATE_W-1:0] set_wdata[2];

  // A merged AXI write goes to both sets. The grant rule keeps it apart from
  // core writes.
  for (genvar set = 0; set < 2; set++) begin : g_set
    assign set_we[set]    = i_write[set] || merge_valid_r;
    assign set_waddr[set] = i_write[set] ? i_write_index[set] : merge_r.index;
    assign set_wdata[set] = i_write[set] ? i_write_data[set] : merged;
  end

  // ===========================================================================
  // Live-value table
  // ===========================================================================

  logic [TEMPLATE_COUNT-1:0] live_r;

  // Each bit names the write set that holds the newest copy of a template.
  // The table belongs to the stored templates, which a reset keeps, so it has
  // no reset. Every write defines its bit, and a merged AXI write leaves both
  // sets equal. When both slots write one template in a packet, V1's copy is
  // kept.
  always_ff @(posedge i_clk) begin
    if (merge_valid_r) begin
      live_r[merge_r.index] <= 1'b0;
    end else if (i_write[1]) begin
      live_r[i_write_index[1]] <= 1'b1;
      if (i_write[0] && i_write_index[0] != i_write_index[1]) live_r[i_write_index[0]] <= 1'b0;
    end else if (i_write[0]) begin
      live_r[i_write_index[0]] <= 1'b0;
    end
  end

  // ===========================================================================
  // Banks
  // ===========================================================================

  // Bank [set][port] is written by slot set and read by port, which gives two
  // core writes and two core reads a cycle
  logic [TEMPLATE_W-1:0] bank_rdata[2] [2];
  logic [TEMPLATE_W-1:0] fwd_data_r[2];
  logic                  fwd_hit_r [2] [2];
  logic                  live_sel_r[2];
  logic [TEMPLATE_W-1:0] port_data [2];

  for (genvar set = 0; set < 2; set++) begin : g_bank_set
    for (genvar port = 0; port < 2; port++) begin : g_bank_port
      mvd_ram_1r1w #(
          .DEPTH(TEMPLATE_COUNT),
          .WIDTH(TEMPLATE_W)
      ) u_bank (
          .i_clk  (i_clk),
          .i_we   (set_we[set]),
          .i_waddr(set_waddr[set]),
          .i_wdata(set_wdata[set]),
          .i_re   (port_read[port]),
          .i_raddr(port_index[port]),
          .o_rdata(bank_rdata[set][port])
      );
    end
  end

  // A read of a template written on the same edge is undefined in the macro,
  // so the written value is forwarded instead. The table select is forwarded
  // in the same way.
  always_ff @(posedge i_clk) begin
    for (int set = 0; set < 2; set++) begin
      if (set_we[set]) fwd_data_r[set] <= set_wdata[set];
    end
  end

  for (genvar port = 0; port < 2; port++) begin : g_read
    logic hit  [2];
    logic live;

    for (genvar set = 0; set < 2; set++) begin : g_hit
      assign hit[set] = set_we[set] && set_waddr[set] == port_index[port];
    end

    always_comb begin
      if (i_write[1] && hit[1]) live = 1'b1;
      else if (i_write[0] && hit[0]) live = 1'b0;
      else live = live_r[port_index[port]];
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        fwd_hit_r[0][port] <= 1'b0;
        fwd_hit_r[1][port] <= 1'b0;
        live_sel_r[port]   <= 1'b0;
      end else if (port_read[port]) begin
        fwd_hit_r[0][port] <= hit[0];
        fwd_hit_r[1][port] <= hit[1];
        live_sel_r[port]   <= live;
      end
    end

    always_comb begin
      logic [TEMPLATE_W-1:0] set_data[2];
      for (int set = 0; set < 2; set++) begin
        set_data[set] = fwd_hit_r[set][port] ? fwd_data_r[set] : bank_rdata[set][port];
      end
      port_data[port] = live_sel_r[port] ? set_data[1] : set_data[0];
    end

    assign o_read_data[port] = port_data[port];
  end

  // ===========================================================================
  // AXI write merge
  // ===========================================================================

  // The macros have no byte mask, so an AXI write reads its template at the
  // grant, merges its bytes and writes all four banks in the next cycle

  logic [TEMPLATE_W-1:0] merge_base;

  assign merge_base = port_data[merge_r.port];

  always_comb begin
    merged = merge_base;
    for (int byte_index = 0; byte_index < BYTES_T; byte_index++) begin
      if (merge_r.wbe[byte_index]) merged[8*byte_index+:8] = merge_r.wdata[8*byte_index+:8];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) merge_valid_r <= 1'b0;
    else merge_valid_r <= axi_write_go;
  end

  always_ff @(posedge i_clk) begin
    if (axi_write_go) begin
      merge_r.port  <= axi_port;
      merge_r.index <= i_tmem_req.index;
      merge_r.wdata <= i_tmem_req.wdata;
      merge_r.wbe   <= i_tmem_req.wbe;
    end
  end

  // ===========================================================================
  // AXI read return
  // ===========================================================================

  logic [TEMPLATE_W-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pipe_r[1] <= 1'b0;
      rd_pipe_r[2] <= 1'b0;
    end else begin
      rd_pipe_r[1] <= axi_read_go;
      rd_pipe_r[2] <= rd_pipe_r[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (axi_read_go) rd_port_r <= axi_port;
    if (rd_pipe_r[1]) rdata_r <= port_data[rd_port_r];
  end

  assign o_tmem_rvalid = rd_pipe_r[2] && i_rst_n;
  assign o_tmem_rdata  = rdata_r;

  // Sequence and implication operators are outside the proof front end
`ifndef FORMAL

  // ===========================================================================
  // Assertions
  // ===========================================================================

  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_merge_alone :
  assert property (merge_valid_r |-> !i_write[0] && !i_write[1]);

  a_grant_needs_request :
  assert property (o_tmem_grant |-> i_tmem_req.valid);

  a_port_free :
  assert property (axi_go |-> !i_read[axi_port]);

  a_rvalid_latency :
  assert property (axi_read_go |-> ##TMEM_RD_LATENCY o_tmem_rvalid);

  a_rvalid_only_after_read :
  assert property (o_tmem_rvalid |-> $past(axi_read_go, TMEM_RD_LATENCY));

  // Checked in reset too, because no port may answer while it is held
  a_no_rvalid_in_reset :
  assert property (disable iff (1'b0) !i_rst_n |-> !o_tmem_rvalid);

`endif

endmodule
