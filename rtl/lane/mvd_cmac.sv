// -----------------------------------------------------------------------------
// mvd_cmac.sv
// Complex multiplier, accumulator update and read-out
// -----------------------------------------------------------------------------

module mvd_cmac
  import mvd_pkg::*;
  import mvd_lane_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    // Age 2
    input  vctl_t               i_ctl_a2,
    input  logic  [ WORD_W-1:0] i_a,
    input  logic  [ PART_W-1:0] i_x      [PRODUCTS],
    input  logic  [ PART_W-1:0] i_y      [PRODUCTS],
    input  logic  [  ACC_W-1:0] i_acc_rd,
    // Age 3
    input  vctl_t               i_ctl_a3,
    input  logic  [SCALE_W-1:0] i_sc0,
    input  logic  [SCALE_W-1:0] i_sc1,
    // Age 4
    input  vctl_t               i_ctl_a4,
    input  logic  [  ACC_W-1:0] i_acc,
    output logic  [ WORD_W-1:0] o_res0,
    output logic  [ WORD_W-1:0] o_res1,
    output logic  [  ACC_W-1:0] o_acc_nxt
);

  localparam int LOW_W = 8;
  localparam int PIECE_W = PART_W + LOW_W;
  localparam int Q_W = ACC_PART_W + 1;
  localparam int X_W = 36;
  localparam int SHIFT_W = 5;

  // Products that each part adds or subtracts
  localparam int FIRST[2] = '{PROD_RR, PROD_RI};
  localparam int SECOND[2] = '{PROD_II, PROD_IR};

  typedef logic signed [PIECE_W-1:0] piece_t;
  typedef logic signed [Q_W-1:0] q_t;
  typedef logic signed [X_W-1:0] x_t;

  typedef struct packed {
    x_t first_hi;
    x_t first_lo;
    x_t second_hi;
    x_t second_lo;
  } pieces_t;

  // Subtracted products, by part
  typedef struct packed {
    logic [1:0] first;
    logic [1:0] second;
  } negate_t;

  // Subtracted pieces of one part
  typedef struct packed {
    logic first_hi;
    logic first_lo;
    logic second_hi;
    logic second_lo;
  } signs_t;

  logic                  en_a2;
  logic                  en_a3;
  piece_t                high_nxt      [PRODUCTS];
  piece_t                low_nxt       [PRODUCTS];
  q_t                    round_nxt     [       2];
  negate_t               neg_nxt;

  piece_t                high_r        [PRODUCTS];
  piece_t                low_r         [PRODUCTS];
  logic    [ WORD_W-1:0] a_r;
  q_t                    round_r       [       2];
  logic                  cmul_round_r;
  logic                  acc_read_r;
  logic    [SHIFT_W-1:0] acc_shift_r;
  logic                  cbfly_scale_r;
  logic                  scale_one_r;

  (* keep *)signs_t                signs_q_r     [       2];
  (* keep *)signs_t                signs_plus_r  [       2];
  (* keep *)signs_t                signs_minus_r [       2];
  (* keep *)logic                  sub_r         [       2];
  (* keep *)logic                  zero_r        [       2];

  pieces_t               pieces        [       2];
  q_t                    q_nxt         [       2];
  logic    [ WORD_W-1:0] cbfly_nxt     [       2];

  q_t                    q_r           [       2];
  logic    [ WORD_W-1:0] cbfly_r       [       2];

  // ---------------------------------------------------------------------------
  // Complex sum control
  // ---------------------------------------------------------------------------

  // The -j of vcbfly exchanges the x parts of all products at age 1, and
  // vmulq loads a_hi b_hi into ri and clears ii and ir, so that only the
  // signs are left to choose here. The vcmac subtract is applied in the
  // accumulate stage instead, so that no part needs a negated sum here.
  function automatic negate_t product_signs(vcls_e cls, logic [SHIFT_W-1:0] fn);
    negate_t neg;
    neg           = '0;
    neg.second[0] = 1'b1;
    if (cls == VCLS_CBFLY && fn[BFLY_FN_MINUS_J]) begin
      neg.second = 2'b10;
    end else if (cls inside {VCLS_CMAC, VCLS_CMUL} && fn[CMAC_FN_CONJ]) begin
      neg.second[0] = 1'b0;
      neg.first[1]  = 1'b1;
    end
    return neg;
  endfunction

  function automatic signs_t part_signs(negate_t neg, logic part);
    signs_t signs;
    signs.first_hi  = neg.first[part];
    signs.first_lo  = neg.first[part];
    signs.second_hi = neg.second[part];
    signs.second_lo = neg.second[part];
    return signs;
  endfunction

  // first +/- second from the pieces of both products. A subtracted piece is
  // inverted and its one comes in as a single bit, so that each sum below
  // stays one adder tree with one carry network.
  function automatic x_t part_sum(pieces_t terms, signs_t signs);
    x_t ones_hi;
    x_t ones_lo;
    ones_hi = x_t'({signs.first_hi & signs.second_hi, signs.first_hi ^ signs.second_hi});
    ones_lo = x_t'({signs.first_lo & signs.second_lo, signs.first_lo ^ signs.second_lo});
    return ((terms.first_hi ^ {X_W{signs.first_hi}}) <<< LOW_W) +
        (terms.first_lo ^ {X_W{signs.first_lo}}) +
        ((terms.second_hi ^ {X_W{signs.second_hi}}) <<< LOW_W) +
        (terms.second_lo ^ {X_W{signs.second_lo}}) + (ones_hi <<< LOW_W) + ones_lo;
  endfunction

  // ---------------------------------------------------------------------------
  // Partial products (age 2)
  // ---------------------------------------------------------------------------

  // Each product x y is kept as x y[15:8] and x y[7:0], with the low byte
  // unsigned
  for (genvar k = 0; k < PRODUCTS; k++) begin : g_piece
    assign high_nxt[k] = piece_t'($signed(i_x[k])) * piece_t'($signed(i_y[k][PART_W-1:LOW_W]));
    assign low_nxt[k]  = piece_t'($signed(i_x[k])) * piece_t'({1'b0, i_y[k][LOW_W-1:0]});
  end

  // Read-out rounding adds half of the last kept bit
  always_comb begin
    for (int part = 0; part < 2; part++) begin
      q_t rnd;
      rnd             = (i_ctl_a2.fn == '0) ? '0 : q_t'(1) <<< (i_ctl_a2.fn - 5'd1);
      round_nxt[part] = q_t'($signed(i_acc_rd[ACC_PART_W*part+:ACC_PART_W])) + rnd;
    end
  end

  assign en_a2 = i_ctl_a2.valid && (i_ctl_a2.cls inside {VCLS_CMAC, VCLS_CMUL, VCLS_CBFLY,
                                                          VCLS_ACCRD, VCLS_MULQ});

  always_ff @(posedge i_clk) begin
    if (en_a2) begin
      high_r  <= high_nxt;
      low_r   <= low_nxt;
      a_r     <= i_a;
      round_r <= round_nxt;
    end
  end

  // The age 3 control is decoded here from age 2, because the shared age 3
  // registers reach every bit of the sums too late. The control pipeline
  // moves every field but valid one age on in every cycle. Each sum and each
  // piece has its own copy of the signs, to keep their fan-out low.
  assign neg_nxt = product_signs(i_ctl_a2.cls, i_ctl_a2.fn);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmul_round_r  <= 1'b0;
      acc_read_r    <= 1'b0;
      acc_shift_r   <= '0;
      cbfly_scale_r <= 1'b0;
      scale_one_r   <= 1'b0;
      signs_q_r     <= '{default: '0};
      signs_plus_r  <= '{default: '0};
      signs_minus_r <= '{default: '1};
    end else begin
      cmul_round_r  <= i_ctl_a2.cls inside {VCLS_CMUL, VCLS_MULQ};
      acc_read_r    <= i_ctl_a2.cls == VCLS_ACCRD;
      acc_shift_r   <= i_ctl_a2.fn;
      cbfly_scale_r <= i_ctl_a2.cls == VCLS_CBFLY && i_ctl_a2.fn[BFLY_FN_SCALE_EN];
      scale_one_r   <= i_ctl_a2.fn[BFLY_FN_SCALE_1];
      for (int part = 0; part < 2; part++) begin
        signs_q_r[part]     <= part_signs(neg_nxt, part[0]);
        signs_plus_r[part]  <= part_signs(neg_nxt, part[0]);
        signs_minus_r[part] <= ~part_signs(neg_nxt, part[0]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Complex sum (age 3)
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int part = 0; part < 2; part++) begin
      pieces[part].first_hi  = x_t'(high_r[FIRST[part]]);
      pieces[part].first_lo  = x_t'(low_r[FIRST[part]]);
      pieces[part].second_hi = x_t'(high_r[SECOND[part]]);
      pieces[part].second_lo = x_t'(low_r[SECOND[part]]);
    end
  end

  // vcbfly rounds once, on a x 2^15 plus or minus the exact product
  always_comb begin
    logic [SCALE_W-1:0] shift;
    x_t                 rnd;
    x_t                 a_part;
    x_t                 x_plus;
    x_t                 x_minus;
    shift = '0;
    if (cbfly_scale_r) shift = scale_one_r ? i_sc1 : i_sc0;
    rnd = x_t'(1) <<< (5'd14 + 5'(shift));
    for (int part = 0; part < 2; part++) begin
      a_part = x_t'($signed(a_r[PART_W*part+:PART_W])) <<< 15;
      x_plus = a_part + rnd + part_sum(pieces[part], signs_plus_r[part]);
      x_minus = a_part + rnd + part_sum(pieces[part], signs_minus_r[part]);
      cbfly_nxt[0][PART_W*part+:PART_W] = sat16(48'(x_plus >>> (5'd15 + 5'(shift))));
      cbfly_nxt[1][PART_W*part+:PART_W] = sat16(48'(x_minus >>> (5'd15 + 5'(shift))));
    end
  end

  always_comb begin
    for (int part = 0; part < 2; part++) begin
      x_t rnd;
      x_t sum;
      rnd = cmul_round_r ? x_t'(1 << 14) : '0;
      sum = rnd + part_sum(pieces[part], signs_q_r[part]);
      if (acc_read_r) q_nxt[part] = round_r[part] >>> acc_shift_r;
      else q_nxt[part] = q_t'(sum);
    end
  end

  assign en_a3 = i_ctl_a3.valid && (i_ctl_a3.cls inside {VCLS_CMAC, VCLS_CMUL, VCLS_CBFLY,
                                                          VCLS_ACCRD, VCLS_MULQ});

  always_ff @(posedge i_clk) begin
    if (en_a3) begin
      q_r     <= q_nxt;
      cbfly_r <= cbfly_nxt;
    end
  end

  // The subtract and replace bits of age 4 are copied from age 3 for each
  // part, because the subtract select starts the carry chain of every
  // accumulator bit and the shared age 4 register drives four lanes.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sub_r  <= '{default: '0};
      zero_r <= '{default: '0};
    end else begin
      for (int part = 0; part < 2; part++) begin
        sub_r[part]  <= i_ctl_a3.fn[CMAC_FN_SUB];
        zero_r[part] <= i_ctl_a3.fn[CMAC_FN_ZERO];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulate and saturate (age 4)
  // ---------------------------------------------------------------------------

  always_comb begin
    o_res0 = cbfly_r[0];
    o_res1 = cbfly_r[1];
    case (i_ctl_a4.cls)
      VCLS_CMUL, VCLS_MULQ: begin
        o_res0 = {sat16(48'(q_r[1] >>> 15)), sat16(48'(q_r[0] >>> 15))};
      end
      VCLS_ACCRD: begin
        o_res0 = {sat16(48'(q_r[1])), sat16(48'(q_r[0]))};
      end
      default: ;
    endcase
  end

  // Each part wraps at 40 bits. A replace adds to zero, and the subtract
  // function takes the product away.
  always_comb begin
    for (int part = 0; part < 2; part++) begin
      logic [ACC_PART_W-1:0] base;
      logic [ACC_PART_W-1:0] product;
      base    = zero_r[part] ? '0 : i_acc[ACC_PART_W*part+:ACC_PART_W];
      product = q_r[part][ACC_PART_W-1:0];
      if (sub_r[part]) o_acc_nxt[ACC_PART_W*part+:ACC_PART_W] = base - product;
      else o_acc_nxt[ACC_PART_W*part+:ACC_PART_W] = base + product;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_scale_in_step :
  assert property (i_ctl_a3.valid |-> cbfly_scale_r == (i_ctl_a3.cls == VCLS_CBFLY &&
                   i_ctl_a3.fn[BFLY_FN_SCALE_EN]) && scale_one_r == i_ctl_a3.fn[BFLY_FN_SCALE_1]);

  // The control pipeline outside moves in step with the product registers
  a_stage_in_step :
  assert property (en_a2 |=> !i_ctl_a3.valid || i_ctl_a3.cls == $past(i_ctl_a2.cls));

  a_mode_in_step :
  assert property (i_ctl_a3.valid |-> cmul_round_r == (i_ctl_a3.cls inside {VCLS_CMUL, VCLS_MULQ})
                   && acc_read_r == (i_ctl_a3.cls == VCLS_ACCRD) && acc_shift_r == i_ctl_a3.fn);

  for (genvar part = 0; part < 2; part++) begin : g_sign_check
    signs_t signs_a3;

    assign signs_a3 = part_signs(product_signs(i_ctl_a3.cls, i_ctl_a3.fn), 1'(part));

    a_signs_in_step :
    assert property (i_ctl_a3.valid |-> signs_q_r[part] == signs_a3);

    a_sign_copies :
    assert property (signs_plus_r[part] == signs_q_r[part] && signs_minus_r[part] == ~signs_q_r[part]);

    // An empty slot can carry unknown fields, so the copies use case equality
    a_acc_fn_copies :
    assert property (sub_r[part] === i_ctl_a4.fn[CMAC_FN_SUB]
                     && zero_r[part] === i_ctl_a4.fn[CMAC_FN_ZERO]);
  end

endmodule
