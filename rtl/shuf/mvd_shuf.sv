// -----------------------------------------------------------------------------
// mvd_shuf.sv
// Shuffle unit of V0 and V1 with its templates
// -----------------------------------------------------------------------------

module mvd_shuf
  import mvd_pkg::*;
#(
    parameter int LANES = 16
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_kill,
    input  vec_issue_t                     i_vec,
    input  logic        [LANES*WORD_W-1:0] i_src        [2],
    input  logic        [     LANES*4-1:0] i_src_mask   [2],
    input  logic        [LANES*WORD_W-1:0] i_src_b      [2],
    output logic                           o_res_valid  [2],
    output logic        [LANES*WORD_W-1:0] o_res_data   [2],
    input  tmem_req_t                      i_tmem_req,
    output logic                           o_tmem_grant,
    output logic                           o_tmem_rvalid,
    output logic        [  TEMPLATE_W-1:0] o_tmem_rdata,
    output trace_tmem_t                    o_trace_tmem [2]
);

  localparam int BYTES = LANES * 4;
  localparam int VLEN_W = LANES * WORD_W;
  localparam int INDEX_W = $clog2(BYTES);
  localparam int LOW_W = INDEX_W / 2;
  localparam int LINES = (1 << LOW_W) + (1 << (INDEX_W - LOW_W));
  localparam int TM_INDEX_W = $clog2(TEMPLATE_COUNT);
  localparam int TM_BYTES = TEMPLATE_W / 8;
  localparam int TM_KEPT_B = (BYTES < TM_BYTES) ? BYTES : TM_BYTES;

  // ===========================================================================
  // Age 1: decode and template read
  // ===========================================================================

  logic                    shuf_a1    [2];
  logic                    fused_a1   [2];
  logic                    sub_a1     [2];
  logic                    sat_a1     [2];
  logic                    tmwr_a1    [2];
  logic                    read_a1    [2];
  logic   [TM_INDEX_W-1:0] tindex_a1  [2];
  grain_e                  grain_a1   [2];
  logic   [TEMPLATE_W-1:0] template_a2[2];

  for (genvar slot = 0; slot < 2; slot++) begin : g_decode
    v_fmt_t fmt;
    logic   unused_fields;

    assign fmt             = v_fmt_t'((slot == 0) ? i_vec.v0 : i_vec.v1);
    // A shuffle-add reads its template and moves va exactly as vshuf does
    assign fused_a1[slot]  = i_vec.valid && fmt.op inside {6'(V_SHADD), 6'(V_SHADDS), 6'(V_SHSUBS)};
    assign sub_a1[slot]    = fmt.op == 6'(V_SHSUBS);
    assign sat_a1[slot]    = fmt.op inside {6'(V_SHADDS), 6'(V_SHSUBS)};
    assign shuf_a1[slot]   = (i_vec.valid && fmt.op == 6'(V_SHUF)) || fused_a1[slot];
    assign tmwr_a1[slot]   = i_vec.valid && fmt.op == 6'(V_TM_WR);
    assign read_a1[slot]   = shuf_a1[slot] || tmwr_a1[slot];
    assign tindex_a1[slot] = fmt.b;
    assign grain_a1[slot]  = grain_e'(fmt.grain);
    assign unused_fields   = ^{fmt.vp, fmt.vd, fmt.va, fmt.fn};
  end

  // ===========================================================================
  // Pipeline control
  // ===========================================================================

  logic                    shuf_a2_r  [2];
  logic                    shuf_a3_r  [2];
  logic                    shuf_a4_r  [2];
  logic                    tmwr_a2_r  [2];
  logic                    tmwr_a3_r  [2];
  logic                    tmwr_a4_r  [2];
  grain_e                  grain_a2_r [2];
  grain_e                  grain_a3_r [2];
  logic                    fused_a2_r [2];
  logic                    sub_a2_r   [2];
  logic                    sat_a2_r   [2];
  logic   [TM_INDEX_W-1:0] tindex_a2_r[2];
  logic   [TM_INDEX_W-1:0] tindex_a3_r[2];
  logic   [TM_INDEX_W-1:0] tindex_a4_r[2];

  // A kill drops every operation of age 1 to 4
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < 2; slot++) begin
        shuf_a2_r[slot] <= 1'b0;
        shuf_a3_r[slot] <= 1'b0;
        shuf_a4_r[slot] <= 1'b0;
        tmwr_a2_r[slot] <= 1'b0;
        tmwr_a3_r[slot] <= 1'b0;
        tmwr_a4_r[slot] <= 1'b0;
      end
    end else begin
      for (int slot = 0; slot < 2; slot++) begin
        shuf_a2_r[slot] <= shuf_a1[slot] && !i_kill;
        shuf_a3_r[slot] <= shuf_a2_r[slot] && !i_kill;
        shuf_a4_r[slot] <= shuf_a3_r[slot] && !i_kill;
        tmwr_a2_r[slot] <= tmwr_a1[slot] && !i_kill;
        tmwr_a3_r[slot] <= tmwr_a2_r[slot] && !i_kill;
        tmwr_a4_r[slot] <= tmwr_a3_r[slot] && !i_kill;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < 2; slot++) begin
      grain_a2_r[slot]  <= grain_a1[slot];
      grain_a3_r[slot]  <= grain_a2_r[slot];
      fused_a2_r[slot]  <= fused_a1[slot];
      sub_a2_r[slot]    <= sub_a1[slot];
      sat_a2_r[slot]    <= sat_a1[slot];
      tindex_a2_r[slot] <= tindex_a1[slot];
      tindex_a3_r[slot] <= tindex_a2_r[slot];
      tindex_a4_r[slot] <= tindex_a3_r[slot];
    end
  end

  // ===========================================================================
  // Age 2: field expansion and predecode
  // ===========================================================================

  // The source indices are registered as two one-hot halves, which leaves a
  // 2-input AND of the decode in the crossbar stage. With the full decode
  // there, the crossbar and the add missed the clock in the core.

  logic [BYTES*INDEX_W-1:0] index_a2   [2];
  logic [  BYTES*LINES-1:0] lines_a2   [2];
  logic [  BYTES*LINES-1:0] lines_a3_r [2];
  logic [       VLEN_W-1:0] src_a3_r   [2];
  logic [       VLEN_W-1:0] addend_a3_r[2];
  logic                     carry_a3_r [2];
  logic                     sat_a3_r   [2];

  for (genvar slot = 0; slot < 2; slot++) begin : g_expand
    mvd_shuf_expand #(
        .LANES(LANES)
    ) u_expand (
        .i_template(template_a2[slot]),
        .i_grain   (grain_a2_r[slot]),
        .o_index   (index_a2[slot])
    );

    mvd_shuf_predecode #(
        .LANES(LANES)
    ) u_predecode (
        .i_index(index_a2[slot]),
        .o_lines(lines_a2[slot])
    );
  end

  // ===========================================================================
  // Age 2: template write merge
  // ===========================================================================

  // A vtm.wr reads its template at age 1, and its predicate keeps the bytes
  // whose bit is clear. The in-flight rule and the AXI grant rule keep every other
  // write of the template out of the cycles between that read and the commit.
  logic [8*TM_KEPT_B-1:0] tnew_a2[2];

  for (genvar slot = 0; slot < 2; slot++) begin : g_merge
    for (genvar byte_index = 0; byte_index < TM_KEPT_B; byte_index++) begin : g_byte
      assign tnew_a2[slot][8*byte_index+:8] = i_src_mask[slot][byte_index] ?
          i_src[slot][8*byte_index+:8] : template_a2[slot][8*byte_index+:8];
    end
  end

  // The source register serves the shuffle and the template write of a slot
  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < 2; slot++) begin
      if (shuf_a2_r[slot]) lines_a3_r[slot] <= lines_a2[slot];
      if (shuf_a2_r[slot]) src_a3_r[slot] <= i_src[slot];
      else if (tmwr_a2_r[slot]) src_a3_r[slot][8*TM_KEPT_B-1:0] <= tnew_a2[slot];
    end
  end

  // ===========================================================================
  // Age 2: addend of a shuffle-add
  // ===========================================================================

  // A vshuf adds zero with no carry and no saturation, so it leaves the
  // crossbar output as it is. A subtract registers the inverted vb.
  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < 2; slot++) begin
      if (shuf_a2_r[slot]) begin
        if (!fused_a2_r[slot]) addend_a3_r[slot] <= '0;
        else if (sub_a2_r[slot]) addend_a3_r[slot] <= ~i_src_b[slot];
        else addend_a3_r[slot] <= i_src_b[slot];
        carry_a3_r[slot] <= fused_a2_r[slot] && sub_a2_r[slot];
        sat_a3_r[slot]   <= fused_a2_r[slot] && sat_a2_r[slot];
      end
    end
  end

  // ===========================================================================
  // Age 3: one-hot selects, crossbar and add
  // ===========================================================================

  logic [BYTES*BYTES-1:0] select_a3  [2];
  logic [     VLEN_W-1:0] moved_a3   [2];
  logic [     VLEN_W-1:0] result_a3  [2];
  logic [     VLEN_W-1:0] result_a4_r[2];
  logic [ TEMPLATE_W-1:0] tdata_a4_r [2];

  for (genvar slot = 0; slot < 2; slot++) begin : g_xbar
    mvd_shuf_onehot #(
        .LANES(LANES)
    ) u_onehot (
        .i_lines (lines_a3_r[slot]),
        .o_select(select_a3[slot])
    );

    mvd_shuf_xbar #(
        .LANES(LANES)
    ) u_xbar (
        .i_select(select_a3[slot]),
        .i_src   (src_a3_r[slot]),
        .o_data  (moved_a3[slot])
    );

    mvd_shuf_add #(
        .LANES(LANES)
    ) u_add (
        .i_data    (moved_a3[slot]),
        .i_addend  (addend_a3_r[slot]),
        .i_grain   (grain_a3_r[slot]),
        .i_carry   (carry_a3_r[slot]),
        .i_saturate(sat_a3_r[slot]),
        .o_data    (result_a3[slot])
    );
  end

  // A register holds fewer bytes than a template at 4 lanes, and the template
  // bytes above it are written as zero
  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < 2; slot++) begin
      if (shuf_a3_r[slot]) result_a4_r[slot] <= result_a3[slot];
      if (tmwr_a3_r[slot]) tdata_a4_r[slot] <= TEMPLATE_W'(src_a3_r[slot][8*TM_KEPT_B-1:0]);
    end
  end

  // ===========================================================================
  // Age 4: commit
  // ===========================================================================

  logic tm_write[2];

  for (genvar slot = 0; slot < 2; slot++) begin : g_commit
    assign o_res_valid[slot] = shuf_a4_r[slot] && !i_kill && i_rst_n;
    assign o_res_data[slot]  = result_a4_r[slot];
    assign tm_write[slot]    = tmwr_a4_r[slot] && !i_kill && i_rst_n;
  end

  for (genvar slot = 0; slot < 2; slot++) begin : g_trace
    always_comb begin
      o_trace_tmem[slot] = '0;
      if (tm_write[slot]) begin
        o_trace_tmem[slot].valid = 1'b1;
        o_trace_tmem[slot].index = tindex_a4_r[slot];
        o_trace_tmem[slot].data  = tdata_a4_r[slot];
      end
    end
  end

  // ===========================================================================
  // Template memory
  // ===========================================================================

  logic write_block;

  assign write_block = tmwr_a1[0] || tmwr_a1[1] || tmwr_a2_r[0] || tmwr_a2_r[1] || tmwr_a3_r[0]
      || tmwr_a3_r[1];

  mvd_shuf_tmem u_tmem (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_read       (read_a1),
      .i_read_index (tindex_a1),
      .o_read_data  (template_a2),
      .i_write      (tm_write),
      .i_write_index(tindex_a4_r),
      .i_write_data (tdata_a4_r),
      .i_write_block(write_block),
      .i_tmem_req   (i_tmem_req),
      .o_tmem_grant (o_tmem_grant),
      .o_tmem_rvalid(o_tmem_rvalid),
      .o_tmem_rdata (o_tmem_rdata)
  );

  // Fields of the issue word that other units use
  logic unused_vec;
  assign unused_vec = ^{i_vec.stream, i_vec.pc, i_vec.vl0, i_vec.vl1, i_vec.v0_scalar,
                        i_vec.v1_scalar};

  // Sequence and implication operators are outside the proof front end
`ifndef FORMAL

  // ===========================================================================
  // Assertions
  // ===========================================================================

  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  for (genvar slot = 0; slot < 2; slot++) begin : g_assert
    a_grain_legal :
    assert property (shuf_a2_r[slot] |-> 2'(grain_a2_r[slot]) != 2'd3);

    a_kill_drops_result :
    assert property (i_kill |-> !o_res_valid[slot]);

    a_result_age :
    assert property (shuf_a1[slot] && !i_kill ##1 !i_kill ##1 !i_kill ##1 !i_kill
                     |-> o_res_valid[slot]);

    a_sub_saturates :
    assert property (shuf_a2_r[slot] && fused_a2_r[slot] && sub_a2_r[slot] |-> sat_a2_r[slot]);

    a_plain_addend_zero :
    assert property (shuf_a2_r[slot] && !fused_a2_r[slot]
                     |=> addend_a3_r[slot] == '0 && !carry_a3_r[slot] && !sat_a3_r[slot]);

    // Adding zero with no carry never overflows, so vshuf sees the crossbar.
    // The case equality also requires an unknown byte in the same place.
    a_plain_result :
    assert property (shuf_a3_r[slot] && addend_a3_r[slot] == '0 && !carry_a3_r[slot]
                     |-> result_a3[slot] === moved_a3[slot]);

    a_addend_known :
    assert property (shuf_a3_r[slot] |-> !$isunknown({carry_a3_r[slot], sat_a3_r[slot]}));

    for (genvar out = 0; out < BYTES; out++) begin : g_out
      a_select_one_hot :
      assert property (shuf_a3_r[slot] |-> $onehot(select_a3[slot][BYTES*out+:BYTES]));
    end
  end

  a_trace_with_write :
  assert property (o_trace_tmem[0].valid == tm_write[0] && o_trace_tmem[1].valid == tm_write[1]);

`endif

endmodule
