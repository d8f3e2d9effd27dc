// -----------------------------------------------------------------------------
// mvd_vmem_rotate.sv
// Barrel rotator over the byte columns of a line
// -----------------------------------------------------------------------------

// With LEFT set, element k moves to position (k + i_amount) mod COUNT, as the
// write path needs. Otherwise position k takes element (k + i_amount) mod
// COUNT, which undoes the left turn on the read path.
module mvd_vmem_rotate #(
    parameter  int COUNT    = 64,
    parameter  int ELEMENT  = 8,
    parameter  bit LEFT     = 1'b0,
    localparam int AMOUNT_W = $clog2(COUNT)
) (
    input  logic [COUNT*ELEMENT-1:0] i_data,
    input  logic [     AMOUNT_W-1:0] i_amount,
    output logic [COUNT*ELEMENT-1:0] o_data
);

  localparam int WIDTH = COUNT * ELEMENT;

  logic [WIDTH-1:0] stage[AMOUNT_W+1];

  assign stage[0] = i_data;

  // One stage per amount bit, turning by 2**level elements
  for (genvar level = 0; level < AMOUNT_W; level++) begin : g_level
    localparam int SHIFT = (2 ** level) * ELEMENT;

    logic [WIDTH-1:0] turned;

    if (LEFT) begin : g_left
      assign turned = {stage[level][WIDTH-SHIFT-1:0], stage[level][WIDTH-1-:SHIFT]};
    end else begin : g_right
      assign turned = {stage[level][SHIFT-1:0], stage[level][WIDTH-1:SHIFT]};
    end

    assign stage[level+1] = i_amount[level] ? turned : stage[level];
  end

  assign o_data = stage[AMOUNT_W];

endmodule
