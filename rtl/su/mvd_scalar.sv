// -----------------------------------------------------------------------------
// mvd_scalar.sv
// Scalar unit top
// -----------------------------------------------------------------------------

module mvd_scalar
  import mvd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Issue, age 0
    input logic       i_su_valid,
    input pc_t        i_su_pc,
    input slot_word_t i_su_s0,
    input slot_word_t i_su_s1,
    input slot_word_t i_su_sls,

    // csrr result or jal link, age 0
    input logic                  i_ctl_wr_valid,
    input logic [SREG_IDX_W-1:0] i_ctl_wr_idx,
    input logic [    WORD_W-1:0] i_ctl_wr_data,

    // Front end reads with bypass
    input  logic [SREG_IDX_W-1:0] i_rd_idx [4],
    output logic [    WORD_W-1:0] o_rd_data[4],
    output logic [PRED_COUNT-1:0] o_pred,

    // Vector-to-scalar writes, commit cycle
    input logic                  i_v2s_valid[2],
    input logic [SREG_IDX_W-1:0] i_v2s_idx  [2],
    input logic [    WORD_W-1:0] i_v2s_data [2],

    input  logic         i_kill,
    output trap_report_t o_trap,

    // DMEM access of age 2, for the watchpoints
    output dbg_access_t o_dbg_access,

    output logic              o_bpush_valid,
    output logic [WORD_W-1:0] o_bpush_data,

    // DMEM external ports
    input  dmem_req_t                   i_dmem_dma_req,
    output logic                        o_dmem_dma_grant,
    input  dmem_req_t                   i_dmem_axi_req,
    output logic                        o_dmem_axi_grant,
    output logic                        o_dmem_rvalid_dma,
    output logic                        o_dmem_rvalid_axi,
    output logic      [DMEM_LINE_W-1:0] o_dmem_rdata,

    output trace_srf_t  o_trace_srf [TRACE_SRF_PORTS],
    output trace_pred_t o_trace_pred[              2],
    output trace_dmem_t o_trace_dmem
);

  // ===========================================================================
  // Port numbering
  // ===========================================================================

  // Write ports in the priority order of the programming model
  localparam int WR_LOAD = 0;
  localparam int WR_MAC = 1;
  localparam int WR_S0 = 2;
  localparam int WR_S1 = 3;
  localparam int WR_SAGU = 4;
  localparam int WR_V2S0 = 5;
  localparam int WR_V2S1 = 6;
  localparam int WR_CTL = 7;
  localparam int NUM_WR = TRACE_SRF_PORTS;

  // Read ports: three per slot, then the front end
  localparam int RD_S0 = 0;
  localparam int RD_S1 = 3;
  localparam int RD_SLS = 6;
  localparam int RD_EXT = 9;
  localparam int NUM_RD = RD_EXT + 4;

  // Results in flight: four at ages 1 and 2, six at age 3
  localparam int NUM_BYP = 14;
  localparam int NUM_PBYP = 6;
  localparam int NUM_PWR = 2;

  // ===========================================================================
  // Signals
  // ===========================================================================

  s_r_fmt_t                                   s0_fmt;
  // Slot views are read for their register fields only
  /* verilator lint_off UNUSEDSIGNAL */
  s_r_fmt_t                                   s1_fmt;
  s_r_fmt_t                                   sls_fmt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                       s0_issue;
  logic                                       s1_issue;
  logic                                       sls_issue;
  logic                                       s0_is_mac;

  logic     [ SREG_IDX_W-1:0]                 rd_idx              [  NUM_RD];
  logic     [     WORD_W-1:0]                 rd_data             [  NUM_RD];

  logic     [ COMMIT_AGE-1:0]                 s0_res_valid;
  logic     [ COMMIT_AGE-1:0][SREG_IDX_W-1:0] s0_res_idx;
  logic     [ COMMIT_AGE-1:0][    WORD_W-1:0] s0_res_data;
  logic     [ COMMIT_AGE-1:0]                 s0_pres_valid;
  logic     [ COMMIT_AGE-1:0][PRED_IDX_W-1:0] s0_pres_idx;
  logic     [ COMMIT_AGE-1:0]                 s0_pres_value;
  logic     [ COMMIT_AGE-1:0]                 s1_res_valid;
  logic     [ COMMIT_AGE-1:0][SREG_IDX_W-1:0] s1_res_idx;
  logic     [ COMMIT_AGE-1:0][    WORD_W-1:0] s1_res_data;
  logic     [ COMMIT_AGE-1:0]                 s1_pres_valid;
  logic     [ COMMIT_AGE-1:0][PRED_IDX_W-1:0] s1_pres_idx;
  logic     [ COMMIT_AGE-1:0]                 s1_pres_value;
  logic                                       s0_push_unused;
  logic     [     WORD_W-1:0]                 s0_push_data_unused;

  logic                                       mac3_valid;
  logic     [ SREG_IDX_W-1:0]                 mac3_idx;
  logic     [     WORD_W-1:0]                 mac3_data;
  logic                                       mac4_valid;
  logic     [ SREG_IDX_W-1:0]                 mac4_idx;
  logic     [     WORD_W-1:0]                 mac4_data;

  logic     [ COMMIT_AGE-1:0]                 base_valid;
  logic     [ COMMIT_AGE-1:0][SREG_IDX_W-1:0] base_idx;
  logic     [ COMMIT_AGE-1:0][    WORD_W-1:0] base_data;
  logic                                       ld_valid;
  logic     [DMEM_ADDR_W-1:0]                 ld_addr;
  ls_size_e                                   ld_size;
  logic     [ SREG_IDX_W-1:0]                 ld_idx;
  logic                                       st_valid;
  logic     [DMEM_ADDR_W-1:0]                 st_addr;
  ls_size_e                                   st_size;
  logic     [     WORD_W-1:0]                 st_data;

  logic                                       ld3_valid;
  logic     [ SREG_IDX_W-1:0]                 ld3_idx;
  logic     [     WORD_W-1:0]                 ld3_data;
  logic                                       ld4_valid;
  logic     [ SREG_IDX_W-1:0]                 ld4_idx;
  logic     [     WORD_W-1:0]                 ld4_data;

  logic     [ COMMIT_AGE-1:0]                 ctl_valid_r;
  logic     [ COMMIT_AGE-1:0][SREG_IDX_W-1:0] ctl_idx_r;
  logic     [ COMMIT_AGE-1:0][    WORD_W-1:0] ctl_data_r;

  logic                                       wr_valid            [  NUM_WR];
  logic     [ SREG_IDX_W-1:0]                 wr_idx              [  NUM_WR];
  logic     [     WORD_W-1:0]                 wr_data             [  NUM_WR];
  logic                                       byp_valid           [ NUM_BYP];
  logic     [ SREG_IDX_W-1:0]                 byp_idx             [ NUM_BYP];
  logic     [     WORD_W-1:0]                 byp_data            [ NUM_BYP];
  logic                                       pwr_valid           [ NUM_PWR];
  logic     [ PRED_IDX_W-1:0]                 pwr_idx             [ NUM_PWR];
  logic                                       pwr_value           [ NUM_PWR];
  logic                                       pbyp_valid          [NUM_PBYP];
  logic     [ PRED_IDX_W-1:0]                 pbyp_idx            [NUM_PBYP];
  logic                                       pbyp_value          [NUM_PBYP];

  pc_t                                        pc_unused;

  // ===========================================================================
  // Issue, age 0
  // ===========================================================================

  assign s0_fmt    = s_r_fmt_t'(i_su_s0);
  assign s1_fmt    = s_r_fmt_t'(i_su_s1);
  assign sls_fmt   = s_r_fmt_t'(i_su_sls);
  assign s0_is_mac = s_op_e'(s0_fmt.op) == S_MUL;
  assign pc_unused = i_su_pc;

  // A false predicate turns the operation into a NOP
  assign s0_issue  = i_su_valid && (o_pred[s0_fmt.pred] ^ s0_fmt.pred_neg);
  assign s1_issue  = i_su_valid && (o_pred[s1_fmt.pred] ^ s1_fmt.pred_neg);
  assign sls_issue = i_su_valid && (o_pred[sls_fmt.pred] ^ sls_fmt.pred_neg);

  // Operand fields are read whatever the format, and unused values are ignored
  always_comb begin
    rd_idx[RD_S0+0]  = s0_fmt.rs1;
    rd_idx[RD_S0+1]  = s0_fmt.rs2;
    rd_idx[RD_S0+2]  = s0_fmt.rd;
    rd_idx[RD_S1+0]  = s1_fmt.rs1;
    rd_idx[RD_S1+1]  = s1_fmt.rs2;
    rd_idx[RD_S1+2]  = s1_fmt.rd;
    rd_idx[RD_SLS+0] = sls_fmt.rs1;
    rd_idx[RD_SLS+1] = sls_fmt.rs2;
    rd_idx[RD_SLS+2] = sls_fmt.rd;
    for (int port = 0; port < 4; port++) begin
      rd_idx[RD_EXT+port] = i_rd_idx[port];
      o_rd_data[port]     = rd_data[RD_EXT+port];
    end
  end

  // ===========================================================================
  // Execution units
  // ===========================================================================

  mvd_salu #(
      .HAS_BPUSH(1'b0)
  ) u_salu0 (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_kill       (i_kill),
      .i_valid      (s0_issue && !s0_is_mac),
      .i_slot       (i_su_s0),
      .i_rs1_data   (rd_data[RD_S0+0]),
      .i_rs2_data   (rd_data[RD_S0+1]),
      .i_rd_data    (rd_data[RD_S0+2]),
      .i_pred       (o_pred),
      .o_res_valid  (s0_res_valid),
      .o_res_idx    (s0_res_idx),
      .o_res_data   (s0_res_data),
      .o_pres_valid (s0_pres_valid),
      .o_pres_idx   (s0_pres_idx),
      .o_pres_value (s0_pres_value),
      .o_bpush_valid(s0_push_unused),
      .o_bpush_data (s0_push_data_unused)
  );

  mvd_salu #(
      .HAS_BPUSH(1'b1)
  ) u_salu1 (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_kill       (i_kill),
      .i_valid      (s1_issue),
      .i_slot       (i_su_s1),
      .i_rs1_data   (rd_data[RD_S1+0]),
      .i_rs2_data   (rd_data[RD_S1+1]),
      .i_rd_data    (rd_data[RD_S1+2]),
      .i_pred       (o_pred),
      .o_res_valid  (s1_res_valid),
      .o_res_idx    (s1_res_idx),
      .o_res_data   (s1_res_data),
      .o_pres_valid (s1_pres_valid),
      .o_pres_idx   (s1_pres_idx),
      .o_pres_value (s1_pres_value),
      .o_bpush_valid(o_bpush_valid),
      .o_bpush_data (o_bpush_data)
  );

  mvd_smac u_smac (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_kill      (i_kill),
      .i_valid     (s0_issue && s0_is_mac),
      .i_fn        (s0_fmt.fn),
      .i_rd        (s0_fmt.rd),
      .i_a         (rd_data[RD_S0+0]),
      .i_b         (rd_data[RD_S0+1]),
      .i_c         (rd_data[RD_S0+2]),
      .o_res3_valid(mac3_valid),
      .o_res3_idx  (mac3_idx),
      .o_res3_data (mac3_data),
      .o_res4_valid(mac4_valid),
      .o_res4_idx  (mac4_idx),
      .o_res4_data (mac4_data)
  );

  // Both access kinds carry the load address of age 2. Accesses are aligned,
  // so the span is the size less one.
  logic st2_valid;

  always_comb begin
    o_dbg_access       = '0;
    o_dbg_access.valid = ld_valid || st2_valid;
    o_dbg_access.write = st2_valid;
    o_dbg_access.addr  = VMEM_ADDR_W'(ld_addr);
    case (ld_size)
      SIZE_H, SIZE_HU: o_dbg_access.span = DBG_SPAN_W'(1);
      SIZE_W:          o_dbg_access.span = DBG_SPAN_W'(3);
      default:         o_dbg_access.span = '0;
    endcase
  end

  mvd_sagu u_sagu (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_kill      (i_kill),
      .i_valid     (sls_issue),
      .i_slot      (i_su_sls),
      .i_base      (rd_data[RD_SLS+0]),
      .i_index     (rd_data[RD_SLS+1]),
      .i_st_data   (rd_data[RD_SLS+2]),
      .o_base_valid(base_valid),
      .o_base_idx  (base_idx),
      .o_base_data (base_data),
      .o_ld_valid  (ld_valid),
      .o_ld_addr   (ld_addr),
      .o_ld_size   (ld_size),
      .o_ld_idx    (ld_idx),
      .o_st2_valid (st2_valid),
      .o_st_valid  (st_valid),
      .o_st_addr   (st_addr),
      .o_st_size   (st_size),
      .o_st_data   (st_data),
      .o_trap      (o_trap)
  );

  mvd_dmem u_dmem (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_kill      (i_kill),
      .i_ld_valid  (ld_valid),
      .i_ld_addr   (ld_addr),
      .i_ld_size   (ld_size),
      .i_ld_idx    (ld_idx),
      .o_ld3_valid (ld3_valid),
      .o_ld3_idx   (ld3_idx),
      .o_ld3_data  (ld3_data),
      .o_ld4_valid (ld4_valid),
      .o_ld4_idx   (ld4_idx),
      .o_ld4_data  (ld4_data),
      .i_st_valid  (st_valid),
      .i_st_addr   (st_addr),
      .i_st_size   (st_size),
      .i_st_data   (st_data),
      .i_dma_req   (i_dmem_dma_req),
      .o_dma_grant (o_dmem_dma_grant),
      .i_axi_req   (i_dmem_axi_req),
      .o_axi_grant (o_dmem_axi_grant),
      .o_rvalid_dma(o_dmem_rvalid_dma),
      .o_rvalid_axi(o_dmem_rvalid_axi),
      .o_rdata     (o_dmem_rdata)
  );

  // ===========================================================================
  // Control write pipeline
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl_valid_r <= '0;
    end else begin
      ctl_valid_r[0] <= i_ctl_wr_valid && !i_kill;
      for (int age = 1; age < COMMIT_AGE; age++) begin
        ctl_valid_r[age] <= ctl_valid_r[age-1] && !i_kill;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    ctl_idx_r[0]  <= i_ctl_wr_idx;
    ctl_data_r[0] <= i_ctl_wr_data;
    for (int age = 1; age < COMMIT_AGE; age++) begin
      ctl_idx_r[age]  <= ctl_idx_r[age-1];
      ctl_data_r[age] <= ctl_data_r[age-1];
    end
  end

  // ===========================================================================
  // Commit writes and bypass sources
  // ===========================================================================

  always_comb begin
    wr_valid[WR_LOAD] = ld4_valid;
    wr_idx[WR_LOAD]   = ld4_idx;
    wr_data[WR_LOAD]  = ld4_data;
    wr_valid[WR_MAC]  = mac4_valid;
    wr_idx[WR_MAC]    = mac4_idx;
    wr_data[WR_MAC]   = mac4_data;
    wr_valid[WR_S0]   = s0_res_valid[COMMIT_AGE-1];
    wr_idx[WR_S0]     = s0_res_idx[COMMIT_AGE-1];
    wr_data[WR_S0]    = s0_res_data[COMMIT_AGE-1];
    wr_valid[WR_S1]   = s1_res_valid[COMMIT_AGE-1];
    wr_idx[WR_S1]     = s1_res_idx[COMMIT_AGE-1];
    wr_data[WR_S1]    = s1_res_data[COMMIT_AGE-1];
    wr_valid[WR_SAGU] = base_valid[COMMIT_AGE-1];
    wr_idx[WR_SAGU]   = base_idx[COMMIT_AGE-1];
    wr_data[WR_SAGU]  = base_data[COMMIT_AGE-1];
    wr_valid[WR_V2S0] = i_v2s_valid[0] && !i_kill;
    wr_idx[WR_V2S0]   = i_v2s_idx[0];
    wr_data[WR_V2S0]  = i_v2s_data[0];
    wr_valid[WR_V2S1] = i_v2s_valid[1] && !i_kill;
    wr_idx[WR_V2S1]   = i_v2s_idx[1];
    wr_data[WR_V2S1]  = i_v2s_data[1];
    wr_valid[WR_CTL]  = ctl_valid_r[COMMIT_AGE-1] && !i_kill;
    wr_idx[WR_CTL]    = ctl_idx_r[COMMIT_AGE-1];
    wr_data[WR_CTL]   = ctl_data_r[COMMIT_AGE-1];
  end

  // Ages 1 and 2: S0, S1, SAGU, CTL. Age 3 adds the load and the MAC in front.
  always_comb begin
    for (int age = 0; age < 2; age++) begin
      byp_valid[4*age+0] = s0_res_valid[age];
      byp_idx[4*age+0]   = s0_res_idx[age];
      byp_data[4*age+0]  = s0_res_data[age];
      byp_valid[4*age+1] = s1_res_valid[age];
      byp_idx[4*age+1]   = s1_res_idx[age];
      byp_data[4*age+1]  = s1_res_data[age];
      byp_valid[4*age+2] = base_valid[age];
      byp_idx[4*age+2]   = base_idx[age];
      byp_data[4*age+2]  = base_data[age];
      byp_valid[4*age+3] = ctl_valid_r[age];
      byp_idx[4*age+3]   = ctl_idx_r[age];
      byp_data[4*age+3]  = ctl_data_r[age];
    end

    byp_valid[8]  = ld3_valid;
    byp_idx[8]    = ld3_idx;
    byp_data[8]   = ld3_data;
    byp_valid[9]  = mac3_valid;
    byp_idx[9]    = mac3_idx;
    byp_data[9]   = mac3_data;
    byp_valid[10] = s0_res_valid[2];
    byp_idx[10]   = s0_res_idx[2];
    byp_data[10]  = s0_res_data[2];
    byp_valid[11] = s1_res_valid[2];
    byp_idx[11]   = s1_res_idx[2];
    byp_data[11]  = s1_res_data[2];
    byp_valid[12] = base_valid[2];
    byp_idx[12]   = base_idx[2];
    byp_data[12]  = base_data[2];
    byp_valid[13] = ctl_valid_r[2];
    byp_idx[13]   = ctl_idx_r[2];
    byp_data[13]  = ctl_data_r[2];
  end

  always_comb begin
    for (int age = 0; age < COMMIT_AGE - 1; age++) begin
      pbyp_valid[2*age+0] = s0_pres_valid[age];
      pbyp_idx[2*age+0]   = s0_pres_idx[age];
      pbyp_value[2*age+0] = s0_pres_value[age];
      pbyp_valid[2*age+1] = s1_pres_valid[age];
      pbyp_idx[2*age+1]   = s1_pres_idx[age];
      pbyp_value[2*age+1] = s1_pres_value[age];
    end
    pwr_valid[0] = s0_pres_valid[COMMIT_AGE-1];
    pwr_idx[0]   = s0_pres_idx[COMMIT_AGE-1];
    pwr_value[0] = s0_pres_value[COMMIT_AGE-1];
    pwr_valid[1] = s1_pres_valid[COMMIT_AGE-1];
    pwr_idx[1]   = s1_pres_idx[COMMIT_AGE-1];
    pwr_value[1] = s1_pres_value[COMMIT_AGE-1];
  end

  // ===========================================================================
  // Register file
  // ===========================================================================

  mvd_srf #(
      .NUM_RD  (NUM_RD),
      .NUM_BYP (NUM_BYP),
      .NUM_WR  (NUM_WR),
      .NUM_PBYP(NUM_PBYP),
      .NUM_PWR (NUM_PWR)
  ) u_srf (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_wr_valid  (wr_valid),
      .i_wr_idx    (wr_idx),
      .i_wr_data   (wr_data),
      .i_byp_valid (byp_valid),
      .i_byp_idx   (byp_idx),
      .i_byp_data  (byp_data),
      .i_rd_idx    (rd_idx),
      .o_rd_data   (rd_data),
      .i_pwr_valid (pwr_valid),
      .i_pwr_idx   (pwr_idx),
      .i_pwr_value (pwr_value),
      .i_pbyp_valid(pbyp_valid),
      .i_pbyp_idx  (pbyp_idx),
      .i_pbyp_value(pbyp_value),
      .o_pred      (o_pred),
      .o_trace_srf (o_trace_srf),
      .o_trace_pred(o_trace_pred)
  );

  // ===========================================================================
  // Store trace
  // ===========================================================================

  // Data is the stored bytes in register order, zero above the access size
  always_comb begin
    o_trace_dmem.valid = st_valid;
    o_trace_dmem.addr  = st_addr;
    case (st_size)
      SIZE_B, SIZE_BU: begin
        o_trace_dmem.size = 3'd1;
        o_trace_dmem.data = {24'h0, st_data[7:0]};
      end
      SIZE_H, SIZE_HU: begin
        o_trace_dmem.size = 3'd2;
        o_trace_dmem.data = {16'h0, st_data[15:0]};
      end
      default: begin
        o_trace_dmem.size = 3'd4;
        o_trace_dmem.data = st_data;
      end
    endcase
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_issue_known :
  assert property (!$isunknown({i_su_valid, i_kill, i_ctl_wr_valid}));

  a_v2s_known :
  assert property (!$isunknown({i_v2s_valid[0], i_v2s_valid[1]}));

  a_commit_known :
  assert property (!$isunknown({o_bpush_valid, o_trap.valid, o_trace_dmem.valid}));

  a_pred_known :
  assert property (i_su_valid |-> !$isunknown(o_pred));

  // Every commit is dropped in a kill cycle
  a_kill_drops_commit :
  assert property (i_kill |-> !o_bpush_valid && !o_trace_dmem.valid && !wr_valid[WR_CTL]);

endmodule
