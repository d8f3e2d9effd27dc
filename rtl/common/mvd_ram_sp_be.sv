// -----------------------------------------------------------------------------
// mvd_ram_sp_be.sv
// Single-port RAM with byte writes over fakeregfile macros
// -----------------------------------------------------------------------------

// Read data appears on o_rdata in the cycle after a read and holds through
// idle cycles and writes. Only the register file macros have a write mask, so
// the array is tiled from them and each access uses either the read or the
// write port, never both.
module mvd_ram_sp_be
  import mvd_ram_pkg::*;
#(
    parameter  int DEPTH       = 1024,
    parameter  int WIDTH       = 256,
    parameter  bit FORCE_FLOPS = 1'b0,
    localparam int BYTES       = WIDTH / 8,
    localparam int ADDR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ BYTES-1:0] i_be,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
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
      if (i_en && i_we) begin
        for (int b = 0; b < BYTES; b++) begin
          if (i_be[b]) mem_r[i_addr][8*b+:8] <= i_wdata[8*b+:8];
        end
      end
      if (i_en && !i_we) rdata_r <= mem_r[i_addr];
    end

    assign o_rdata = rdata_r;
  end else begin : g_macros
    // Macro tiling
    logic [COLS*M_WIDTH-1:0] wdata_pad;
    logic [COLS*M_WIDTH-1:0] wmask_pad;
    logic [COLS*M_WIDTH-1:0] rdata_row    [ROWS];
    logic [    M_ADDR_W-1:0] macro_addr;
    logic [        ROWS-1:0] row_we;
    logic [        ROWS-1:0] row_re;
    logic [COLS*M_WIDTH-1:0] unused_rdata;

    // Zero-extend data, mask and address to the macro grid
    always_comb begin
      wdata_pad            = '0;
      wdata_pad[WIDTH-1:0] = i_wdata;
      wmask_pad            = '0;
      for (int b = 0; b < BYTES; b++) wmask_pad[8*b+:8] = {8{i_be[b]}};
      macro_addr            = '0;
      macro_addr[LOW_W-1:0] = i_addr[LOW_W-1:0];
    end

    if (ROWS == 1) begin : g_one_row
      assign row_we       = i_en && i_we;
      assign row_re       = i_en && !i_we;
      assign o_rdata      = rdata_row[0][WIDTH-1:0];
      assign unused_rdata = rdata_row[0];
    end else begin : g_rows
      logic [       ROW_W-1:0] row;
      logic [       ROW_W-1:0] row_r;
      logic [COLS*M_WIDTH-1:0] rdata_sel;

      assign row = i_addr[ADDR_W-1:M_ADDR_W];

      // Row select for the read mux. It steers data only and is loaded on
      // every read, so it needs no reset.
      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) row_r <= row;
      end

      for (genvar r = 0; r < ROWS; r++) begin : g_enable
        assign row_we[r] = i_en && i_we && (row == ROW_W'(r));
        assign row_re[r] = i_en && !i_we && (row == ROW_W'(r));
      end

      assign rdata_sel    = rdata_row[row_r];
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
            .i_waddr(macro_addr),
            .i_wdata(wdata_pad[c*M_WIDTH+:M_WIDTH]),
            .i_wmask(wmask_pad[c*M_WIDTH+:M_WIDTH]),
            .i_re   (row_re[r]),
            .i_raddr(macro_addr),
            .o_rdata(rdata_row[r][c*M_WIDTH+:M_WIDTH])
        );
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // The wrapper has no reset, so the enable check starts once the enable has
  // been known for a cycle.
  a_en_known :
  assert property (@(posedge i_clk) !$isunknown($past(i_en)) |-> !$isunknown(i_en));

  a_access_known :
  assert property (@(posedge i_clk) i_en |-> !$isunknown({i_we, i_addr}));

  a_be_known :
  assert property (@(posedge i_clk) i_en && i_we |-> !$isunknown(i_be));

  if (DEPTH < 2 ** ADDR_W) begin : g_range
    a_addr_range :
    assert property (@(posedge i_clk) i_en |-> i_addr < ADDR_W'(DEPTH));
  end

  if (WIDTH % 8 != 0) begin : g_bad_width
    $error("mvd_ram_sp_be: WIDTH must be whole bytes");
  end

endmodule
