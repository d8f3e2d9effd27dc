// -----------------------------------------------------------------------------
// mvd_sagu.sv
// Scalar address generation and access checks
// -----------------------------------------------------------------------------

module mvd_sagu
  import mvd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_kill,

    // Issue, age 0
    input logic                    i_valid,
    input slot_word_t              i_slot,
    input logic       [WORD_W-1:0] i_base,
    input logic       [WORD_W-1:0] i_index,
    input logic       [WORD_W-1:0] i_st_data,

    // Base update of ages 1 to 4, commit last
    output logic [COMMIT_AGE-1:0]                 o_base_valid,
    output logic [COMMIT_AGE-1:0][SREG_IDX_W-1:0] o_base_idx,
    output logic [COMMIT_AGE-1:0][    WORD_W-1:0] o_base_data,

    // Load access, age 2
    output logic                       o_ld_valid,
    output logic     [DMEM_ADDR_W-1:0] o_ld_addr,
    output ls_size_e                   o_ld_size,
    output logic     [ SREG_IDX_W-1:0] o_ld_idx,

    // Store of age 2, for the watchpoints
    output logic o_st2_valid,

    // Store commit, age 4
    output logic                       o_st_valid,
    output logic     [DMEM_ADDR_W-1:0] o_st_addr,
    output ls_size_e                   o_st_size,
    output logic     [     WORD_W-1:0] o_st_data,

    // Precise trap, age 3
    output trap_report_t o_trap
);

  // Each format view of the slot word uses some of its fields
  /* verilator lint_off UNUSEDSIGNAL */
  s_i_fmt_t                                      slot_i;
  s_r_fmt_t                                      slot_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                          dec_load;
  logic                                          dec_store;
  logic                                          dec_pm;
  logic                                          dec_indexed;
  ls_size_e                                      dec_size;
  logic        [     WORD_W-1:0]                 dec_offset;

  // Age 1
  logic                                          ex_valid_r;
  logic                                          ex_load_r;
  logic                                          ex_store_r;
  logic                                          ex_pm_r;
  ls_size_e                                      ex_size_r;
  logic        [ SREG_IDX_W-1:0]                 ex_rd_r;
  logic        [ SREG_IDX_W-1:0]                 ex_base_idx_r;
  logic        [     WORD_W-1:0]                 ex_base_r;
  logic        [     WORD_W-1:0]                 ex_sum_r;
  logic        [     WORD_W-1:0]                 ex_st_data_r;
  logic        [     WORD_W-1:0]                 ea;
  logic                                          misaligned;
  logic                                          out_of_range;

  // Ages 2 to 4
  logic        [ COMMIT_AGE-1:1]                 base_valid_r;
  logic        [ COMMIT_AGE-1:1][SREG_IDX_W-1:0] base_idx_r;
  logic        [ COMMIT_AGE-1:1][    WORD_W-1:0] base_data_r;

  logic                                          ac_load_r;
  logic                                          ac_store_r;
  logic                                          ac_trap_r;
  trap_cause_e                                   ac_cause_r;
  logic        [     WORD_W-1:0]                 ac_ea_r;
  ls_size_e                                      ac_size_r;
  logic        [ SREG_IDX_W-1:0]                 ac_rd_r;
  logic        [     WORD_W-1:0]                 ac_st_data_r;

  logic                                          tr_trap_r;
  trap_cause_e                                   tr_cause_r;
  logic        [     WORD_W-1:0]                 tr_ea_r;
  logic                                          tr_store_r;
  ls_size_e                                      tr_size_r;
  logic        [     WORD_W-1:0]                 tr_st_data_r;

  logic                                          cm_store_r;
  logic        [DMEM_ADDR_W-1:0]                 cm_addr_r;
  ls_size_e                                      cm_size_r;
  logic        [     WORD_W-1:0]                 cm_st_data_r;

  // ---------------------------------------------------------------------------
  // Decode, age 0
  // ---------------------------------------------------------------------------

  assign slot_i = s_i_fmt_t'(i_slot);
  assign slot_r = s_r_fmt_t'(i_slot);

  always_comb begin
    dec_load    = 1'b0;
    dec_store   = 1'b0;
    dec_pm      = 1'b0;
    dec_indexed = 1'b0;
    dec_size    = SIZE_W;

    case (sls_op_e'(slot_i.op))
      SLS_LDB, SLS_LDB_PM:   dec_size = SIZE_B;
      SLS_LDBU, SLS_LDBU_PM: dec_size = SIZE_BU;
      SLS_LDH, SLS_LDH_PM:   dec_size = SIZE_H;
      SLS_LDHU, SLS_LDHU_PM: dec_size = SIZE_HU;
      SLS_STB, SLS_STB_PM:   dec_size = SIZE_B;
      SLS_STH, SLS_STH_PM:   dec_size = SIZE_H;
      SLS_LD_X, SLS_ST_X:    dec_size = ls_size_e'(slot_r.fn);
      default:               dec_size = SIZE_W;
    endcase

    case (sls_op_e'(slot_i.op))
      SLS_LDB, SLS_LDBU, SLS_LDH, SLS_LDHU, SLS_LDW: dec_load = 1'b1;
      SLS_STB, SLS_STH, SLS_STW:                     dec_store = 1'b1;
      SLS_LDB_PM, SLS_LDBU_PM, SLS_LDH_PM, SLS_LDHU_PM, SLS_LDW_PM: begin
        dec_load = 1'b1;
        dec_pm   = 1'b1;
      end
      SLS_STB_PM, SLS_STH_PM, SLS_STW_PM: begin
        dec_store = 1'b1;
        dec_pm    = 1'b1;
      end
      SLS_LD_X: begin
        dec_load    = 1'b1;
        dec_indexed = 1'b1;
      end
      SLS_ST_X: begin
        dec_store   = 1'b1;
        dec_indexed = 1'b1;
      end
      default:                                       ;
    endcase
  end

  // The sum is formed at age 0, so that the post-modify result leaves a flop
  // on its way to the bypass of the scalar register reads
  assign dec_offset = dec_indexed ? i_index : {{(WORD_W - 10) {slot_i.imm[9]}}, slot_i.imm};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ex_valid_r <= 1'b0;
    else ex_valid_r <= i_valid && (dec_load || dec_store) && !i_kill;
  end

  always_ff @(posedge i_clk) begin
    ex_load_r     <= dec_load;
    ex_store_r    <= dec_store;
    ex_pm_r       <= dec_pm;
    ex_size_r     <= dec_size;
    ex_rd_r       <= slot_i.rd;
    ex_base_idx_r <= slot_i.rs1;
    ex_base_r     <= i_base;
    ex_sum_r      <= i_base + dec_offset;
    ex_st_data_r  <= i_st_data;
  end

  // ---------------------------------------------------------------------------
  // Address and checks, age 1
  // ---------------------------------------------------------------------------

  always_comb begin
    ea = ex_pm_r ? ex_base_r : ex_sum_r;

    case (ex_size_r)
      SIZE_H, SIZE_HU: misaligned = ea[0];
      SIZE_W:          misaligned = ea[1:0] != 2'b00;
      default:         misaligned = 1'b0;
    endcase
    out_of_range = ea[WORD_W-1:DMEM_ADDR_W] != '0;
  end

  // ---------------------------------------------------------------------------
  // Base update pipeline
  // ---------------------------------------------------------------------------

  // The update is written whether or not the access traps. A trap that is
  // taken kills it at commit together with the rest of the packet.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_valid_r <= '0;
    end else begin
      base_valid_r[1] <= ex_valid_r && ex_pm_r && !i_kill;
      for (int age = 2; age < COMMIT_AGE; age++) begin
        base_valid_r[age] <= base_valid_r[age-1] && !i_kill;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    base_idx_r[1]  <= ex_base_idx_r;
    base_data_r[1] <= ex_sum_r;
    for (int age = 2; age < COMMIT_AGE; age++) begin
      base_idx_r[age]  <= base_idx_r[age-1];
      base_data_r[age] <= base_data_r[age-1];
    end
  end

  always_comb begin
    o_base_valid[0] = ex_valid_r && ex_pm_r;
    o_base_idx[0]   = ex_base_idx_r;
    o_base_data[0]  = ex_sum_r;
    for (int age = 1; age < COMMIT_AGE; age++) begin
      o_base_valid[age] = base_valid_r[age];
      o_base_idx[age]   = base_idx_r[age];
      o_base_data[age]  = base_data_r[age];
    end
    o_base_valid[COMMIT_AGE-1] = base_valid_r[COMMIT_AGE-1] && !i_kill;
  end

  // ---------------------------------------------------------------------------
  // Access pipeline
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ac_load_r  <= 1'b0;
      ac_store_r <= 1'b0;
      ac_trap_r  <= 1'b0;
      tr_trap_r  <= 1'b0;
      tr_store_r <= 1'b0;
      cm_store_r <= 1'b0;
    end else begin
      ac_load_r  <= ex_valid_r && ex_load_r && !misaligned && !out_of_range && !i_kill;
      ac_store_r <= ex_valid_r && ex_store_r && !misaligned && !out_of_range && !i_kill;
      ac_trap_r  <= ex_valid_r && (misaligned || out_of_range) && !i_kill;
      tr_trap_r  <= ac_trap_r && !i_kill;
      tr_store_r <= ac_store_r && !i_kill;
      cm_store_r <= tr_store_r && !i_kill;
    end
  end

  // Misalignment is reported ahead of the range error
  always_ff @(posedge i_clk) begin
    ac_cause_r   <= misaligned ? TRAP_DMEM_ALIGN : TRAP_DMEM_RANGE;
    ac_ea_r      <= ea;
    ac_size_r    <= ex_size_r;
    ac_rd_r      <= ex_rd_r;
    ac_st_data_r <= ex_st_data_r;

    tr_cause_r   <= ac_cause_r;
    tr_ea_r      <= ac_ea_r;
    tr_size_r    <= ac_size_r;
    tr_st_data_r <= ac_st_data_r;

    cm_addr_r    <= tr_ea_r[DMEM_ADDR_W-1:0];
    cm_size_r    <= tr_size_r;
    cm_st_data_r <= tr_st_data_r;
  end

  assign o_ld_valid   = ac_load_r;
  assign o_ld_addr    = ac_ea_r[DMEM_ADDR_W-1:0];
  assign o_ld_size    = ac_size_r;
  assign o_ld_idx     = ac_rd_r;

  assign o_st2_valid  = ac_store_r;
  assign o_st_valid   = cm_store_r && !i_kill;
  assign o_st_addr    = cm_addr_r;
  assign o_st_size    = cm_size_r;
  assign o_st_data    = cm_st_data_r;

  assign o_trap.valid = tr_trap_r && !i_kill;
  assign o_trap.cause = tr_cause_r;
  assign o_trap.tval  = tr_ea_r;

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
  assert property (!$isunknown({o_st_valid, o_base_valid[COMMIT_AGE-1], o_trap.valid}));

  a_access_or_trap :
  assert property ($onehot0({ac_load_r, ac_store_r, ac_trap_r}));

  a_store_size :
  assert property (o_st_valid |-> o_st_size inside {SIZE_B, SIZE_H, SIZE_W});

  a_store_aligned :
  assert property (o_st_valid && (o_st_size == SIZE_W) |-> o_st_addr[1:0] == 2'b00);

  a_trap_cause :
  assert property (o_trap.valid |-> o_trap.cause inside {TRAP_DMEM_ALIGN, TRAP_DMEM_RANGE});

endmodule
