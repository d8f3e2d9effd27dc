// -----------------------------------------------------------------------------
// mvd_shuf_onehot.sv
// Source byte indices to one-hot crossbar selects
// -----------------------------------------------------------------------------

module mvd_shuf_onehot #(
    parameter  int LANES   = 16,
    localparam int BYTES   = LANES * 4,
    localparam int INDEX_W = $clog2(BYTES)
) (
    input  logic [BYTES*INDEX_W-1:0] i_index,
    output logic [  BYTES*BYTES-1:0] o_select
);

  // Bit BYTES*out + src selects source byte src for output byte out
  for (genvar out = 0; out < BYTES; out++) begin : g_out
    for (genvar src = 0; src < BYTES; src++) begin : g_src
      assign o_select[BYTES*out+src] = i_index[INDEX_W*out+:INDEX_W] == INDEX_W'(src);
    end
  end

endmodule
