// -----------------------------------------------------------------------------
// mvd_ram_pkg.sv
// Macro table and tiling choice of the RAM wrappers
// -----------------------------------------------------------------------------

package mvd_ram_pkg;

  // ===========================================================================
  // Macro tables
  // ===========================================================================

  // Footprints in nm are taken from the macros' LEF. Each tiling is costed
  // with a 2 um halo around every macro, so a small array is not spread over
  // many small macros.
  localparam int FLOP_LIMIT_BITS = 4096;
  localparam int HALO_NM = 2000;
  localparam int SP_MACROS = 9;
  localparam int RF_MACROS = 3;

  // verilog_format: off
  localparam int SP_TABLE[SP_MACROS][4] = '{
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

  localparam int RF_TABLE[RF_MACROS][4] = '{
      //  depth  width  x (nm)  y (nm)
      '{   128,    64,   8360,  33600},  // fakeregfile_128x64
      '{    64,    64,   8360,  28000},  // fakeregfile_64x64
      '{    32,    46,   6080,  16800}   // fakeregfile_32x46
  };
  // verilog_format: on

  localparam logic [1:0] FIELD_DEPTH = 2'd0;
  localparam logic [1:0] FIELD_WIDTH = 2'd1;
  localparam logic [1:0] FIELD_X_NM = 2'd2;
  localparam logic [1:0] FIELD_Y_NM = 2'd3;

  // ===========================================================================
  // Tiling choice
  // ===========================================================================

  // The row is found by comparison, which keeps lint from flagging the unused
  // upper bits of an int index
  function automatic int macro_field(bit regfile, int index, logic [1:0] field);
    int value = 0;
    for (int row = 0; row < SP_MACROS; row++) begin
      if (!regfile && row == index) value = SP_TABLE[row][field];
    end
    for (int row = 0; row < RF_MACROS; row++) begin
      if (regfile && row == index) value = RF_TABLE[row][field];
    end
    return value;
  endfunction

  // Area of the tiling in units of 0.01 um2, halo included
  function automatic int tiling_cost(bit regfile, int index, int depth, int width);
    int macro_depth = macro_field(regfile, index, FIELD_DEPTH);
    int macro_width = macro_field(regfile, index, FIELD_WIDTH);
    int rows = (depth + macro_depth - 1) / macro_depth;
    int cols = (width + macro_width - 1) / macro_width;
    int x = (macro_field(regfile, index, FIELD_X_NM) + 2 * HALO_NM) / 100;
    int y = (macro_field(regfile, index, FIELD_Y_NM) + 2 * HALO_NM) / 100;
    return rows * cols * x * y;
  endfunction

  function automatic int best_macro(bit regfile, int depth, int width);
    int best = 0;
    int count = regfile ? RF_MACROS : SP_MACROS;
    for (int index = 1; index < count; index++) begin
      if (tiling_cost(
              regfile, index, depth, width
          ) < tiling_cost(
              regfile, best, depth, width
          )) begin
        best = index;
      end
    end
    return best;
  endfunction

endpackage
