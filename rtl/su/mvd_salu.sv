// -----------------------------------------------------------------------------
// mvd_salu.sv
// Scalar ALU, compare and predicate logic of S0 or S1
// -----------------------------------------------------------------------------

module mvd_salu
  import mvd_pkg::*;
#(
    parameter bit HAS_BPUSH = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_kill,

    // Issue, age 0
    input logic                        i_valid,
    input slot_word_t                  i_slot,
    input logic       [    WORD_W-1:0] i_rs1_data,
    input logic       [    WORD_W-1:0] i_rs2_data,
    // movhi keeps the low half of rd only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       [    WORD_W-1:0] i_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [PRED_COUNT-1:0] i_pred,

    // Results of ages 1 to 4, commit last
    output logic [COMMIT_AGE-1:0]                 o_res_valid,
    output logic [COMMIT_AGE-1:0][SREG_IDX_W-1:0] o_res_idx,
    output logic [COMMIT_AGE-1:0][    WORD_W-1:0] o_res_data,
    output logic [COMMIT_AGE-1:0]                 o_pres_valid,
    output logic [COMMIT_AGE-1:0][PRED_IDX_W-1:0] o_pres_idx,
    output logic [COMMIT_AGE-1:0]                 o_pres_value,

    // Broadcast push at commit
    output logic              o_bpush_valid,
    output logic [WORD_W-1:0] o_bpush_data
);

  typedef enum logic [1:0] {
    KIND_REG  = 2'd0,
    KIND_CMP  = 2'd1,
    KIND_PLOG = 2'd2,
    KIND_PUSH = 2'd3
  } kind_e;

  // Each format view of the slot word uses some of its fields
  /* verilator lint_off UNUSEDSIGNAL */
  s_r_fmt_t                                  slot_r;
  s_i_fmt_t                                  slot_i;
  s_u_fmt_t                                  slot_u;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                      dec_valid;
  kind_e                                     dec_kind;
  logic     [           3:0]                 dec_fn;
  logic     [    WORD_W-1:0]                 dec_a;
  logic     [    WORD_W-1:0]                 dec_b;
  logic     [    WORD_W-1:0]                 imm10_sext;

  logic                                      ex_valid_r;
  kind_e                                     ex_kind_r;
  logic     [           3:0]                 ex_fn_r;
  logic     [SREG_IDX_W-1:0]                 ex_rd_r;
  logic     [    WORD_W-1:0]                 ex_a_r;
  logic     [    WORD_W-1:0]                 ex_b_r;

  logic     [    WORD_W-1:0]                 alu_result;
  logic                                      cmp_result;
  logic                                      plog_result;

  logic     [COMMIT_AGE-1:1]                 reg_valid_r;
  logic     [COMMIT_AGE-1:1]                 pred_valid_r;
  logic     [COMMIT_AGE-1:1]                 push_valid_r;
  logic     [COMMIT_AGE-1:1][SREG_IDX_W-1:0] idx_r;
  logic     [COMMIT_AGE-1:1][    WORD_W-1:0] data_r;

  // ---------------------------------------------------------------------------
  // Decode, age 0
  // ---------------------------------------------------------------------------

  assign slot_r     = s_r_fmt_t'(i_slot);
  assign slot_i     = s_i_fmt_t'(i_slot);
  assign slot_u     = s_u_fmt_t'(i_slot);
  assign imm10_sext = {{(WORD_W - 10) {slot_i.imm[9]}}, slot_i.imm};

  always_comb begin
    dec_valid = i_valid;
    dec_kind  = KIND_REG;
    dec_fn    = ALU_ADD;
    dec_a     = i_rs1_data;
    dec_b     = i_rs2_data;

    case (s_op_e'(slot_r.op))
      S_ALU:   dec_fn = slot_r.fn;
      S_ADDI:  dec_b = imm10_sext;
      S_ANDI: begin
        dec_fn = ALU_AND;
        dec_b  = imm10_sext;
      end
      S_ORI: begin
        dec_fn = ALU_OR;
        dec_b  = imm10_sext;
      end
      S_XORI: begin
        dec_fn = ALU_XOR;
        dec_b  = imm10_sext;
      end
      S_SLLI: begin
        dec_fn = ALU_SLL;
        dec_b  = imm10_sext;
      end
      S_SRLI: begin
        dec_fn = ALU_SRL;
        dec_b  = imm10_sext;
      end
      S_SRAI: begin
        dec_fn = ALU_SRA;
        dec_b  = imm10_sext;
      end
      S_MOVI: begin
        dec_a = '0;
        dec_b = {{(WORD_W - 16) {slot_u.imm[15]}}, slot_u.imm};
      end
      S_MOVHI: begin
        dec_fn = ALU_OR;
        dec_a  = {slot_u.imm, 16'h0000};
        dec_b  = {16'h0000, i_rd_data[15:0]};
      end
      S_CMP: begin
        dec_kind = KIND_CMP;
        dec_fn   = {1'b0, slot_r.rd[5:3]};
      end
      S_CMPI: begin
        dec_kind = KIND_CMP;
        dec_fn   = {1'b0, slot_i.rd[5:3]};
        dec_b    = imm10_sext;
      end
      S_PLOG: begin
        dec_kind = KIND_PLOG;
        dec_fn   = slot_r.fn;
        dec_a    = WORD_W'(i_pred[slot_r.rs1[PRED_IDX_W-1:0]]);
        dec_b    = WORD_W'(i_pred[slot_r.rs2[PRED_IDX_W-1:0]]);
      end
      S_BPUSH: begin
        dec_kind  = KIND_PUSH;
        dec_valid = i_valid && HAS_BPUSH;
      end
      // The MAC takes S_MUL, so the ALU leaves it and NOP alone
      default: dec_valid = 1'b0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ex_valid_r <= 1'b0;
    else ex_valid_r <= dec_valid && !i_kill;
  end

  always_ff @(posedge i_clk) begin
    ex_kind_r <= dec_kind;
    ex_fn_r   <= dec_fn;
    ex_rd_r   <= slot_r.rd;
    ex_a_r    <= dec_a;
    ex_b_r    <= dec_b;
  end

  // ---------------------------------------------------------------------------
  // Execute, age 1
  // ---------------------------------------------------------------------------

  function automatic logic [5:0] count_leading_zeros(logic [WORD_W-1:0] value);
    logic [5:0] count;
    logic       found;
    count = 6'd32;
    found = 1'b0;
    for (int bit_index = WORD_W - 1; bit_index >= 0; bit_index--) begin
      if (value[bit_index] && !found) begin
        count = 6'(WORD_W - 1 - bit_index);
        found = 1'b1;
      end
    end
    return count;
  endfunction

  always_comb begin
    logic signed [WORD_W-1:0] a_signed;
    logic signed [WORD_W-1:0] b_signed;
    logic                     lt_signed;
    logic                     lt_unsigned;

    a_signed    = ex_a_r;
    b_signed    = ex_b_r;
    lt_signed   = a_signed < b_signed;
    lt_unsigned = ex_a_r < ex_b_r;

    case (alu_fn_e'(ex_fn_r))
      ALU_ADD:  alu_result = ex_a_r + ex_b_r;
      ALU_SUB:  alu_result = ex_a_r - ex_b_r;
      ALU_AND:  alu_result = ex_a_r & ex_b_r;
      ALU_OR:   alu_result = ex_a_r | ex_b_r;
      ALU_XOR:  alu_result = ex_a_r ^ ex_b_r;
      ALU_SLL:  alu_result = ex_a_r << ex_b_r[4:0];
      ALU_SRL:  alu_result = ex_a_r >> ex_b_r[4:0];
      ALU_SRA:  alu_result = a_signed >>> ex_b_r[4:0];
      ALU_SLT:  alu_result = WORD_W'(lt_signed);
      ALU_SLTU: alu_result = WORD_W'(lt_unsigned);
      ALU_MIN:  alu_result = lt_signed ? ex_a_r : ex_b_r;
      ALU_MAX:  alu_result = lt_signed ? ex_b_r : ex_a_r;
      ALU_MINU: alu_result = lt_unsigned ? ex_a_r : ex_b_r;
      ALU_MAXU: alu_result = lt_unsigned ? ex_b_r : ex_a_r;
      ALU_CLZ:  alu_result = WORD_W'(count_leading_zeros(ex_a_r));
      ALU_ABS:  alu_result = ex_a_r[WORD_W-1] ? (~ex_a_r + 1'b1) : ex_a_r;
    endcase

    case (cond_e'(ex_fn_r[2:0]))
      COND_EQ:  cmp_result = ex_a_r == ex_b_r;
      COND_NE:  cmp_result = ex_a_r != ex_b_r;
      COND_LT:  cmp_result = lt_signed;
      COND_GE:  cmp_result = !lt_signed;
      COND_LTU: cmp_result = lt_unsigned;
      COND_GEU: cmp_result = !lt_unsigned;
      default:  cmp_result = 1'b0;
    endcase

    case (plog_fn_e'(ex_fn_r))
      PLOG_AND:  plog_result = ex_a_r[0] & ex_b_r[0];
      PLOG_OR:   plog_result = ex_a_r[0] | ex_b_r[0];
      PLOG_XOR:  plog_result = ex_a_r[0] ^ ex_b_r[0];
      PLOG_ANDN: plog_result = ex_a_r[0] & !ex_b_r[0];
      default:   plog_result = 1'b0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Result pipeline, ages 2 to 4
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reg_valid_r  <= '0;
      pred_valid_r <= '0;
      push_valid_r <= '0;
    end else begin
      reg_valid_r[1]  <= ex_valid_r && (ex_kind_r == KIND_REG) && !i_kill;
      pred_valid_r[1] <= ex_valid_r && (ex_kind_r inside {KIND_CMP, KIND_PLOG}) && !i_kill;
      push_valid_r[1] <= ex_valid_r && (ex_kind_r == KIND_PUSH) && !i_kill;
      for (int age = 2; age < COMMIT_AGE; age++) begin
        reg_valid_r[age]  <= reg_valid_r[age-1] && !i_kill;
        pred_valid_r[age] <= pred_valid_r[age-1] && !i_kill;
        push_valid_r[age] <= push_valid_r[age-1] && !i_kill;
      end
    end
  end

  // Compare and plog results travel in bit 0 of the data pipeline, and a push
  // carries its rs1 value there.
  always_ff @(posedge i_clk) begin
    idx_r[1] <= ex_rd_r;
    case (ex_kind_r)
      KIND_REG:  data_r[1] <= alu_result;
      KIND_CMP:  data_r[1] <= WORD_W'(cmp_result);
      KIND_PLOG: data_r[1] <= WORD_W'(plog_result);
      default:   data_r[1] <= ex_a_r;
    endcase
    for (int age = 2; age < COMMIT_AGE; age++) begin
      idx_r[age]  <= idx_r[age-1];
      data_r[age] <= data_r[age-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  always_comb begin
    o_res_valid[0]  = ex_valid_r && (ex_kind_r == KIND_REG);
    o_res_idx[0]    = ex_rd_r;
    o_res_data[0]   = alu_result;
    o_pres_valid[0] = ex_valid_r && (ex_kind_r inside {KIND_CMP, KIND_PLOG});
    o_pres_idx[0]   = ex_rd_r[PRED_IDX_W-1:0];
    o_pres_value[0] = (ex_kind_r == KIND_CMP) ? cmp_result : plog_result;

    for (int age = 1; age < COMMIT_AGE; age++) begin
      o_res_valid[age]  = reg_valid_r[age];
      o_res_idx[age]    = idx_r[age];
      o_res_data[age]   = data_r[age];
      o_pres_valid[age] = pred_valid_r[age];
      o_pres_idx[age]   = idx_r[age][PRED_IDX_W-1:0];
      o_pres_value[age] = data_r[age][0];
    end

    // Commit is dropped by a kill in the same cycle
    o_res_valid[COMMIT_AGE-1]  = reg_valid_r[COMMIT_AGE-1] && !i_kill;
    o_pres_valid[COMMIT_AGE-1] = pred_valid_r[COMMIT_AGE-1] && !i_kill;
  end

  assign o_bpush_valid = push_valid_r[COMMIT_AGE-1] && !i_kill;
  assign o_bpush_data  = data_r[COMMIT_AGE-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_valid_known :
  assert property (!$isunknown(i_valid));

  a_slot_known :
  assert property (i_valid |-> !$isunknown(i_slot));

  a_commit_known :
  assert property (!$isunknown({o_res_valid, o_pres_valid, o_bpush_valid}));

  a_one_result_kind :
  assert property ($onehot0(
      {o_res_valid[COMMIT_AGE-1], o_pres_valid[COMMIT_AGE-1], o_bpush_valid}
  ));

  if (!HAS_BPUSH) begin : g_no_push
    a_no_push :
    assert property (!o_bpush_valid);
  end

endmodule
