// -----------------------------------------------------------------------------
// mvd_shuf_add.sv
// Element add and saturation after the crossbar
// -----------------------------------------------------------------------------

// Every byte is added for a carry in of 0 and of 1, and its carry in then
// picks one sum. A byte that starts an element takes the operation's carry,
// and any other byte the carry out of the byte below. A subtract comes with
// the inverted operand and a carry of 1.
module mvd_shuf_add
  import mvd_pkg::*;
#(
    parameter  int LANES  = 16,
    localparam int VLEN_W = LANES * WORD_W
) (
    input  logic   [VLEN_W-1:0] i_data,
    input  logic   [VLEN_W-1:0] i_addend,
    input  grain_e              i_grain,
    input  logic                i_carry,
    input  logic                i_saturate,
    output logic   [VLEN_W-1:0] o_data
);

  localparam int BYTE_W = 8;
  localparam int WORD_BYTES = WORD_W / BYTE_W;

  // The bytes are added bit by bit, because synthesis built the two sums of
  // a byte written with + as one add with an increment rippled behind it. A
  // known bit with a zero addend and no carry also stays known in four-state
  // simulation.
  function automatic logic [BYTE_W:0] add_byte(logic [BYTE_W-1:0] a, logic [BYTE_W-1:0] b,
                                               logic carry_in);
    logic [BYTE_W-1:0] sum;
    logic              carry;
    carry = carry_in;
    for (int i = 0; i < BYTE_W; i++) begin
      sum[i] = a[i] ^ b[i] ^ carry;
      carry  = (a[i] & b[i]) | ((a[i] ^ b[i]) & carry);
    end
    return {carry, sum};
  endfunction

  // ===========================================================================
  // Element boundaries
  // ===========================================================================

  // Byte k of a word starts an element at byte grain, bytes 0 and 2 at
  // halfword grain and byte 0 at word grain
  logic [WORD_BYTES-1:0] starts;

  always_comb begin
    case (i_grain)
      GRAIN_H: starts = 4'b0101;
      GRAIN_W: starts = 4'b0001;
      default: starts = 4'b1111;
    endcase
  end

  // ===========================================================================
  // Words
  // ===========================================================================

  for (genvar word = 0; word < LANES; word++) begin : g_word
    logic [    BYTE_W-1:0] data              [WORD_BYTES];
    logic [    BYTE_W-1:0] addend            [WORD_BYTES];
    logic [    BYTE_W-1:0] sum_no_carry      [WORD_BYTES];
    logic [    BYTE_W-1:0] sum_carry         [WORD_BYTES];
    logic [WORD_BYTES-1:0] out_no_carry;
    logic [WORD_BYTES-1:0] out_carry;
    logic [WORD_BYTES-1:0] carry_in;
    logic [    BYTE_W-1:0] sum               [WORD_BYTES];
    logic [WORD_BYTES-1:0] negative;
    logic [WORD_BYTES-1:0] overflow_no_carry;
    logic [WORD_BYTES-1:0] overflow_carry;
    logic [WORD_BYTES-1:0] overflow;
    logic [    WORD_W-1:0] result;

    // Byte sums for both carries
    always_comb begin
      for (int k = 0; k < WORD_BYTES; k++) begin
        data[k]                            = i_data[WORD_W*word+BYTE_W*k+:BYTE_W];
        addend[k]                          = i_addend[WORD_W*word+BYTE_W*k+:BYTE_W];
        {out_no_carry[k], sum_no_carry[k]} = add_byte(data[k], addend[k], 1'b0);
        {out_carry[k], sum_carry[k]}       = add_byte(data[k], addend[k], 1'b1);
      end
    end

    // An element whose top byte is k overflows when both operands have the
    // sign of negative[k] and its sum has the other
    always_comb begin
      for (int k = 0; k < WORD_BYTES; k++) begin
        logic same_sign;
        negative[k]          = data[k][BYTE_W-1];
        same_sign            = data[k][BYTE_W-1] == addend[k][BYTE_W-1];
        overflow_no_carry[k] = same_sign && sum_no_carry[k][BYTE_W-1] != negative[k];
        overflow_carry[k]    = same_sign && sum_carry[k][BYTE_W-1] != negative[k];
      end
    end

    // Carry select. The boundary picks the carry with ?: so that an
    // unknown byte leaves the other elements of its word known in
    // four-state simulation.
    always_comb begin
      logic carry;
      carry = i_carry;
      for (int k = 0; k < WORD_BYTES; k++) begin
        carry       = starts[k] ? i_carry : carry;
        carry_in[k] = carry;
        carry       = carry ? out_carry[k] : out_no_carry[k];
      end
    end

    always_comb begin
      for (int k = 0; k < WORD_BYTES; k++) begin
        sum[k]      = carry_in[k] ? sum_carry[k] : sum_no_carry[k];
        overflow[k] = carry_in[k] ? overflow_carry[k] : overflow_no_carry[k];
      end
    end

    // Saturation to the signed element
    always_comb begin
      for (int k = 0; k < WORD_BYTES; k++) begin
        int top;
        case (i_grain)
          GRAIN_H: top = k | 1;
          GRAIN_W: top = WORD_BYTES - 1;
          default: top = k;
        endcase
        if (i_saturate && overflow[top]) begin
          result[BYTE_W*k+:BYTE_W] = (k == top) ? {negative[top], {7{!negative[top]}}} :
              {BYTE_W{!negative[top]}};
        end else begin
          result[BYTE_W*k+:BYTE_W] = sum[k];
        end
      end
    end

    assign o_data[WORD_W*word+:WORD_W] = result;
  end

  if (WORD_BYTES != 4) begin : g_word_check
    $error("mvd_shuf_add: the element boundaries assume 4 bytes a word");
  end

endmodule
