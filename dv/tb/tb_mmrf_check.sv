// -----------------------------------------------------------------------------
// tb_mmrf_check.sv
// MMRF reads against the words last written
// -----------------------------------------------------------------------------

// The property of the MMRF read-back proof, checked on every simulated
// program. Writes land at age 6 and reads take the array at age 1, by row
// or by column in the order the packet was decoded with. Words never
// written are not compared.
module tb_mmrf_check
  import mvd_pkg::*;
#(
    parameter  int LANES  = 16,
    localparam int IDX_W  = $clog2(LANES),
    localparam int VLEN_W = LANES * WORD_W
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_kill,
    input vec_issue_t              i_vec,
    input logic       [       1:0] i_mcfg,
    input logic       [VLEN_W-1:0] i_src      [2],
    input logic                    i_res_valid[2],
    input logic       [VLEN_W-1:0] i_res_data [2],
    input logic       [VLEN_W-1:0] i_st_data  [2],
    input logic       [VLEN_W-1:0] i_ld_data  [2]
);

  localparam int WRITE_AGE = 6;
  localparam int READ_AGE = 4;

  typedef struct packed {
    logic       col;
    logic [1:0] code;
    logic [3:0] matrix;
    logic [3:0] index;
  } access_t;

  // ===========================================================================
  // Addressing
  // ===========================================================================

  // Lane l of a row access of matrix K, row J reaches W[b g + J][l], and of
  // a column access W[b g + l mod g][(l div g) g + J], with g = LANES / 2^code
  // and b = K div 2^code
  function automatic void word_of(access_t access, int lane, output int row, output int col);
    int order;
    int block;
    int index;
    order = LANES >> access.code;
    block = int'(access.matrix) >> access.code;
    index = int'(access.index) & (order - 1);
    if (!access.col) begin
      row = block * order + index;
      col = lane;
    end else begin
      row = block * order + lane % order;
      col = (lane / order) * order + index;
    end
  endfunction

  // ===========================================================================
  // Age 1 decode
  // ===========================================================================

  logic    [1:0] code_r;
  logic          reads  [4];
  logic          writes [4];
  access_t       access [4];

  always_ff @(posedge i_clk) code_r <= i_mcfg;

  always_comb begin
    for (int slot = 0; slot < 4; slot++) begin
      reads[slot]  = 1'b0;
      writes[slot] = 1'b0;
      access[slot] = '0;
    end
    for (int slot = 0; slot < 2; slot++) begin
      v_fmt_t v;
      v = v_fmt_t'((slot == 0) ? i_vec.v0 : i_vec.v1);
      reads[slot] = i_vec.valid && v.op == 6'(V_MRD);
      writes[slot] = i_vec.valid && v.op == 6'(V_MWR);
      access[slot] = '{
          col: v.fn[0],
          code: code_r,
          matrix: v.b[3:0],
          index: (v.op == 6'(V_MRD)) ? v.va[3:0] : v.vd[3:0]
      };
    end
    for (int slot = 2; slot < 4; slot++) begin
      vl_mmrf_fmt_t m;
      m            = vl_mmrf_fmt_t'((slot == 2) ? i_vec.vl0 : i_vec.vl1);
      reads[slot]  = i_vec.valid && m.op == 6'(VL_ST_M);
      writes[slot] = i_vec.valid && m.op == 6'(VL_LD_M);
      access[slot] = '{col: m.col, code: code_r, matrix: m.matrix, index: m.index};
    end
  end

  // ===========================================================================
  // Array
  // ===========================================================================

  logic [WORD_W-1:0] words_r[LANES][LANES];
  logic              known_r[LANES][LANES];

  initial begin
    for (int r = 0; r < LANES; r++) begin
      for (int c = 0; c < LANES; c++) known_r[r][c] = 1'b0;
    end
  end

  function automatic logic [VLEN_W-1:0] read_vector(access_t access,
                                                    output logic [LANES-1:0] known);
    logic [VLEN_W-1:0] data;
    for (int lane = 0; lane < LANES; lane++) begin
      int row;
      int col;
      word_of(access, lane, row, col);
      data[WORD_W*lane+:WORD_W] = words_r[row][col];
      known[lane]               = known_r[row][col];
    end
    return data;
  endfunction

  // ===========================================================================
  // Writes
  // ===========================================================================

  logic                 wr_valid_r [2:WRITE_AGE];
  logic    [       1:0] wr_slot_r  [2:WRITE_AGE];
  access_t              wr_access_r[2:WRITE_AGE];
  logic    [VLEN_W-1:0] wr_data_r  [3:WRITE_AGE];

  always_ff @(posedge i_clk) begin
    logic       found;
    logic [1:0] slot_found;
    found      = 1'b0;
    slot_found = '0;
    for (int slot = 3; slot >= 0; slot--) begin
      if (writes[slot]) begin
        found      = 1'b1;
        slot_found = 2'(slot);
      end
    end
    if (!i_rst_n) begin
      for (int age = 2; age <= WRITE_AGE; age++) wr_valid_r[age] <= 1'b0;
    end else begin
      wr_valid_r[2] <= found && !i_kill;
      for (int age = 3; age <= WRITE_AGE; age++) begin
        wr_valid_r[age] <= wr_valid_r[age-1] && (age == WRITE_AGE || !i_kill);
      end
    end
    wr_slot_r[2]   <= slot_found;
    wr_access_r[2] <= access[slot_found];
    wr_data_r[3]   <= i_src[wr_slot_r[2][0]];
    for (int age = 3; age <= WRITE_AGE; age++) begin
      wr_slot_r[age]   <= wr_slot_r[age-1];
      wr_access_r[age] <= wr_access_r[age-1];
    end
    for (int age = 4; age <= WRITE_AGE; age++) wr_data_r[age] <= wr_data_r[age-1];
  end

  // A plain always block, because the start values come from an initial block
  always @(posedge i_clk) begin
    if (wr_valid_r[WRITE_AGE]) begin
      logic [VLEN_W-1:0] data;
      data = wr_slot_r[WRITE_AGE][1] ? i_ld_data[wr_slot_r[WRITE_AGE][0]] : wr_data_r[WRITE_AGE];
      for (int lane = 0; lane < LANES; lane++) begin
        int row;
        int col;
        word_of(wr_access_r[WRITE_AGE], lane, row, col);
        words_r[row][col] <= data[WORD_W*lane+:WORD_W];
        known_r[row][col] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Reads
  // ===========================================================================

  logic              rd_valid_r [2] [2:READ_AGE];
  logic [ LANES-1:0] rd_known_r [4] [2:READ_AGE];
  logic [VLEN_W-1:0] rd_expect_r[4] [2:READ_AGE];
  logic              st_valid_r [2];

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < 4; slot++) begin
      logic [ LANES-1:0] known;
      logic [VLEN_W-1:0] data;
      data = read_vector(access[slot], known);
      rd_expect_r[slot][2] <= data;
      rd_known_r[slot][2]  <= reads[slot] ? known : '0;
      for (int age = 3; age <= READ_AGE; age++) begin
        rd_expect_r[slot][age] <= rd_expect_r[slot][age-1];
        rd_known_r[slot][age]  <= rd_known_r[slot][age-1];
      end
    end
    for (int slot = 0; slot < 2; slot++) begin
      if (!i_rst_n) begin
        for (int age = 2; age <= READ_AGE; age++) rd_valid_r[slot][age] <= 1'b0;
        st_valid_r[slot] <= 1'b0;
      end else begin
        rd_valid_r[slot][2] <= reads[slot] && !i_kill;
        for (int age = 3; age <= READ_AGE; age++) begin
          rd_valid_r[slot][age] <= rd_valid_r[slot][age-1] && !i_kill;
        end
        st_valid_r[slot] <= reads[2+slot] && !i_kill;
      end
    end
  end

  function automatic logic words_match(logic [VLEN_W-1:0] data, logic [VLEN_W-1:0] wanted,
                                       logic [LANES-1:0] known);
    for (int lane = 0; lane < LANES; lane++) begin
      if (known[lane] && data[WORD_W*lane+:WORD_W] !== wanted[WORD_W*lane+:WORD_W]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ===========================================================================
  // Assertions
  // ===========================================================================

  int compared = 0;

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int slot = 0; slot < 2; slot++) begin
        compared += int'(i_res_valid[slot] && rd_known_r[slot][READ_AGE] != '0);
        compared += int'(st_valid_r[slot] && rd_known_r[2+slot][2] != '0);
      end
    end
  end

  final $display("MMRF check: %0d reads compared", compared);

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    a_mrd_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_res_valid[slot] == (rd_valid_r[slot][READ_AGE] && !i_kill));

    a_mrd_data :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_res_valid[slot] |-> words_match(
        i_res_data[slot], rd_expect_r[slot][READ_AGE], rd_known_r[slot][READ_AGE]
    ));

    a_vst_data :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) st_valid_r[slot] |-> words_match(
        i_st_data[slot], rd_expect_r[2+slot][2], rd_known_r[2+slot][2]
    ));
  end

endmodule

bind mvd_mmrf tb_mmrf_check #(
    .LANES(LANES)
) u_mmrf_check (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_kill     (i_kill),
    .i_vec      (i_vec),
    .i_mcfg     (2'(o_mcfg)),
    .i_src      (i_src),
    .i_res_valid(o_res_valid),
    .i_res_data (o_res_data),
    .i_st_data  (o_st_data),
    .i_ld_data  (i_ld_data)
);
