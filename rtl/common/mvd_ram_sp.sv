// -----------------------------------------------------------------------------
// mvd_ram_sp.sv
// Single-port RAM over flops or tiled fakeram7 macros
// -----------------------------------------------------------------------------

// Read data appears on o_rdata in the cycle after a read and holds through
// idle cycles. After a write it is undefined. Any output register stage
// belongs to the caller.
module mvd_ram_sp #(
    parameter  int DEPTH       = 256,
    parameter  int WIDTH       = 32,
    parameter  bit FORCE_FLOPS = 1'b0,
    localparam int ADDR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // ---------------------------------------------------------------------------
  // Macro table
  // ---------------------------------------------------------------------------

  // Footprints in nm are taken from the macros' LEF. Each tiling is costed
  // with a 2 um halo around every macro, so a small array is not spread over
  // many small macros.
  localparam int NUM_MACROS = 9;
  localparam int FLOP_LIMIT_BITS = 4096;
  localparam int HALO_NM = 2000;

  // verilog_format: off
  localparam int MACROS[NUM_MACROS][4] = '{
      //  depth  width  x (nm)  y (nm)
      '{  2048,    39,  20330, 166600},  // fakeram7_2048x39
      '{   256,   256,  33250,  84000},  // fakeram7_256x256
      '{   256,    32,   8360,  42000},  // fakeram7_256x32
      '{   256,    34,   8930,  42000},  // fakeram7_256x34
      '{   128,    64,  16720,  21600},  // fakeram7_128x64
      '{    64,   256,  33250,  46800},  // fakeram7_64x256
      '{    64,    21,   5510,  11200},  // fakeram7_64x21
      '{    64,    25,  13110,   6000},  // fakeram7_64x25
      '{    64,    28,  14630,   6000}   // fakeram7_64x28
  };
  // verilog_format: on

  localparam logic [1:0] FIELD_DEPTH = 2'd0;
  localparam logic [1:0] FIELD_WIDTH = 2'd1;
  localparam logic [1:0] FIELD_X_NM = 2'd2;
  localparam logic [1:0] FIELD_Y_NM = 2'd3;

  // The row is found by comparison, which keeps lint from flagging the unused
  // upper bits of an int index
  function automatic int macro_field(int index, logic [1:0] field);
    int value = 0;
    for (int row = 0; row < NUM_MACROS; row++) begin
      if (row == index) value = MACROS[row][field];
    end
    return value;
  endfunction

  // Area of the tiling in units of 0.01 um2, halo included
  function automatic int tiling_cost(int index);
    int rows = (DEPTH + macro_field(index, FIELD_DEPTH) - 1) / macro_field(index, FIELD_DEPTH);
    int cols = (WIDTH + macro_field(index, FIELD_WIDTH) - 1) / macro_field(index, FIELD_WIDTH);
    int x = (macro_field(index, FIELD_X_NM) + 2 * HALO_NM) / 100;
    int y = (macro_field(index, FIELD_Y_NM) + 2 * HALO_NM) / 100;
    return rows * cols * x * y;
  endfunction

  function automatic int best_macro();
    int best = 0;
    for (int index = 1; index < NUM_MACROS; index++) begin
      if (tiling_cost(index) < tiling_cost(best)) best = index;
    end
    return best;
  endfunction

  localparam bit USE_FLOPS = FORCE_FLOPS || (DEPTH * WIDTH <= FLOP_LIMIT_BITS);
  localparam int MACRO = best_macro();
  localparam int M_DEPTH = macro_field(MACRO, FIELD_DEPTH);
  localparam int M_WIDTH = macro_field(MACRO, FIELD_WIDTH);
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
      if (i_en && i_we) mem_r[i_addr] <= i_wdata;
      if (i_en && !i_we) rdata_r <= mem_r[i_addr];
    end

    assign o_rdata = rdata_r;
  end else begin : g_macros
    // Macro tiling
    logic [COLS*M_WIDTH-1:0] wdata_pad;
    logic [COLS*M_WIDTH-1:0] rdata_row    [ROWS];
    logic [    M_ADDR_W-1:0] macro_addr;
    logic [        ROWS-1:0] row_ce;
    logic [COLS*M_WIDTH-1:0] unused_rdata;

    // Zero-extend data and address to the macro grid
    always_comb begin
      wdata_pad             = '0;
      wdata_pad[WIDTH-1:0]  = i_wdata;
      macro_addr            = '0;
      macro_addr[LOW_W-1:0] = i_addr[LOW_W-1:0];
    end

    if (ROWS == 1) begin : g_one_row
      assign row_ce       = i_en;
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

      for (genvar r = 0; r < ROWS; r++) begin : g_ce
        assign row_ce[r] = i_en && (row == ROW_W'(r));
      end

      assign rdata_sel    = rdata_row[row_r];
      assign o_rdata      = rdata_sel[WIDTH-1:0];
      assign unused_rdata = rdata_sel;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        mvd_ram_sp_tile #(
            .DEPTH(M_DEPTH),
            .WIDTH(M_WIDTH)
        ) u_tile (
            .i_clk  (i_clk),
            .i_ce   (row_ce[r]),
            .i_we   (i_we),
            .i_addr (macro_addr),
            .i_wdata(wdata_pad[c*M_WIDTH+:M_WIDTH]),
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

  if (DEPTH < 2 ** ADDR_W) begin : g_range
    a_addr_range :
    assert property (@(posedge i_clk) i_en |-> i_addr < ADDR_W'(DEPTH));
  end

endmodule
