// -----------------------------------------------------------------------------
// mvd_ram_1r1w.sv
// 1R1W RAM over flops or tiled fakeregfile macros
// -----------------------------------------------------------------------------

// Read data appears on o_rdata in the cycle after a read and holds through
// idle cycles. A read of the word written on the same edge is undefined. Any
// output register stage belongs to the caller.
module mvd_ram_1r1w
  import mvd_ram_pkg::*;
#(
    parameter  int DEPTH       = 128,
    parameter  int WIDTH       = 64,
    parameter  bit FORCE_FLOPS = 1'b0,
    localparam int ADDR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  // ---------------------------------------------------------------------------
  // Tiling
  // ---------------------------------------------------------------------------

  localparam bit REGFILE = 1'b1;
  localparam bit USE_FLOPS = FORCE_FLOPS || (DEPTH * WIDTH <= FLOP_LIMIT_BITS);
  localparam int MACRO = best_macro(REGFILE, DEPTH, WIDTH);
  localparam int M_DEPTH = macro_field(REGFILE, MACRO, FIELD_DEPTH);
  localparam int M_WIDTH = macro_field(REGFILE, MACRO, FIELD_WIDTH);
  localparam int M_ADDR_W = $clog2(M_DEPTH);
  localparam int ROWS = (DEPTH + M_DEPTH - 1) / M_DEPTH;
  localparam int COLS = (WIDTH + M_WIDTH - 1) / M_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int LOW_W = (ADDR_W < M_ADDR_W) ? ADDR_W : M_ADDR_W;

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  // Flop array
  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem_r   [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) mem_r[i_waddr] <= i_wdata;
      if (i_re) rdata_r <= mem_r[i_raddr];
    end

    assign o_rdata = rdata_r;
  end else begin : g_macros
    // Macro tiling
    logic [COLS*M_WIDTH-1:0] wdata_pad;
    logic [COLS*M_WIDTH-1:0] rdata_row    [ROWS];
    logic [    M_ADDR_W-1:0] macro_waddr;
    logic [    M_ADDR_W-1:0] macro_raddr;
    logic [        ROWS-1:0] row_we;
    logic [        ROWS-1:0] row_re;
    logic [COLS*M_WIDTH-1:0] unused_rdata;

    // Zero-extend data and addresses to the macro grid
    always_comb begin
      wdata_pad              = '0;
      wdata_pad[WIDTH-1:0]   = i_wdata;
      macro_waddr            = '0;
      macro_waddr[LOW_W-1:0] = i_waddr[LOW_W-1:0];
      macro_raddr            = '0;
      macro_raddr[LOW_W-1:0] = i_raddr[LOW_W-1:0];
    end

    if (ROWS == 1) begin : g_one_row
      assign row_we       = i_we;
      assign row_re       = i_re;
      assign o_rdata      = rdata_row[0][WIDTH-1:0];
      assign unused_rdata = rdata_row[0];
    end else begin : g_rows
      logic [       ROW_W-1:0] write_row;
      logic [       ROW_W-1:0] read_row;
      logic [       ROW_W-1:0] read_row_r;
      logic [COLS*M_WIDTH-1:0] rdata_sel;

      assign write_row = i_waddr[ADDR_W-1:M_ADDR_W];
      assign read_row  = i_raddr[ADDR_W-1:M_ADDR_W];

      // Row select for the read mux. It steers data only and is loaded on
      // every read, so it needs no reset.
      always_ff @(posedge i_clk) begin
        if (i_re) read_row_r <= read_row;
      end

      for (genvar r = 0; r < ROWS; r++) begin : g_enable
        assign row_we[r] = i_we && (write_row == ROW_W'(r));
        assign row_re[r] = i_re && (read_row == ROW_W'(r));
      end

      assign rdata_sel    = rdata_row[read_row_r];
      assign o_rdata      = rdata_sel[WIDTH-1:0];
      assign unused_rdata = rdata_sel;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        mvd_ram_1r1w_tile #(
            .DEPTH(M_DEPTH),
            .WIDTH(M_WIDTH)
        ) u_tile (
            .i_clk  (i_clk),
            .i_we   (row_we[r]),
            .i_waddr(macro_waddr),
            .i_wdata(wdata_pad[c*M_WIDTH+:M_WIDTH]),
            .i_wmask('1),
            .i_re   (row_re[r]),
            .i_raddr(macro_raddr),
            .o_rdata(rdata_row[r][c*M_WIDTH+:M_WIDTH])
        );
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // No reset here: the enable checks start once an enable has been known
  a_we_known :
  assert property (@(posedge i_clk) !$isunknown($past(i_we)) |-> !$isunknown(i_we));

  a_re_known :
  assert property (@(posedge i_clk) !$isunknown($past(i_re)) |-> !$isunknown(i_re));

  a_waddr_known :
  assert property (@(posedge i_clk) i_we |-> !$isunknown(i_waddr));

  a_raddr_known :
  assert property (@(posedge i_clk) i_re |-> !$isunknown(i_raddr));

  if (DEPTH < 2 ** ADDR_W) begin : g_range
    a_waddr_range :
    assert property (@(posedge i_clk) i_we |-> i_waddr < ADDR_W'(DEPTH));

    a_raddr_range :
    assert property (@(posedge i_clk) i_re |-> i_raddr < ADDR_W'(DEPTH));
  end

endmodule
