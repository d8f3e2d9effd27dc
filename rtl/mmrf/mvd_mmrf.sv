// -----------------------------------------------------------------------------
// mvd_mmrf.sv
// Multigrained matrix register file and its pipelines
// -----------------------------------------------------------------------------

module mvd_mmrf
  import mvd_pkg::*;
  import mvd_mmrf_pkg::*;
#(
    parameter  int LANES  = 16,
    localparam int VLEN_W = LANES * WORD_W
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_kill,
    input  vec_issue_t               i_vec,
    // Order for the packet in DI
    output mcfg_e                    o_mcfg,
    // V slots: va at age 2, mrd result at age 4
    input  logic        [VLEN_W-1:0] i_src        [2],
    output logic                     o_res_valid  [2],
    output logic        [VLEN_W-1:0] o_res_data   [2],
    // VL slots: vst.m data at age 2, vld.m data at age 6
    output logic        [VLEN_W-1:0] o_st_data    [2],
    input  logic                     i_ld_valid   [2],
    input  logic        [VLEN_W-1:0] i_ld_data    [2],
    // CSR
    input  csr_addr_t                i_csr_rd_addr,
    output logic        [WORD_W-1:0] o_csr_rd_data,
    // Trace
    output trace_mmrf_t              o_trace_mmrf,
    output trace_csr_t               o_trace_csr
);

  localparam int IDX_W = $clog2(LANES);
  localparam int PORTS = MMRF_READ_PORTS;

  typedef struct packed {
    mmrf_src_e            src;
    mmrf_access_t access;
    logic [MODE_W-1:0]    mode;
    logic [IDX_W-1:0]     idx;
  } write_op_t;

  typedef struct packed {
    logic       valid;
    logic [1:0] code;
  } cfg_op_t;

  // Slot words are decoded by field, and each form reads a subset
  // verilator lint_off UNUSEDSIGNAL
  v_fmt_t             v_word   [2];
  vl_mmrf_fmt_t       vl_word  [2];
  // verilator lint_on UNUSEDSIGNAL

  logic         [1:0] code_a1;
  logic         [1:0] mcfg_r;
  logic               v_read   [2];
  logic               v_write  [2];
  logic               v_cfg    [2];
  logic               vl_read  [2];
  logic               vl_write [2];
  mmrf_access_t       v_access [2];
  mmrf_access_t       vl_access[2];

  assign v_word[0]  = v_fmt_t'(i_vec.v0);
  assign v_word[1]  = v_fmt_t'(i_vec.v1);
  assign vl_word[0] = vl_mmrf_fmt_t'(i_vec.vl0);
  assign vl_word[1] = vl_mmrf_fmt_t'(i_vec.vl1);

  // ===========================================================================
  // Configuration
  // ===========================================================================

  cfg_op_t cfg_a1;
  cfg_op_t cfg_r  [2:6];

  // Of two mcfg in one packet V1 is applied
  always_comb begin
    cfg_a1 = '0;
    for (int slot = 0; slot < 2; slot++) begin
      if (v_cfg[slot]) begin
        cfg_a1.valid = 1'b1;
        cfg_a1.code  = v_word[slot].fn[1:0];
      end
    end
  end

  // A kill drops ages 1 to 4
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int age = 2; age <= 6; age++) cfg_r[age] <= '0;
    end else begin
      cfg_r[2]       <= cfg_a1;
      cfg_r[2].valid <= cfg_a1.valid && !i_kill;
      for (int age = 3; age <= 6; age++) begin
        cfg_r[age]       <= cfg_r[age-1];
        cfg_r[age].valid <= cfg_r[age-1].valid && (age == 6 || !i_kill);
      end
    end
  end

  // The new order lands at age 6 and reaches the decode of that cycle by
  // forwarding. Every access keeps the order that its own decode saw.
  always_comb begin
    o_mcfg = mcfg_e'(mcfg_r);
    if (cfg_r[6].valid) o_mcfg = mcfg_e'(cfg_r[6].code);
  end

  // The register takes the order that DI saw, so at age 1 it holds the
  // order of the packet
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) mcfg_r <= 2'(MCFG_16X16);
    else mcfg_r <= 2'(o_mcfg);
  end

  assign code_a1       = mcfg_r;

  assign o_csr_rd_data = (i_csr_rd_addr == CSR_MCFG) ? WORD_W'(o_mcfg) : '0;

  always_comb begin
    o_trace_csr       = '0;
    o_trace_csr.valid = cfg_r[6].valid;
    if (cfg_r[6].valid) begin
      o_trace_csr.addr = CSR_MCFG;
      o_trace_csr.data = WORD_W'(cfg_r[6].code);
    end
  end

  // ===========================================================================
  // Decode (age 1)
  // ===========================================================================

  for (genvar slot = 0; slot < 2; slot++) begin : g_decode
    v_op_e  v_op;
    vl_op_e vl_op;

    assign v_op                   = v_op_e'(v_word[slot].op);
    assign vl_op                  = vl_op_e'(vl_word[slot].op);
    assign v_read[slot]           = i_vec.valid && v_op == V_MRD;
    assign v_write[slot]          = i_vec.valid && v_op == V_MWR;
    assign v_cfg[slot]            = i_vec.valid && v_op == V_MCFG;
    assign vl_read[slot]          = i_vec.valid && vl_op == VL_ST_M;
    assign vl_write[slot]         = i_vec.valid && vl_op == VL_LD_M;

    // mrd names J in va and mwr names it in vd
    assign v_access[slot].col     = v_word[slot].fn[0];
    assign v_access[slot].matrix  = v_word[slot].b[3:0];
    assign v_access[slot].index   = v_read[slot] ? v_word[slot].va[3:0] : v_word[slot].vd[3:0];
    assign vl_access[slot].col    = vl_word[slot].col;
    assign vl_access[slot].matrix = vl_word[slot].matrix;
    assign vl_access[slot].index  = vl_word[slot].index;
  end

  function automatic logic [IDX_W-1:0] access_idx(logic [3:0] matrix, logic [3:0] index,
                                                  logic [1:0] code);
    return IDX_W'(physical_index(matrix, index, code, IDX_W));
  endfunction

  // ===========================================================================
  // Read ports (age 1 to 2)
  // ===========================================================================

  // Port 0 serves the first reader in slot order and port 1 the last, so
  // that any two readers of one packet get a port each
  mmrf_access_t              rd_access   [PORTS];
  logic                      rd_any;
  logic         [MODE_W-1:0] rd_mode     [PORTS];
  logic         [ IDX_W-1:0] rd_idx      [PORTS];
  logic         [VLEN_W-1:0] rd_data     [PORTS];
  logic         [VLEN_W-1:0] rd_data_r   [PORTS];
  logic                      v1_port1_r;
  logic                      vl0_port0_r;

  always_comb begin
    if (v_read[0]) rd_access[0] = v_access[0];
    else if (v_read[1]) rd_access[0] = v_access[1];
    else if (vl_read[0]) rd_access[0] = vl_access[0];
    else rd_access[0] = vl_access[1];

    if (vl_read[1]) rd_access[1] = vl_access[1];
    else if (vl_read[0]) rd_access[1] = vl_access[0];
    else if (v_read[1]) rd_access[1] = v_access[1];
    else rd_access[1] = v_access[0];

    for (int port = 0; port < PORTS; port++) begin
      rd_mode[port] = mode_of(rd_access[port].col, code_a1);
      rd_idx[port]  = access_idx(rd_access[port].matrix, rd_access[port].index, code_a1);
    end
  end

  assign rd_any = v_read[0] || v_read[1] || vl_read[0] || vl_read[1];

  always_ff @(posedge i_clk) begin
    if (rd_any) begin
      rd_data_r   <= rd_data;
      v1_port1_r  <= v_read[0];
      vl0_port0_r <= vl_read[1];
    end
  end

  // vst.m data leaves at age 2, and the vector memory registers it
  assign o_st_data[0] = vl0_port0_r ? rd_data_r[0] : rd_data_r[1];
  assign o_st_data[1] = rd_data_r[1];

  // ===========================================================================
  // mrd results (ages 2 to 4)
  // ===========================================================================

  logic              res_valid_r[2] [2:4];
  logic [VLEN_W-1:0] res_data_a2[2];
  logic [VLEN_W-1:0] res_data_r [2] [3:4];

  assign res_data_a2[0] = rd_data_r[0];
  assign res_data_a2[1] = v1_port1_r ? rd_data_r[1] : rd_data_r[0];

  for (genvar slot = 0; slot < 2; slot++) begin : g_result
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        res_valid_r[slot][2] <= 1'b0;
        res_valid_r[slot][3] <= 1'b0;
        res_valid_r[slot][4] <= 1'b0;
      end else begin
        res_valid_r[slot][2] <= v_read[slot] && !i_kill;
        res_valid_r[slot][3] <= res_valid_r[slot][2] && !i_kill;
        res_valid_r[slot][4] <= res_valid_r[slot][3] && !i_kill;
      end
    end

    always_ff @(posedge i_clk) begin
      if (res_valid_r[slot][2]) res_data_r[slot][3] <= res_data_a2[slot];
      if (res_valid_r[slot][3]) res_data_r[slot][4] <= res_data_r[slot][3];
    end

    assign o_res_valid[slot] = res_valid_r[slot][4] && !i_kill;
    assign o_res_data[slot]  = res_data_r[slot][4];
  end

  // ===========================================================================
  // Write pipeline (ages 1 to 6)
  // ===========================================================================

  logic                   wr_valid_a1;
  write_op_t              wr_a1;
  logic                   wr_valid_r  [2:6];
  write_op_t              wr_r        [2:6];
  logic      [VLEN_W-1:0] wr_data_r   [3:6];
  logic      [VLEN_W-1:0] wr_data;

  // Decode allows one writer per packet
  assign wr_valid_a1 = v_write[0] || v_write[1] || vl_write[0] || vl_write[1];

  always_comb begin
    wr_a1 = '0;
    if (v_write[0]) begin
      wr_a1.src    = SRC_V0;
      wr_a1.access = v_access[0];
    end else if (v_write[1]) begin
      wr_a1.src    = SRC_V1;
      wr_a1.access = v_access[1];
    end else if (vl_write[0]) begin
      wr_a1.src    = SRC_VL0;
      wr_a1.access = vl_access[0];
    end else begin
      wr_a1.src    = SRC_VL1;
      wr_a1.access = vl_access[1];
    end
    wr_a1.mode = mode_of(wr_a1.access.col, code_a1);
    wr_a1.idx  = access_idx(wr_a1.access.matrix, wr_a1.access.index, code_a1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int age = 2; age <= 6; age++) wr_valid_r[age] <= 1'b0;
    end else begin
      wr_valid_r[2] <= wr_valid_a1 && !i_kill;
      for (int age = 3; age <= 6; age++) begin
        wr_valid_r[age] <= wr_valid_r[age-1] && (age == 6 || !i_kill);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    wr_r[2] <= wr_a1;
    for (int age = 3; age <= 6; age++) wr_r[age] <= wr_r[age-1];
  end

  // mwr data enters from the lanes at age 2 and waits for its age 6 slot
  always_ff @(posedge i_clk) begin
    if (wr_valid_r[2] && wr_r[2].src == SRC_V0) wr_data_r[3] <= i_src[0];
    else if (wr_valid_r[2] && wr_r[2].src == SRC_V1) wr_data_r[3] <= i_src[1];
    for (int age = 4; age <= 6; age++) begin
      if (wr_valid_r[age-1]) wr_data_r[age] <= wr_data_r[age-1];
    end
  end

  always_comb begin
    case (wr_r[6].src)
      SRC_VL0: wr_data = i_ld_data[0];
      SRC_VL1: wr_data = i_ld_data[1];
      default: wr_data = wr_data_r[6];
    endcase
  end

  // ===========================================================================
  // Array
  // ===========================================================================

  mvd_mmrf_array #(
      .LANES(LANES)
  ) u_array (
      .i_clk     (i_clk),
      .i_wr_valid(wr_valid_r[6]),
      .i_wr_mode (wr_r[6].mode),
      .i_wr_idx  (wr_r[6].idx),
      .i_wr_data (wr_data),
      .i_rd_mode (rd_mode),
      .i_rd_idx  (rd_idx),
      .o_rd_data (rd_data)
  );

  // ===========================================================================
  // Trace
  // ===========================================================================

  always_comb begin
    o_trace_mmrf = '0;
    if (wr_valid_r[6]) begin
      o_trace_mmrf.valid            = 1'b1;
      o_trace_mmrf.col              = wr_r[6].access.col;
      o_trace_mmrf.matrix           = wr_r[6].access.matrix;
      o_trace_mmrf.index            = wr_r[6].access.index;
      o_trace_mmrf.data[VLEN_W-1:0] = wr_data;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef FORMAL
  // The proof harness states its own properties, and the solver reads only
  // single-expression assertions

  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_one_writer :
  assert property ($onehot0({v_write[0], v_write[1], vl_write[0], vl_write[1]}));

  a_two_readers :
  assert property (32'(v_read[0]) + 32'(v_read[1]) + 32'(vl_read[0]) + 32'(vl_read[1]) <= PORTS);

  a_order_legal :
  assert property (mcfg_r < 2'(MCFG_CODES));

  a_cfg_code_legal :
  assert property (cfg_a1.valid |-> cfg_a1.code < 2'(MCFG_CODES));

  for (genvar slot = 0; slot < 2; slot++) begin : g_assert
    a_read_legal :
    assert property (v_read[slot] |-> access_legal(
        v_access[slot].matrix, v_access[slot].index, code_a1, IDX_W
    ));

    a_write_legal :
    assert property (v_write[slot] |-> access_legal(
        v_access[slot].matrix, v_access[slot].index, code_a1, IDX_W
    ));

    a_vl_read_legal :
    assert property (vl_read[slot] |-> access_legal(
        vl_access[slot].matrix, vl_access[slot].index, code_a1, IDX_W
    ));

    a_vl_write_legal :
    assert property (vl_write[slot] |-> access_legal(
        vl_access[slot].matrix, vl_access[slot].index, code_a1, IDX_W
    ));

    // The vector memory returns vld.m data in exactly the cycle of its write
    a_load_aligned :
    assert property (i_ld_valid[slot] == (wr_valid_r[6] && wr_r[6].src == mmrf_src_e'(2 + slot)));
  end
`endif

endmodule
