// -----------------------------------------------------------------------------
// mvd_smac.sv
// Scalar 32-bit multiply-accumulate of S0
// -----------------------------------------------------------------------------

// Each operand half is extended to 17 bits, so that mulhu and the signed forms
// share four 17 x 17 multipliers. The low carries are kept from age 2 to age 3,
// so neither stage holds more than one carry-propagate adder.
module mvd_smac
  import mvd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_kill,

    // Issue, age 0
    input logic                  i_valid,
    input logic [           3:0] i_fn,
    input logic [SREG_IDX_W-1:0] i_rd,
    input logic [    WORD_W-1:0] i_a,
    input logic [    WORD_W-1:0] i_b,
    input logic [    WORD_W-1:0] i_c,

    // Result at age 3, and its commit at age 4
    output logic                  o_res3_valid,
    output logic [SREG_IDX_W-1:0] o_res3_idx,
    output logic [    WORD_W-1:0] o_res3_data,
    output logic                  o_res4_valid,
    output logic [SREG_IDX_W-1:0] o_res4_idx,
    output logic [    WORD_W-1:0] o_res4_data
);

  localparam int HALF_W = WORD_W / 2;
  localparam int PART_W = HALF_W + 1;
  localparam int PROD_W = 2 * PART_W;
  localparam int LOW_W = WORD_W + 2;

  logic                         valid_r      [1:COMMIT_AGE];
  logic        [SREG_IDX_W-1:0] rd_r         [1:COMMIT_AGE];
  logic                         high_r       [         1:3];
  logic                         negate_r     [         1:3];

  // Age 1 operands
  logic                         signed_r;
  logic                         accumulate_r;
  logic        [    WORD_W-1:0] a_r;
  logic        [    WORD_W-1:0] b_r;
  logic        [    WORD_W-1:0] c_r;

  // Age 1 partial products
  logic signed [    PART_W-1:0] a_lo;
  logic signed [    PART_W-1:0] a_hi;
  logic signed [    PART_W-1:0] b_lo;
  logic signed [    PART_W-1:0] b_hi;
  logic signed [    PROD_W-1:0] pp_ll;
  logic signed [    PROD_W-1:0] pp_lh;
  logic signed [    PROD_W-1:0] pp_hl;
  logic signed [    PROD_W-1:0] pp_hh;
  logic        [    WORD_W-1:0] addend;

  // Age 2 registers and sums
  // Bits above 31 of the outer products cannot reach the result
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [    PROD_W-1:0] pp_ll_r;
  logic signed [    PROD_W-1:0] pp_lh_r;
  logic signed [    PROD_W-1:0] pp_hl_r;
  logic signed [    PROD_W-1:0] pp_hh_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [    WORD_W-1:0] addend_r;
  logic        [     LOW_W-1:0] low_sum;
  logic        [    WORD_W-1:0] high_x;
  logic        [    WORD_W-1:0] high_y;
  logic        [    WORD_W-1:0] high_z;

  // Age 3 registers
  logic        [     LOW_W-1:0] low_sum_r;
  logic        [    WORD_W-1:0] high_sum_r;
  logic        [    WORD_W-1:0] high_carry_r;
  logic        [    WORD_W-1:0] low_carry;
  logic        [    WORD_W-1:0] final_sum;
  logic        [    WORD_W-1:0] final_carry;
  logic        [    WORD_W-1:0] high_word;
  logic        [    WORD_W-1:0] res4_data_r;

  // ---------------------------------------------------------------------------
  // Operand stage
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int age = 1; age <= COMMIT_AGE; age++) valid_r[age] <= 1'b0;
    end else begin
      valid_r[1] <= i_valid && !i_kill;
      for (int age = 2; age <= COMMIT_AGE; age++) valid_r[age] <= valid_r[age-1] && !i_kill;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_r[1]      <= i_rd;
    high_r[1]    <= (i_fn == MAC_MULH) || (i_fn == MAC_MULHU);
    negate_r[1]  <= (i_fn == MAC_MSU);
    signed_r     <= (i_fn != MAC_MULHU);
    accumulate_r <= (i_fn == MAC_MAC) || (i_fn == MAC_MSU);
    a_r          <= i_a;
    b_r          <= i_b;
    c_r          <= i_c;
    for (int age = 2; age <= COMMIT_AGE; age++) rd_r[age] <= rd_r[age-1];
    for (int age = 2; age <= 3; age++) begin
      high_r[age]   <= high_r[age-1];
      negate_r[age] <= negate_r[age-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Partial products, age 1
  // ---------------------------------------------------------------------------

  // Low halves are unsigned. High halves carry the sign for the signed forms,
  // and the low 32 bits of the product are the same either way.
  always_comb begin
    a_lo  = {1'b0, a_r[HALF_W-1:0]};
    b_lo  = {1'b0, b_r[HALF_W-1:0]};
    a_hi  = {signed_r && a_r[WORD_W-1], a_r[WORD_W-1:HALF_W]};
    b_hi  = {signed_r && b_r[WORD_W-1], b_r[WORD_W-1:HALF_W]};
    pp_ll = a_lo * b_lo;
    pp_lh = a_lo * b_hi;
    pp_hl = a_hi * b_lo;
    pp_hh = a_hi * b_hi;

    // msu is computed as the complement of (~c + product)
    if (!accumulate_r) addend = '0;
    else if (negate_r[1]) addend = ~c_r;
    else addend = c_r;
  end

  always_ff @(posedge i_clk) begin
    pp_ll_r  <= pp_ll;
    pp_lh_r  <= pp_lh;
    pp_hl_r  <= pp_hl;
    pp_hh_r  <= pp_hh;
    addend_r <= addend;
  end

  // ---------------------------------------------------------------------------
  // Low sum and high compression, age 2
  // ---------------------------------------------------------------------------

  // The low sum keeps its carries (0 to 2 without an addend) for the high word
  always_comb begin
    low_sum = LOW_W'(addend_r) + LOW_W'(pp_ll_r[WORD_W-1:0]) +
        LOW_W'({pp_lh_r[HALF_W-1:0], {HALF_W{1'b0}}}) +
        LOW_W'({pp_hl_r[HALF_W-1:0], {HALF_W{1'b0}}});

    high_x = pp_hh_r[WORD_W-1:0];
    high_y = WORD_W'(pp_lh_r >>> HALF_W);
    high_z = WORD_W'(pp_hl_r >>> HALF_W);
  end

  always_ff @(posedge i_clk) begin
    low_sum_r    <= low_sum;
    high_sum_r   <= high_x ^ high_y ^ high_z;
    high_carry_r <= ((high_x & high_y) | (high_x & high_z) | (high_y & high_z)) << 1;
  end

  // ---------------------------------------------------------------------------
  // Final add, age 3
  // ---------------------------------------------------------------------------

  // The low carries join the high sum and carry in one carry-save row, so the
  // high word needs a single carry-propagate adder after the low sum.
  always_comb begin
    low_carry = WORD_W'(low_sum_r[LOW_W-1:WORD_W]);
    final_sum = high_sum_r ^ high_carry_r ^ low_carry;
    final_carry = ((high_sum_r & high_carry_r) | (high_sum_r & low_carry) |
                   (high_carry_r & low_carry)) << 1;
    high_word = final_sum + final_carry;
  end

  always_comb begin
    o_res3_valid = valid_r[3];
    o_res3_idx   = rd_r[3];
    if (high_r[3]) o_res3_data = high_word;
    else if (negate_r[3]) o_res3_data = ~low_sum_r[WORD_W-1:0];
    else o_res3_data = low_sum_r[WORD_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    res4_data_r <= o_res3_data;
  end

  assign o_res4_valid = valid_r[COMMIT_AGE] && !i_kill;
  assign o_res4_idx   = rd_r[COMMIT_AGE];
  assign o_res4_data  = res4_data_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_valid_known :
  assert property (!$isunknown(i_valid));

  a_fields_known :
  assert property (i_valid |-> !$isunknown({i_fn, i_rd}));

  a_fn_legal :
  assert property (i_valid |-> i_fn <= MAC_MULHU);

  a_commit_known :
  assert property (!$isunknown(o_res4_valid));

  a_result_known :
  assert property (o_res3_valid |-> !$isunknown(o_res3_data));

endmodule
