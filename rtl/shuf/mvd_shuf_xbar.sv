// -----------------------------------------------------------------------------
// mvd_shuf_xbar.sv
// AND-OR byte crossbar over one source register
// -----------------------------------------------------------------------------

module mvd_shuf_xbar #(
    parameter  int LANES = 16,
    localparam int BYTES = LANES * 4
) (
    input  logic [BYTES*BYTES-1:0] i_select,
    input  logic [    BYTES*8-1:0] i_src,
    output logic [    BYTES*8-1:0] o_data
);

  for (genvar out = 0; out < BYTES; out++) begin : g_out
    always_comb begin
      o_data[8*out+:8] = '0;
      for (int src = 0; src < BYTES; src++) begin
        o_data[8*out+:8] |= i_src[8*src+:8] & {8{i_select[BYTES*out+src]}};
      end
    end
  end

endmodule
