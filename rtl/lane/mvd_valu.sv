// -----------------------------------------------------------------------------
// mvd_valu.sv
// Lane ALU, compare, select and add-compare-select
// -----------------------------------------------------------------------------

module mvd_valu
  import mvd_pkg::*;
  import mvd_lane_pkg::*;
(
    input  vctl_t              i_ctl,
    input  logic  [WORD_W-1:0] i_a,
    input  logic  [WORD_W-1:0] i_b,
    input  logic  [LANE_B-1:0] i_pbits,
    output logic  [WORD_W-1:0] o_res,
    output logic  [LANE_B-1:0] o_pbyte
);

  logic [       1:0] grain;
  logic              complex_fn;
  logic              negate;
  logic              subtract;
  logic [LANE_B-1:0] join_carry;
  logic [       1:0] top_of     [LANE_B];
  logic [LANE_B-1:0] is_top;

  logic [       7:0] add_a      [LANE_B];
  logic [       7:0] add_b      [LANE_B];
  logic [LANE_B-1:0] sub_el;
  logic [       7:0] sum        [LANE_B];
  logic [LANE_B-1:0] carry;
  logic [LANE_B-1:0] ovf_byte;
  logic [LANE_B-1:0] eq_byte;

  logic [LANE_B-1:0] el_carry;
  logic [LANE_B-1:0] el_ovf;
  logic [LANE_B-1:0] el_sign;
  logic [LANE_B-1:0] el_a_sign;
  logic [LANE_B-1:0] el_b_sign;
  logic [LANE_B-1:0] el_eq;
  logic [LANE_B-1:0] el_lt;
  logic [LANE_B-1:0] el_ltu;
  logic [LANE_B-1:0] cond;

  logic [WORD_W-1:0] wrap;
  logic [WORD_W-1:0] sat;
  logic [WORD_W-1:0] shifted;
  logic [WORD_W-1:0] shift_b;
  logic [WORD_W-1:0] shift_h;
  logic [WORD_W-1:0] shift_w;
  logic [WORD_W-1:0] minmax;

  // ---------------------------------------------------------------------------
  // Element layout
  // ---------------------------------------------------------------------------

  assign complex_fn = (i_ctl.fn >= 5'(VALU_CADD)) && (i_ctl.fn <= 5'(VALU_CMULJ));
  assign grain      = (i_ctl.cls == VCLS_ALU && complex_fn) ? 2'(GRAIN_H) : i_ctl.grain;

  always_comb begin
    join_carry[0] = 1'b0;
    join_carry[1] = (grain != 2'(GRAIN_B));
    join_carry[2] = (grain != 2'(GRAIN_B)) && (grain != 2'(GRAIN_H));
    join_carry[3] = (grain != 2'(GRAIN_B));
    for (int byte_idx = 0; byte_idx < LANE_B; byte_idx++) begin
      case (grain)
        GRAIN_B: top_of[byte_idx] = 2'(byte_idx);
        GRAIN_H: top_of[byte_idx] = 2'(byte_idx | 1);
        default: top_of[byte_idx] = 2'd3;
      endcase
      is_top[byte_idx] = (top_of[byte_idx] == 2'(byte_idx));
    end
  end

  // ---------------------------------------------------------------------------
  // Operand select
  // ---------------------------------------------------------------------------

  // Negation runs as 0 - a through the same adder
  always_comb begin
    negate   = 1'b0;
    subtract = 1'b0;
    if (i_ctl.cls == VCLS_CMP) subtract = 1'b1;
    if (i_ctl.cls == VCLS_ALU) begin
      case (valu_fn_e'(i_ctl.fn))
        VALU_SUB, VALU_SUBS, VALU_MIN, VALU_MAX, VALU_MINU, VALU_MAXU, VALU_CSUB: subtract = 1'b1;
        VALU_ABS, VALU_NEG, VALU_CCONJ, VALU_CMULJ: begin
          subtract = 1'b1;
          negate   = 1'b1;
        end
        default:                                                                  ;
      endcase
    end
  end

  always_comb begin
    for (int byte_idx = 0; byte_idx < LANE_B; byte_idx++) begin
      el_b_sign[byte_idx] = i_b[8*top_of[byte_idx]+7];
      el_a_sign[byte_idx] = i_a[8*top_of[byte_idx]+7];
      add_a[byte_idx] = negate ? 8'h00 : i_a[8*byte_idx+:8];
      sub_el[byte_idx] = subtract || (i_ctl.cls == VCLS_ACS && el_b_sign[byte_idx]);
      add_b[byte_idx] = (negate ? i_a[8*byte_idx+:8] : i_b[8*byte_idx+:8]) ^ {8{sub_el[byte_idx]}};
    end
  end

  // ---------------------------------------------------------------------------
  // Byte-sliced adder
  // ---------------------------------------------------------------------------

  always_comb begin
    logic chain;
    chain = 1'b0;
    for (int byte_idx = 0; byte_idx < LANE_B; byte_idx++) begin
      logic carry_in;
      carry_in = join_carry[byte_idx] ? chain : sub_el[byte_idx];
      {chain, sum[byte_idx]} = {1'b0, add_a[byte_idx]} + {1'b0, add_b[byte_idx]} + 9'(carry_in);
      carry[byte_idx] = chain;
      ovf_byte[byte_idx] = (add_a[byte_idx][7] == add_b[byte_idx][7])
                           && (sum[byte_idx][7] != add_a[byte_idx][7]);
      eq_byte[byte_idx] = (i_a[8*byte_idx+:8] == i_b[8*byte_idx+:8]);
    end
  end

  // ---------------------------------------------------------------------------
  // Element flags
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int byte_idx = 0; byte_idx < LANE_B; byte_idx++) begin
      el_carry[byte_idx] = carry[top_of[byte_idx]];
      el_ovf[byte_idx]   = ovf_byte[top_of[byte_idx]];
      el_sign[byte_idx]  = sum[top_of[byte_idx]][7];
      case (grain)
        GRAIN_B: el_eq[byte_idx] = eq_byte[byte_idx];
        GRAIN_H: el_eq[byte_idx] = eq_byte[byte_idx&2] && eq_byte[byte_idx|1];
        default: el_eq[byte_idx] = &eq_byte;
      endcase
      el_lt[byte_idx]  = el_sign[byte_idx] ^ el_ovf[byte_idx];
      el_ltu[byte_idx] = !el_carry[byte_idx];
    end
  end

  // ---------------------------------------------------------------------------
  // Sum, saturation and min/max
  // ---------------------------------------------------------------------------

  // A saturated element takes the limit on the side of the first operand
  always_comb begin
    for (int byte_idx = 0; byte_idx < LANE_B; byte_idx++) begin
      wrap[8*byte_idx+:8] = sum[byte_idx];
      if (!el_ovf[byte_idx]) sat[8*byte_idx+:8] = sum[byte_idx];
      else if (negate ? 1'b0 : el_a_sign[byte_idx])
        sat[8*byte_idx+:8] = is_top[byte_idx] ? 8'h80 : 8'h00;
      else sat[8*byte_idx+:8] = is_top[byte_idx] ? 8'h7F : 8'hFF;
    end
  end

  always_comb begin
    for (int byte_idx = 0; byte_idx < LANE_B; byte_idx++) begin
      logic take_a;
      case (valu_fn_e'(i_ctl.fn))
        VALU_MIN:  take_a = el_lt[byte_idx];
        VALU_MAX:  take_a = !el_lt[byte_idx];
        VALU_MINU: take_a = el_ltu[byte_idx];
        default:   take_a = !el_ltu[byte_idx];
      endcase
      minmax[8*byte_idx+:8] = take_a ? i_a[8*byte_idx+:8] : i_b[8*byte_idx+:8];
    end
  end

  // ---------------------------------------------------------------------------
  // Shifts
  // ---------------------------------------------------------------------------

  // Rounded right shift adds the last bit shifted out
  always_comb begin
    for (int el = 0; el < 4; el++) begin
      logic [7:0] value;
      logic [7:0] arith;
      logic [2:0] amount;
      value  = i_a[8*el+:8];
      amount = i_b[8*el+:3];
      arith  = $signed(value) >>> amount;
      case (valu_fn_e'(i_ctl.fn))
        VALU_SLL: shift_b[8*el+:8] = value << amount;
        VALU_SRL: shift_b[8*el+:8] = value >> amount;
        VALU_SRA: shift_b[8*el+:8] = arith;
        default:  shift_b[8*el+:8] = arith + 8'((amount != 0) ? value[amount-3'd1] : 1'b0);
      endcase
    end
    for (int el = 0; el < 2; el++) begin
      logic [15:0] value;
      logic [15:0] arith;
      logic [ 3:0] amount;
      value  = i_a[16*el+:16];
      amount = i_b[16*el+:4];
      arith  = $signed(value) >>> amount;
      case (valu_fn_e'(i_ctl.fn))
        VALU_SLL: shift_h[16*el+:16] = value << amount;
        VALU_SRL: shift_h[16*el+:16] = value >> amount;
        VALU_SRA: shift_h[16*el+:16] = arith;
        default:  shift_h[16*el+:16] = arith + 16'((amount != 0) ? value[amount-4'd1] : 1'b0);
      endcase
    end
    begin
      logic [WORD_W-1:0] arith;
      logic [       4:0] amount;
      amount = i_b[4:0];
      arith  = $signed(i_a) >>> amount;
      case (valu_fn_e'(i_ctl.fn))
        VALU_SLL: shift_w = i_a << amount;
        VALU_SRL: shift_w = i_a >> amount;
        VALU_SRA: shift_w = arith;
        default:  shift_w = arith + 32'((amount != 0) ? i_a[amount-5'd1] : 1'b0);
      endcase
    end
    case (grain)
      GRAIN_B: shifted = shift_b;
      GRAIN_H: shifted = shift_h;
      default: shifted = shift_w;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Result select
  // ---------------------------------------------------------------------------

  always_comb begin
    case (valu_fn_e'(i_ctl.fn))
      VALU_ADD, VALU_SUB:                                   o_res = wrap;
      VALU_ADDS, VALU_SUBS, VALU_CADD, VALU_CSUB, VALU_NEG: o_res = sat;
      VALU_AND:                                             o_res = i_a & i_b;
      VALU_OR:                                              o_res = i_a | i_b;
      VALU_XOR:                                             o_res = i_a ^ i_b;
      VALU_ANDN:                                            o_res = i_a & ~i_b;
      VALU_SLL, VALU_SRL, VALU_SRA, VALU_SRAR:              o_res = shifted;
      VALU_MIN, VALU_MAX, VALU_MINU, VALU_MAXU:             o_res = minmax;
      VALU_ABS: begin
        for (int byte_idx = 0; byte_idx < LANE_B; byte_idx++) begin
          o_res[8*byte_idx+:8] = el_a_sign[byte_idx] ? sat[8*byte_idx+:8] : i_a[8*byte_idx+:8];
        end
      end
      VALU_MOV:                                             o_res = i_b;
      VALU_CCONJ:                                           o_res = {sat[31:16], i_a[15:0]};
      VALU_CMULJ:                                           o_res = {sat[15:0], i_a[31:16]};
      default:                                              o_res = '0;
    endcase

    if (i_ctl.cls == VCLS_ACS) o_res = sat;

    // Select takes every byte from vp, which does not mask the write
    if (i_ctl.cls == VCLS_SEL) begin
      for (int byte_idx = 0; byte_idx < LANE_B; byte_idx++) begin
        o_res[8*byte_idx+:8] = i_pbits[byte_idx] ? i_a[8*byte_idx+:8] : i_b[8*byte_idx+:8];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Predicate result
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int byte_idx = 0; byte_idx < LANE_B; byte_idx++) begin
      case (vcond_e'(i_ctl.fn[2:0]))
        VCOND_EQ:  cond[byte_idx] = el_eq[byte_idx];
        VCOND_NE:  cond[byte_idx] = !el_eq[byte_idx];
        VCOND_LT:  cond[byte_idx] = el_lt[byte_idx];
        VCOND_LE:  cond[byte_idx] = el_lt[byte_idx] || el_eq[byte_idx];
        VCOND_GT:  cond[byte_idx] = !el_lt[byte_idx] && !el_eq[byte_idx];
        VCOND_GE:  cond[byte_idx] = !el_lt[byte_idx];
        VCOND_LTU: cond[byte_idx] = el_ltu[byte_idx];
        default:   cond[byte_idx] = !el_ltu[byte_idx];
      endcase
    end
    // The ACS decision is set where va - vb beats va + vb, which is a negative vb
    o_pbyte = (i_ctl.cls == VCLS_ACS) ? el_b_sign : cond;
  end

endmodule
