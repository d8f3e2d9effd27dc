// -----------------------------------------------------------------------------
// mvd_mmrf_formal.sv
// MMRF read-back harness with a one-word reference
// -----------------------------------------------------------------------------

// The free inputs are shaped into legal packets for the order of the moment,
// so the harness needs no assumption beyond reset and runs unchanged under
// random stimulus. One word of the array, chosen in reset, is tracked.
module mvd_mmrf_formal
  import mvd_pkg::*;
#(
    parameter  int LANES  = 4,
    localparam int IDX_W  = $clog2(LANES),
    localparam int VLEN_W = LANES * WORD_W
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [       1:0] i_kind     [4],
    input logic              i_col      [4],
    input logic [       3:0] i_matrix   [4],
    input logic [       3:0] i_index    [4],
    input logic [       1:0] i_code,
    input logic              i_kill,
    input logic [VLEN_W-1:0] i_src      [2],
    input logic [VLEN_W-1:0] i_ld_data  [2],
    input logic [ IDX_W-1:0] i_track_row,
    input logic [ IDX_W-1:0] i_track_col
);

  localparam int KIND_READ = 1;
  localparam int KIND_WRITE = 2;
  localparam int KIND_MCFG = 3;

  // ===========================================================================
  // Reference order
  // ===========================================================================

  logic [1:0] code_r;
  logic [1:0] di_code;
  logic       cfg_valid_r[2:6];
  logic [1:0] cfg_code_r [2:6];
  logic       cfg_valid;
  logic [1:0] cfg_code;

  // The packet of age 1 was decoded with the order of the previous cycle
  always_comb begin
    di_code = code_r;
    if (cfg_valid_r[6]) di_code = cfg_code_r[6];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_r <= '0;
      for (int age = 2; age <= 6; age++) cfg_valid_r[age] <= 1'b0;
    end else begin
      code_r         <= di_code;
      cfg_valid_r[2] <= cfg_valid && !i_kill;
      cfg_valid_r[3] <= cfg_valid_r[2] && !i_kill;
      cfg_valid_r[4] <= cfg_valid_r[3] && !i_kill;
      cfg_valid_r[5] <= cfg_valid_r[4] && !i_kill;
      cfg_valid_r[6] <= cfg_valid_r[5];
    end
  end

  always_ff @(posedge i_clk) begin
    cfg_code_r[2] <= cfg_code;
    for (int age = 3; age <= 6; age++) cfg_code_r[age] <= cfg_code_r[age-1];
  end

  // ===========================================================================
  // Packet
  // ===========================================================================

  logic       [      1:0] kind        [4];
  logic       [      3:0] matrix      [4];
  logic       [      3:0] index       [4];
  logic                   hit         [4];
  logic       [IDX_W-1:0] hit_lane    [4];
  logic       [IDX_W-1:0] track_row_r;
  logic       [IDX_W-1:0] track_col_r;
  vec_issue_t             vec;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_row_r <= i_track_row;
      track_col_r <= i_track_col;
    end
  end

  // Lane of an access that reaches the tracked word. A row access mK.rJ
  // reaches row b g + J, and a column access reaches W[b g + i][q g + J] in
  // lane q g + i, with b = K div (LANES / g) and LANES / g = 2^code.
  function automatic void reach(logic [1:0] code, logic col, logic [3:0] k, logic [3:0] j,
                                output logic found, output logic [IDX_W-1:0] lane);
    int order_log;
    int block;
    int low;
    order_log = IDX_W - int'(code);
    block     = int'(k) >> code;
    low       = (1 << order_log) - 1;
    if (!col) begin
      found = ((block << order_log) | int'(j)) == int'(track_row_r);
      lane  = track_col_r;
    end else begin
      found = (int'(track_row_r) >> order_log) == block && (int'(track_col_r) & low) == int'(j);
      lane  = IDX_W'(((int'(track_col_r) >> order_log) << order_log) | (int'(track_row_r) & low));
    end
  endfunction

  always_comb begin
    int readers;
    int writers;
    int orders;
    int order;
    int matrices;
    readers   = 0;
    writers   = 0;
    orders    = 0;
    order     = LANES >> code_r;
    matrices  = 1 << (2 * int'(code_r));
    cfg_valid = 1'b0;
    cfg_code  = (i_code == 2'd3) ? 2'd0 : i_code;
    vec       = '0;
    vec.valid = 1'b1;
    for (int slot = 0; slot < 4; slot++) begin
      kind[slot]   = i_kind[slot];
      index[slot]  = i_index[slot] & 4'(order - 1);
      matrix[slot] = i_matrix[slot] & 4'(matrices - 1);
      if (kind[slot] == 2'(KIND_READ) && readers == MMRF_READ_PORTS) kind[slot] = '0;
      if (kind[slot] == 2'(KIND_WRITE) && writers == 1) kind[slot] = '0;
      if (kind[slot] == 2'(KIND_MCFG) && (slot >= 2 || orders == 1)) kind[slot] = '0;
      if (kind[slot] == 2'(KIND_READ)) readers++;
      if (kind[slot] == 2'(KIND_WRITE)) writers++;
      if (kind[slot] == 2'(KIND_MCFG)) orders++;
      reach(code_r, i_col[slot], matrix[slot], index[slot], hit[slot], hit_lane[slot]);
    end

    for (int slot = 0; slot < 2; slot++) begin
      v_fmt_t v;
      v = '0;
      case (kind[slot])
        2'(KIND_READ): begin
          v.op = V_MRD;
          v.va = {1'b0, index[slot]};
          v.b  = {2'b0, matrix[slot]};
          v.fn = {4'b0, i_col[slot]};
        end
        2'(KIND_WRITE): begin
          v.op = V_MWR;
          v.vd = {1'b0, index[slot]};
          v.b  = {2'b0, matrix[slot]};
          v.fn = {4'b0, i_col[slot]};
        end
        2'(KIND_MCFG): begin
          v.op      = V_MCFG;
          v.fn      = {3'b0, cfg_code};
          cfg_valid = 1'b1;
        end
        default: ;
      endcase
      if (slot == 0) vec.v0 = v;
      else vec.v1 = v;
    end

    for (int slot = 2; slot < 4; slot++) begin
      vl_mmrf_fmt_t m;
      m = '0;
      if (kind[slot] inside {2'(KIND_READ), 2'(KIND_WRITE)}) begin
        m.op     = (kind[slot] == 2'(KIND_READ)) ? VL_ST_M : VL_LD_M;
        m.col    = i_col[slot];
        m.matrix = matrix[slot];
        m.index  = index[slot];
      end
      if (slot == 2) vec.vl0 = m;
      else vec.vl1 = m;
    end
  end

  // ===========================================================================
  // Reference word
  // ===========================================================================

  logic              wr_valid;
  logic [       1:0] wr_slot;
  logic              wr_valid_r[2:6];
  logic [       1:0] wr_slot_r [2:6];
  logic              wr_hit_r  [2:6];
  logic [ IDX_W-1:0] wr_lane_r [2:6];
  logic              wr_col_r  [2:6];
  logic [WORD_W-1:0] wr_word_r [3:6];
  logic [WORD_W-1:0] wr_word;
  logic [WORD_W-1:0] shadow_r;
  logic              known_r;
  logic              by_row_r;

  always_comb begin
    wr_valid = 1'b0;
    wr_slot  = '0;
    for (int slot = 3; slot >= 0; slot--) begin
      if (kind[slot] == 2'(KIND_WRITE)) begin
        wr_valid = 1'b1;
        wr_slot  = 2'(slot);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int age = 2; age <= 6; age++) wr_valid_r[age] <= 1'b0;
    end else begin
      wr_valid_r[2] <= wr_valid && !i_kill;
      wr_valid_r[3] <= wr_valid_r[2] && !i_kill;
      wr_valid_r[4] <= wr_valid_r[3] && !i_kill;
      wr_valid_r[5] <= wr_valid_r[4] && !i_kill;
      wr_valid_r[6] <= wr_valid_r[5];
    end
  end

  always_ff @(posedge i_clk) begin
    wr_slot_r[2] <= wr_slot;
    wr_hit_r[2]  <= hit[wr_slot];
    wr_lane_r[2] <= hit_lane[wr_slot];
    wr_col_r[2]  <= i_col[wr_slot];
    for (int age = 3; age <= 6; age++) begin
      wr_slot_r[age] <= wr_slot_r[age-1];
      wr_hit_r[age]  <= wr_hit_r[age-1];
      wr_lane_r[age] <= wr_lane_r[age-1];
      wr_col_r[age]  <= wr_col_r[age-1];
    end
    wr_word_r[3] <= i_src[wr_slot_r[2][0]][WORD_W*wr_lane_r[2]+:WORD_W];
    for (int age = 4; age <= 6; age++) wr_word_r[age] <= wr_word_r[age-1];
  end

  assign wr_word = wr_slot_r[6][1] ? i_ld_data[wr_slot_r[6][0]][WORD_W*wr_lane_r[6]+:WORD_W]
                                   : wr_word_r[6];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      known_r <= 1'b0;
    end else if (wr_valid_r[6] && wr_hit_r[6]) begin
      known_r  <= 1'b1;
      shadow_r <= wr_word;
      by_row_r <= !wr_col_r[6];
    end
  end

  // ===========================================================================
  // Reads
  // ===========================================================================

  logic              rd_check_r [4][2:4];
  logic              rd_valid_r [2][2:4];
  logic [ IDX_W-1:0] rd_lane_r  [4][2:4];
  logic [WORD_W-1:0] rd_expect_r[4][2:4];
  // The access kind and the order are read by the random run, which counts
  // the compared cases
  logic              rd_col_r   [4][2:4];
  logic              rd_by_row_r[4][2:4];
  logic [       1:0] rd_code_r  [4][2:4];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < 2; slot++) begin
        for (int age = 2; age <= 4; age++) rd_valid_r[slot][age] <= 1'b0;
      end
    end else begin
      for (int slot = 0; slot < 2; slot++) begin
        rd_valid_r[slot][2] <= kind[slot] == 2'(KIND_READ) && !i_kill;
        rd_valid_r[slot][3] <= rd_valid_r[slot][2] && !i_kill;
        rd_valid_r[slot][4] <= rd_valid_r[slot][3] && !i_kill;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < 4; slot++) begin
      rd_check_r[slot][2]  <= kind[slot] == 2'(KIND_READ) && hit[slot] && known_r && i_rst_n;
      rd_lane_r[slot][2]   <= hit_lane[slot];
      rd_expect_r[slot][2] <= shadow_r;
      rd_col_r[slot][2]    <= i_col[slot];
      rd_by_row_r[slot][2] <= by_row_r;
      rd_code_r[slot][2]   <= code_r;
      for (int age = 3; age <= 4; age++) begin
        rd_check_r[slot][age]  <= rd_check_r[slot][age-1];
        rd_lane_r[slot][age]   <= rd_lane_r[slot][age-1];
        rd_expect_r[slot][age] <= rd_expect_r[slot][age-1];
        rd_col_r[slot][age]    <= rd_col_r[slot][age-1];
        rd_by_row_r[slot][age] <= rd_by_row_r[slot][age-1];
        rd_code_r[slot][age]   <= rd_code_r[slot][age-1];
      end
    end
  end

  // ===========================================================================
  // Design
  // ===========================================================================

  // Outputs outside the properties are left open
  /* verilator lint_off UNUSEDSIGNAL */
  mcfg_e                    mcfg;
  logic                     res_valid   [2];
  logic        [VLEN_W-1:0] res_data    [2];
  logic        [VLEN_W-1:0] st_data     [2];
  logic                     ld_valid    [2];
  logic        [WORD_W-1:0] csr_rd_data;
  trace_mmrf_t              trace_mmrf;
  trace_csr_t               trace_csr;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      ld_valid[slot] = wr_valid_r[6] && wr_slot_r[6] == 2'(2 + slot);
    end
  end

  mvd_mmrf #(
      .LANES(LANES)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_kill       (i_kill),
      .i_vec        (vec),
      .o_mcfg       (mcfg),
      .i_src        (i_src),
      .o_res_valid  (res_valid),
      .o_res_data   (res_data),
      .o_st_data    (st_data),
      .i_ld_valid   (ld_valid),
      .i_ld_data    (i_ld_data),
      .i_csr_rd_addr(CSR_MCFG),
      .o_csr_rd_data(csr_rd_data),
      .o_trace_mmrf (trace_mmrf),
      .o_trace_csr  (trace_csr)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  // The proof starts in reset. This initial value exists only for the solver.
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!i_rst_n);
  end
`endif

  logic mrd_ok   [2];
  logic vst_ok   [2];
  logic order_ok;
  logic word_ok;

  // mrd results at age 4 and vst.m data at age 2 hold the tracked word as
  // its last write left it before the read's age 1
  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      mrd_ok[slot] = res_valid[slot] == (rd_valid_r[slot][4] && !i_kill);
      if (rd_valid_r[slot][4] && rd_check_r[slot][4]
          && res_data[slot][WORD_W*rd_lane_r[slot][4]+:WORD_W] != rd_expect_r[slot][4]) begin
        mrd_ok[slot] = 1'b0;
      end
      vst_ok[slot] = 1'b1;
      if (rd_check_r[2+slot][2]
          && st_data[slot][WORD_W*rd_lane_r[2+slot][2]+:WORD_W] != rd_expect_r[2+slot][2]) begin
        vst_ok[slot] = 1'b0;
      end
    end
    order_ok = 2'(mcfg) == di_code;
  end

  // The tracked word itself follows the reference, which makes the read
  // properties inductive
  assign word_ok = !known_r || u_dut.u_array.words[track_row_r][track_col_r] == shadow_r;

  a_mrd_v0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mrd_ok[0]);

  a_mrd_v1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mrd_ok[1]);

  a_vst_vl0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vst_ok[0]);

  a_vst_vl1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vst_ok[1]);

  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_ok);

  a_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) word_ok);

endmodule
