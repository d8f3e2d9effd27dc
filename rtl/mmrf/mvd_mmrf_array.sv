// -----------------------------------------------------------------------------
// mvd_mmrf_array.sv
// MMRF word array with its row and column ports
// -----------------------------------------------------------------------------

module mvd_mmrf_array
  import mvd_pkg::*;
  import mvd_mmrf_pkg::*;
#(
    parameter  int LANES  = 16,
    localparam int IDX_W  = $clog2(LANES),
    localparam int VLEN_W = LANES * WORD_W
) (
    input  logic              i_clk,
    // Write port
    input  logic              i_wr_valid,
    input  logic [MODE_W-1:0] i_wr_mode,
    input  logic [ IDX_W-1:0] i_wr_idx,
    input  logic [VLEN_W-1:0] i_wr_data,
    // Read ports
    input  logic [MODE_W-1:0] i_rd_mode [MMRF_READ_PORTS],
    input  logic [ IDX_W-1:0] i_rd_idx  [MMRF_READ_PORTS],
    output logic [VLEN_W-1:0] o_rd_data [MMRF_READ_PORTS]
);

  // A physical index p = b g + J names row p in the row mode. In the column
  // mode of order g it names rows b g to b g + g - 1 and column J of every
  // block column. Both ports below are wired from these two rules.

  logic [WORD_W-1:0] words  [LANES] [LANES];
  logic [WORD_W-1:0] wr_word[LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_wr_word
    assign wr_word[lane] = i_wr_data[WORD_W*lane+:WORD_W];
  end

  // ===========================================================================
  // Words and write port
  // ===========================================================================

  for (genvar row = 0; row < LANES; row++) begin : g_row
    for (genvar col = 0; col < LANES; col++) begin : g_col
      logic [WORD_W-1:0] word_r;
      logic [ IDX_W-1:0] target [MODES];
      logic [WORD_W-1:0] source [MODES];

      assign target[MODE_ROW] = IDX_W'(row);
      assign source[MODE_ROW] = wr_word[col];

      for (genvar code = 0; code < MCFG_CODES; code++) begin : g_code
        localparam int ORDER = order_of(LANES, code);
        assign target[1+code] = IDX_W'((row / ORDER) * ORDER + col % ORDER);
        assign source[1+code] = wr_word[(col/ORDER)*ORDER+row%ORDER];
      end

      always_ff @(posedge i_clk) begin
        if (i_wr_valid && i_wr_idx == target[i_wr_mode]) word_r <= source[i_wr_mode];
      end

      assign words[row][col] = word_r;
    end
  end

  // ===========================================================================
  // Read ports
  // ===========================================================================

  // Each lane sees LANES candidates per mode, one for each physical index
  for (genvar lane = 0; lane < LANES; lane++) begin : g_rd_lane
    logic [WORD_W-1:0] candidate[MODES][LANES];

    for (genvar idx = 0; idx < LANES; idx++) begin : g_idx
      assign candidate[MODE_ROW][idx] = words[idx][lane];
      for (genvar code = 0; code < MCFG_CODES; code++) begin : g_code
        localparam int ORDER = order_of(LANES, code);
        localparam int ROW = (idx / ORDER) * ORDER + lane % ORDER;
        localparam int COL = (lane / ORDER) * ORDER + idx % ORDER;
        assign candidate[1+code][idx] = words[ROW][COL];
      end
    end

    for (genvar port = 0; port < MMRF_READ_PORTS; port++) begin : g_port
      assign o_rd_data[port][WORD_W*lane+:WORD_W] = candidate[i_rd_mode[port]][i_rd_idx[port]];
    end
  end

endmodule
