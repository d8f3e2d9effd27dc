// -----------------------------------------------------------------------------
// mvd_shuf_expand.sv
// Template fields to a source byte per output byte
// -----------------------------------------------------------------------------

// Field i at halfword or word grain names a source element, so output byte
// k of that element takes source byte (field << shift) + k.
module mvd_shuf_expand
  import mvd_pkg::*;
#(
    parameter  int LANES   = 16,
    localparam int BYTES   = LANES * 4,
    localparam int INDEX_W = $clog2(BYTES)
) (
    input  logic   [   TEMPLATE_W-1:0] i_template,
    input  grain_e                     i_grain,
    output logic   [BYTES*INDEX_W-1:0] o_index
);

  localparam int HALF_W = INDEX_W - 1;
  localparam int WORD_W_IDX = INDEX_W - 2;

  for (genvar out = 0; out < BYTES; out++) begin : g_byte
    logic [INDEX_W-1:0] by_byte;
    logic [INDEX_W-1:0] by_half;
    logic [INDEX_W-1:0] by_word;

    assign by_byte = i_template[INDEX_W*out+:INDEX_W];
    assign by_half = {i_template[HALF_W*(out/2)+:HALF_W], 1'(out % 2)};
    assign by_word = {i_template[WORD_W_IDX*(out/4)+:WORD_W_IDX], 2'(out % 4)};

    always_comb begin
      case (i_grain)
        GRAIN_H: o_index[INDEX_W*out+:INDEX_W] = by_half;
        GRAIN_W: o_index[INDEX_W*out+:INDEX_W] = by_word;
        default: o_index[INDEX_W*out+:INDEX_W] = by_byte;
      endcase
    end
  end

  // Template bits above the byte-grain fields are never read
  if (BYTES * INDEX_W < TEMPLATE_W) begin : g_spare
    logic unused_spare;
    assign unused_spare = ^i_template[TEMPLATE_W-1:BYTES*INDEX_W];
  end

  if (LANES < 2 || (LANES & (LANES - 1)) != 0) begin : g_lanes_check
    $error("mvd_shuf_expand: LANES must be a power of two of at least 2");
  end

endmodule
