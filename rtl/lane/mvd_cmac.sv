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
    input  logic  [ WORD_W-1:0] i_b,
    input  logic  [ WORD_W-1:0] i_c,
    input  logic  [  ACC_W-1:0] i_acc_rd,
    // Age 3
    input  vctl_t               i_ctl_a3,
    input  logic                i_scale_en,
    input  logic  [SCALE_W-1:0] i_scale,
    // Age 4
    input  vctl_t               i_ctl_a4,
    input  logic  [  ACC_W-1:0] i_acc,
    output logic  [ WORD_W-1:0] o_res0,
    output logic  [ WORD_W-1:0] o_res1,
    output logic  [  ACC_W-1:0] o_acc_nxt
);

  localparam int PROD_W = 2 * PART_W;
  localparam int Q_W = ACC_PART_W + 1;
  localparam int X_W = 36;

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [Q_W-1:0] q_t;
  typedef logic signed [X_W-1:0] x_t;

  logic                     en_a2;
  logic                     en_a3;
  logic signed [      15:0] x_re;
  logic signed [      15:0] x_im;
  logic signed [      15:0] y_re;
  logic signed [      15:0] y_im;
  prod_t                    p_rr_nxt;
  prod_t                    p_ii_nxt;
  prod_t                    p_ri_nxt;
  prod_t                    p_ir_nxt;
  q_t                       round_nxt[2];

  prod_t                    p_rr_r;
  prod_t                    p_ii_r;
  prod_t                    p_ri_r;
  prod_t                    p_ir_r;
  logic        [WORD_W-1:0] a_r;
  q_t                       round_r  [2];

  x_t                       first    [2];
  x_t                       second   [2];
  logic        [       1:0] subtract;
  q_t                       q_nxt    [2];
  logic        [WORD_W-1:0] cbfly_nxt[2];

  q_t                       q_r      [2];
  logic        [WORD_W-1:0] cbfly_r  [2];

  // ---------------------------------------------------------------------------
  // Partial products (age 2)
  // ---------------------------------------------------------------------------

  // vcbfly multiplies w (vb) by b (va + 1), the others va by vb
  always_comb begin
    if (i_ctl_a2.cls == VCLS_CBFLY) begin
      x_re = $signed(i_b[15:0]);
      x_im = $signed(i_b[31:16]);
      y_re = $signed(i_c[15:0]);
      y_im = $signed(i_c[31:16]);
    end else begin
      x_re = $signed(i_a[15:0]);
      x_im = $signed(i_a[31:16]);
      y_re = $signed(i_b[15:0]);
      y_im = $signed(i_b[31:16]);
    end
    p_rr_nxt = x_re * y_re;
    p_ii_nxt = x_im * y_im;
    p_ri_nxt = x_re * y_im;
    p_ir_nxt = x_im * y_re;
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
      p_rr_r  <= p_rr_nxt;
      p_ii_r  <= p_ii_nxt;
      p_ri_r  <= p_ri_nxt;
      p_ir_r  <= p_ir_nxt;
      a_r     <= i_a;
      round_r <= round_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Complex sum (age 3)
  // ---------------------------------------------------------------------------

  // Each part is first + second or first - second of two products. The
  // vcmac subtract is applied in the accumulate stage instead, so that no
  // part needs a negated sum here.
  always_comb begin
    x_t rr;
    x_t ii;
    x_t ri;
    x_t ir;
    rr          = x_t'(p_rr_r);
    ii          = x_t'(p_ii_r);
    ri          = x_t'(p_ri_r);
    ir          = x_t'(p_ir_r);
    first[0]    = rr;
    second[0]   = ii;
    subtract[0] = 1'b1;
    first[1]    = ri;
    second[1]   = ir;
    subtract[1] = 1'b0;
    if (i_ctl_a3.cls == VCLS_CBFLY && i_ctl_a3.fn[BFLY_FN_MINUS_J]) begin
      first[0]    = ir;
      second[0]   = ri;
      subtract[0] = 1'b0;
      first[1]    = ii;
      second[1]   = rr;
      subtract[1] = 1'b1;
    end else if (i_ctl_a3.cls != VCLS_CBFLY && i_ctl_a3.fn[CMAC_FN_CONJ]) begin
      subtract[0] = 1'b0;
      first[1]    = ir;
      second[1]   = ri;
      subtract[1] = 1'b1;
    end
    if (i_ctl_a3.cls == VCLS_MULQ) begin
      second[0] = '0;
      second[1] = '0;
      first[1]  = ii;
    end
  end

  // vcbfly rounds once, on a x 2^15 plus or minus the exact product. Every
  // part is one sum of four terms.
  always_comb begin
    logic [SCALE_W-1:0] shift;
    x_t                 rnd;
    x_t                 a_part;
    x_t                 x_plus;
    x_t                 x_minus;
    shift = i_scale_en ? i_scale : '0;
    rnd   = x_t'(1) <<< (5'd14 + 5'(shift));
    for (int part = 0; part < 2; part++) begin
      a_part = x_t'($signed(a_r[PART_W*part+:PART_W])) <<< 15;
      if (subtract[part]) begin
        x_plus  = a_part + rnd + first[part] - second[part];
        x_minus = a_part + rnd - first[part] + second[part];
      end else begin
        x_plus  = a_part + rnd + first[part] + second[part];
        x_minus = a_part + rnd - first[part] - second[part];
      end
      cbfly_nxt[0][PART_W*part+:PART_W] = sat16(48'(x_plus >>> (5'd15 + 5'(shift))));
      cbfly_nxt[1][PART_W*part+:PART_W] = sat16(48'(x_minus >>> (5'd15 + 5'(shift))));
    end
  end

  always_comb begin
    for (int part = 0; part < 2; part++) begin
      x_t rnd;
      x_t sum;
      rnd = (i_ctl_a3.cls inside {VCLS_CMUL, VCLS_MULQ}) ? x_t'(1 << 14) : '0;
      if (subtract[part]) sum = first[part] - second[part] + rnd;
      else sum = first[part] + second[part] + rnd;
      if (i_ctl_a3.cls == VCLS_ACCRD) q_nxt[part] = round_r[part] >>> i_ctl_a3.fn;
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
      base    = i_ctl_a4.fn[CMAC_FN_ZERO] ? '0 : i_acc[ACC_PART_W*part+:ACC_PART_W];
      product = q_r[part][ACC_PART_W-1:0];
      if (i_ctl_a4.fn[CMAC_FN_SUB]) o_acc_nxt[ACC_PART_W*part+:ACC_PART_W] = base - product;
      else o_acc_nxt[ACC_PART_W*part+:ACC_PART_W] = base + product;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_scale_only_on_cbfly :
  assert property (i_ctl_a3.valid && i_scale_en |-> i_ctl_a3.cls == VCLS_CBFLY);

  // The control pipeline outside moves in step with the product registers
  a_stage_in_step :
  assert property (en_a2 |=> !i_ctl_a3.valid || i_ctl_a3.cls == $past(i_ctl_a2.cls));

endmodule
