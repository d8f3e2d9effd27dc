// -----------------------------------------------------------------------------
// mvd_mmrf_pkg.sv
// Access modes and index helpers of the MMRF
// -----------------------------------------------------------------------------

package mvd_mmrf_pkg;

  import mvd_pkg::*;

  // Configurations 16x16, 8x8 and 4x4 at 16 lanes
  localparam int MCFG_CODES = 3;

  // Mode 0 is a row access, and 1 + code a column access at that order
  localparam int MODES = 1 + MCFG_CODES;
  localparam int MODE_W = 2;
  localparam logic [MODE_W-1:0] MODE_ROW = 2'd0;

  // Write sources, in slot order
  typedef enum logic [1:0] {
    SRC_V0  = 2'd0,
    SRC_V1  = 2'd1,
    SRC_VL0 = 2'd2,
    SRC_VL1 = 2'd3
  } mmrf_src_e;

  // One MMRF access as the slot names it
  typedef struct packed {
    logic       col;
    logic [3:0] matrix;
    logic [3:0] index;
  } mmrf_access_t;

  function automatic int order_of(int lanes, int code);
    return lanes >> code;
  endfunction

  function automatic logic [MODE_W-1:0] mode_of(logic col, logic [1:0] code);
    return col ? MODE_W'(code) + MODE_W'(1) : MODE_ROW;
  endfunction

  // Physical index b g + J of an access. Matrix K lies in block row
  // K div (LANES / g), and LANES / g is 2^code.
  function automatic logic [3:0] physical_index(logic [3:0] matrix, logic [3:0] index,
                                                logic [1:0] code, int index_w);
    logic [3:0] block;
    logic [3:0] offset;
    block  = matrix >> code;
    offset = block << (index_w - int'(code));
    return offset | index;
  endfunction

  // Legality of K and J at an order, by the width of the index fields in use
  function automatic logic access_legal(logic [3:0] matrix, logic [3:0] index, logic [1:0] code,
                                        int index_w);
    logic [4:0] order;
    logic [4:0] blocks;
    order  = 5'(1 << (index_w - int'(code)));
    blocks = 5'(1 << (2 * int'(code)));
    return code < 2'(MCFG_CODES) && 5'(index) < order && 5'(matrix) < blocks;
  endfunction

endpackage
