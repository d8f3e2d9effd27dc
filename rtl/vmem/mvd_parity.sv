// -----------------------------------------------------------------------------
// mvd_parity.sv
// Even parity bit of every byte in a word
// -----------------------------------------------------------------------------

module mvd_parity #(
    parameter int BYTES = 64
) (
    input  logic [BYTES*8-1:0] i_data,
    output logic [  BYTES-1:0] o_parity
);

  for (genvar b = 0; b < BYTES; b++) begin : g_byte
    assign o_parity[b] = ^i_data[b*8+:8];
  end

endmodule
