// -----------------------------------------------------------------------------
// mvd_vbfly.sv
// Radix-2 butterfly with optional -j and block scaling
// -----------------------------------------------------------------------------

module mvd_vbfly
  import mvd_pkg::*;
  import mvd_lane_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_en,
    input  logic               i_minus_j,
    input  logic [ WORD_W-1:0] i_a,
    input  logic [ WORD_W-1:0] i_b,
    input  logic               i_scale_en,
    input  logic [SCALE_W-1:0] i_scale,
    output logic [ WORD_W-1:0] o_sum,
    output logic [ WORD_W-1:0] o_diff
);

  localparam int X_W = PART_W + 1;

  typedef logic signed [X_W-1:0] x_t;

  x_t                t_re;
  x_t                t_im;
  x_t                x_nxt[4];
  x_t                x_r  [4];
  logic [PART_W-1:0] y    [4];

  // ---------------------------------------------------------------------------
  // Sum and difference (age 2)
  // ---------------------------------------------------------------------------

  // -j x (br + j bi) = bi - j br
  always_comb begin
    if (i_minus_j) begin
      t_re = X_W'($signed(i_b[31:16]));
      t_im = -X_W'($signed(i_b[15:0]));
    end else begin
      t_re = X_W'($signed(i_b[15:0]));
      t_im = X_W'($signed(i_b[31:16]));
    end
    x_nxt[0] = X_W'($signed(i_a[15:0])) + t_re;
    x_nxt[1] = X_W'($signed(i_a[31:16])) + t_im;
    x_nxt[2] = X_W'($signed(i_a[15:0])) - t_re;
    x_nxt[3] = X_W'($signed(i_a[31:16])) - t_im;
  end

  always_ff @(posedge i_clk) begin
    if (i_en) x_r <= x_nxt;
  end

  // ---------------------------------------------------------------------------
  // Scale and saturate (age 3)
  // ---------------------------------------------------------------------------

  // (x + 2^(s-1)) >> s is formed as (x >> s) plus the last bit shifted out, so
  // the 17-bit sum never needs an 18th bit
  always_comb begin
    for (int part = 0; part < 4; part++) begin
      logic signed [X_W:0] scaled;
      logic                round_bit;
      round_bit = 1'b0;
      scaled    = (X_W + 1)'(x_r[part]);
      if (i_scale_en && i_scale != '0) begin
        case (i_scale)
          2'd1:    round_bit = x_r[part][0];
          2'd2:    round_bit = x_r[part][1];
          default: round_bit = x_r[part][2];
        endcase
        scaled = (X_W + 1)'(x_r[part] >>> i_scale) + (X_W + 1)'(round_bit);
      end
      y[part] = sat16(48'(scaled));
    end
  end

  assign o_sum  = {y[1], y[0]};
  assign o_diff = {y[3], y[2]};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_controls_known :
  assert property (!$isunknown({i_en, i_minus_j}));

endmodule
