// -----------------------------------------------------------------------------
// mvd_vmem.sv
// Vector memory unit with VAGU, two halves and ports
// -----------------------------------------------------------------------------

module mvd_vmem
  import mvd_pkg::*;
#(
    parameter  int LANES    = 16,
    parameter  int LINES    = VMEM_LINES,
    parameter  int SB_DEPTH = 4,
    localparam int COLUMNS  = LANES * 4,
    localparam int VLEN_W   = LANES * 32
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Issue and lanes
    input  vec_issue_t                    i_vec,
    input  logic         [    VLEN_W-1:0] i_st_data        [2],
    input  logic         [   COLUMNS-1:0] i_st_mask        [2],
    // MMRF: vst.m data at age 2, vld.m data at age 6 in o_ld_data
    input  logic         [    VLEN_W-1:0] i_mmrf_st_data   [2],
    output logic                          o_ld_mmrf        [2],
    output logic                          o_ld_valid       [2],
    output logic         [VREG_IDX_W-1:0] o_ld_vd          [2],
    output logic         [   COLUMNS-1:0] o_ld_mask        [2],
    output logic         [    VLEN_W-1:0] o_ld_data        [2],
    // Pipeline control
    input  logic                          i_kill,
    output trap_report_t                  o_trap,
    output logic         [  VA_COUNT-1:0] o_va_half,
    output dbg_access_t                   o_dbg_access     [2],
    // CSR bus
    input  csr_addr_t                     i_csr_rd_addr,
    output logic         [          31:0] o_csr_rd_data,
    input  csr_wr_t                       i_csr_wr_spec,
    input  csr_wr_t                       i_csr_wr,
    // External ports
    input  vmem_req_t                     i_vmem_dma_req,
    output logic                          o_vmem_dma_grant,
    input  vmem_req_t                     i_vmem_axi_req,
    output logic                          o_vmem_axi_grant,
    output logic                          o_vmem_rvalid_dma,
    output logic                          o_vmem_rvalid_axi,
    output logic         [         511:0] o_vmem_rdata,
    output logic         [          63:0] o_vmem_rerror,
    // Columns above LANES * 4 are absent at reduced lane counts
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [          63:0] i_parity_inject,
    /* verilator lint_on UNUSEDSIGNAL */
    // Trace
    output trace_vmem_t                   o_trace_vmem     [2],
    output trace_csr_t                    o_trace_csr1,
    output trace_csr_t                    o_trace_csr2
);

  localparam int OFFSET_W = $clog2(COLUMNS);
  localparam int LINE_W = $clog2(LINES);
  localparam int HALVES = 2;

  typedef logic [COLUMNS-1:0] cmask_t;
  typedef logic [VLEN_W-1:0] cdata_t;

  typedef struct packed {
    logic                   valid;
    logic                   load;
    logic                   mmrf;
    logic [VREG_IDX_W-1:0]  vd;
    logic [VMEM_ADDR_W-1:0] ea;
    cmask_t                 size_mask;
  } op_t;

  // ===========================================================================
  // Address generation (age 1)
  // ===========================================================================

  logic [VMEM_ADDR_W-1:0] ea[2];

  mvd_vagu #(
      .LANES(LANES)
  ) u_vagu (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_vec        (i_vec),
      .i_kill       (i_kill),
      .o_ea         (ea),
      .o_va_half    (o_va_half),
      .i_csr_rd_addr(i_csr_rd_addr),
      .o_csr_rd_data(o_csr_rd_data),
      .i_csr_wr_spec(i_csr_wr_spec),
      .i_csr_wr     (i_csr_wr),
      .o_trace_csr1 (o_trace_csr1),
      .o_trace_csr2 (o_trace_csr2)
  );

  // Register bytes 0 to n - 1 of an access of n bytes
  function automatic cmask_t size_mask(logic [1:0] size);
    int bytes;
    case (vsize_e'(size))
      VSIZE_64: bytes = 64;
      VSIZE_32: bytes = 32;
      VSIZE_16: bytes = 16;
      default:  bytes = 4;
    endcase
    for (int k = 0; k < COLUMNS; k++) size_mask[k] = k < bytes;
  endfunction

  // Bytes less one of a size mask, which holds 4, 16, 32 or 64 bytes
  function automatic logic [DBG_SPAN_W-1:0] span_of(cmask_t mask);
    span_of = DBG_SPAN_W'(3);
    for (int k = 15; k < COLUMNS; k = 2 * k + 1) begin
      if (mask[k]) span_of = DBG_SPAN_W'(k);
    end
  endfunction

  function automatic cdata_t byte_mask(cmask_t mask);
    for (int k = 0; k < COLUMNS; k++) byte_mask[k*8+:8] = {8{mask[k]}};
  endfunction

  // Address bits above the line index are aliases when LINES is reduced
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [LINE_W-1:0] line_of(logic [VMEM_ADDR_W-1:0] addr);
    return addr[OFFSET_W+:LINE_W];
  endfunction

  function automatic logic [OFFSET_W-1:0] offset_of(logic [VMEM_ADDR_W-1:0] addr);
    return addr[OFFSET_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Slot pipelines
  // ===========================================================================

  op_t                    op_age1         [     2];
  op_t                    op2_r           [     2];
  op_t                    op3_r           [     2];
  op_t                    op4_r           [     2];
  op_t                    op5_r           [     2];
  op_t                    op6_r           [     2];
  logic                   store2          [     2];
  logic                   store3_r        [     2];
  logic                   store4_r        [     2];
  cmask_t                 window2         [     2];
  cdata_t                 st_data3_r      [     2];
  cmask_t                 st_mask3_r      [     2];
  cdata_t                 data4_r         [     2];
  cmask_t                 wbe4_r          [     2];
  cdata_t                 trace_data4_r   [     2];
  cmask_t                 trace_mask4_r   [     2];
  cdata_t                 data5_r         [     2];
  cdata_t                 data6_r         [     2];
  cdata_t                 load_data3      [     2];
  cdata_t                 st_data_turned  [     2];
  cmask_t                 st_mask_turned  [     2];
  cdata_t                 load_data_turned[     2];
  logic                   parity_fault    [     2];

  // Half results, one cycle after each access
  logic   [COLUMNS*8-1:0] half_rdata      [HALVES];
  logic   [  COLUMNS-1:0] half_rerror     [HALVES];
  logic   [   HALVES-1:0] half_fault;

  for (genvar s = 0; s < 2; s++) begin : g_slot
    // Only the fields of the memory forms are read here
    /* verilator lint_off UNUSEDSIGNAL */
    slot_word_t word;
    /* verilator lint_on UNUSEDSIGNAL */
    vl_op_e     op;
    logic       mmrf;

    // Decode
    assign word = (s == 0) ? i_vec.vl0 : i_vec.vl1;
    assign op   = vl_op_e'(word[31:26]);
    assign mmrf = op inside {VL_LD_M, VL_ST_M};

    always_comb begin
      op_age1[s].valid     = i_vec.valid && (op inside {VL_LD, VL_ST, VL_LD_M, VL_ST_M});
      op_age1[s].load      = op inside {VL_LD, VL_LD_M};
      op_age1[s].mmrf      = mmrf;
      op_age1[s].vd        = mmrf ? '0 : word[22:18];
      op_age1[s].ea        = ea[s];
      op_age1[s].size_mask = size_mask(mmrf ? VSIZE_64 : word[13:12]);
    end

    // Age 2: bank select, store data arrives
    assign store2[s] = op2_r[s].valid && !op2_r[s].load;

    mvd_vmem_rotate #(
        .COUNT  (COLUMNS),
        .ELEMENT(1),
        .LEFT   (1'b1)
    ) u_window (
        .i_data  (op2_r[s].size_mask),
        .i_amount(offset_of(op2_r[s].ea)),
        .o_data  (window2[s])
    );

    // Age 3: load data and parity, store data turned to column order
    assign load_data3[s] = half_rdata[op3_r[s].ea[VMEM_HALF_BIT]];
    assign parity_fault[s] = op3_r[s].valid && op3_r[s].load && half_fault[op3_r[s].ea[VMEM_HALF_BIT]];

    mvd_vmem_rotate #(
        .COUNT  (COLUMNS),
        .ELEMENT(8),
        .LEFT   (1'b1)
    ) u_st_data (
        .i_data  (st_data3_r[s]),
        .i_amount(offset_of(op3_r[s].ea)),
        .o_data  (st_data_turned[s])
    );

    mvd_vmem_rotate #(
        .COUNT  (COLUMNS),
        .ELEMENT(1),
        .LEFT   (1'b1)
    ) u_st_mask (
        .i_data  (st_mask3_r[s]),
        .i_amount(offset_of(op3_r[s].ea)),
        .o_data  (st_mask_turned[s])
    );

    // Age 5: read rotate
    mvd_vmem_rotate #(
        .COUNT  (COLUMNS),
        .ELEMENT(8),
        .LEFT   (1'b0)
    ) u_ld_data (
        .i_data  (data5_r[s]),
        .i_amount(offset_of(op5_r[s].ea)),
        .o_data  (load_data_turned[s])
    );

    // Valid bits. A kill drops ages 1 to 4 and keeps 5.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        op2_r[s].valid <= 1'b0;
        op3_r[s].valid <= 1'b0;
        op4_r[s].valid <= 1'b0;
        op5_r[s].valid <= 1'b0;
        op6_r[s].valid <= 1'b0;
        store3_r[s]    <= 1'b0;
        store4_r[s]    <= 1'b0;
      end else begin
        op2_r[s].valid <= op_age1[s].valid && !i_kill;
        op3_r[s].valid <= op2_r[s].valid && !i_kill;
        op4_r[s].valid <= op3_r[s].valid && !i_kill;
        op5_r[s].valid <= op4_r[s].valid && op4_r[s].load && !i_kill;
        op6_r[s].valid <= op5_r[s].valid;
        store3_r[s]    <= store2[s] && !i_kill;
        store4_r[s]    <= store3_r[s] && !i_kill;
      end
    end

    // Payload
    always_ff @(posedge i_clk) begin
      op2_r[s].load      <= op_age1[s].load;
      op2_r[s].mmrf      <= op_age1[s].mmrf;
      op2_r[s].vd        <= op_age1[s].vd;
      op2_r[s].ea        <= op_age1[s].ea;
      op2_r[s].size_mask <= op_age1[s].size_mask;
      op3_r[s].load      <= op2_r[s].load;
      op3_r[s].mmrf      <= op2_r[s].mmrf;
      op3_r[s].vd        <= op2_r[s].vd;
      op3_r[s].ea        <= op2_r[s].ea;
      op3_r[s].size_mask <= op2_r[s].size_mask;
      op4_r[s].load      <= op3_r[s].load;
      op4_r[s].mmrf      <= op3_r[s].mmrf;
      op4_r[s].vd        <= op3_r[s].vd;
      op4_r[s].ea        <= op3_r[s].ea;
      op4_r[s].size_mask <= op3_r[s].size_mask;
      op5_r[s].load      <= op4_r[s].load;
      op5_r[s].mmrf      <= op4_r[s].mmrf;
      op5_r[s].vd        <= op4_r[s].vd;
      op5_r[s].ea        <= op4_r[s].ea;
      op5_r[s].size_mask <= op4_r[s].size_mask;
      op6_r[s].load      <= op5_r[s].load;
      op6_r[s].mmrf      <= op5_r[s].mmrf;
      op6_r[s].vd        <= op5_r[s].vd;
      op6_r[s].ea        <= op5_r[s].ea;
      op6_r[s].size_mask <= op5_r[s].size_mask;
      // vst.m moves the whole MMRF read with no predicate
      if (store2[s]) begin
        st_data3_r[s] <= op2_r[s].mmrf ? i_mmrf_st_data[s] : i_st_data[s];
        st_mask3_r[s] <= (op2_r[s].mmrf ? '1 : i_st_mask[s]) & op2_r[s].size_mask;
      end
      if (op3_r[s].valid) begin
        data4_r[s]       <= op3_r[s].load ? load_data3[s] : st_data_turned[s];
        wbe4_r[s]        <= st_mask_turned[s];
        trace_data4_r[s] <= st_data3_r[s] & byte_mask(st_mask3_r[s]);
        trace_mask4_r[s] <= st_mask3_r[s];
      end
      if (op4_r[s].valid) data5_r[s] <= data4_r[s];
      if (op5_r[s].valid) data6_r[s] <= load_data_turned[s] & byte_mask(op5_r[s].size_mask);
    end

    // Age 6: load data to the lanes, or to the MMRF for vld.m
    assign o_ld_valid[s] = op6_r[s].valid && !op6_r[s].mmrf;
    assign o_ld_mmrf[s]  = op6_r[s].valid && op6_r[s].mmrf;
    assign o_ld_vd[s]    = op6_r[s].vd;
    assign o_ld_mask[s]  = op6_r[s].size_mask;
    assign o_ld_data[s]  = data6_r[s];

    // Age 2: access for the watchpoints
    always_comb begin
      o_dbg_access[s]       = '0;
      o_dbg_access[s].valid = op2_r[s].valid;
      o_dbg_access[s].write = !op2_r[s].load;
      o_dbg_access[s].addr  = op2_r[s].ea;
      o_dbg_access[s].span  = span_of(op2_r[s].size_mask);
    end

    // Age 4: committed store trace
    always_comb begin
      o_trace_vmem[s]                   = '0;
      o_trace_vmem[s].valid             = store4_r[s] && !i_kill;
      o_trace_vmem[s].addr              = op4_r[s].ea;
      o_trace_vmem[s].mask[COLUMNS-1:0] = trace_mask4_r[s];
      o_trace_vmem[s].data[VLEN_W-1:0]  = trace_data4_r[s];
    end
  end

  // ===========================================================================
  // Parity trap (age 3)
  // ===========================================================================

  always_comb begin
    o_trap       = '0;
    o_trap.cause = TRAP_VMEM_PARITY;
    if (parity_fault[0]) begin
      o_trap.valid = !i_kill;
      o_trap.tval  = 32'(op3_r[0].ea);
    end else if (parity_fault[1]) begin
      o_trap.valid = !i_kill;
      o_trap.tval  = 32'(op3_r[1].ea);
    end
  end

  // ===========================================================================
  // External arbitration
  // ===========================================================================

  localparam int REQ_LINE_W = VMEM_ADDR_W - 6;

  logic      [HALVES-1:0] ext_free;
  logic                   dma_half;
  logic                   axi_half;
  logic                   ext_read_dma_r;
  logic                   ext_read_axi_r;
  logic                   ext_half_r;
  logic                   axi_hold;
  // The valid bit of the selected request is replaced by the grant
  /* verilator lint_off UNUSEDSIGNAL */
  vmem_req_t              ext_req;
  /* verilator lint_on UNUSEDSIGNAL */

  assign dma_half = i_vmem_dma_req.line[REQ_LINE_W-1];
  assign axi_half = i_vmem_axi_req.line[REQ_LINE_W-1];

  // An AXI request that lost a free cycle to the DMA takes the next free cycle
  // of its half, and only in that cycle is the DMA held back
  mvd_mem_share u_share (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_sub_valid(i_vmem_axi_req.valid),
      .i_sub_free (ext_free[axi_half]),
      .i_sub_grant(o_vmem_axi_grant),
      .o_sub_hold (axi_hold)
  );

  // One external access per cycle, because both share the read data bus
  assign o_vmem_dma_grant = i_vmem_dma_req.valid && ext_free[dma_half] && !axi_hold;
  assign o_vmem_axi_grant = i_vmem_axi_req.valid && ext_free[axi_half] && !o_vmem_dma_grant;
  assign ext_req          = o_vmem_dma_grant ? i_vmem_dma_req : i_vmem_axi_req;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ext_read_dma_r <= 1'b0;
      ext_read_axi_r <= 1'b0;
    end else begin
      ext_read_dma_r <= o_vmem_dma_grant && !i_vmem_dma_req.write;
      ext_read_axi_r <= o_vmem_axi_grant && !i_vmem_axi_req.write;
    end
  end

  always_ff @(posedge i_clk) begin
    ext_half_r <= o_vmem_dma_grant ? dma_half : axi_half;
  end

  // ===========================================================================
  // Halves
  // ===========================================================================

  for (genvar h = 0; h < HALVES; h++) begin : g_half
    logic                   core_slot1;
    logic                   core_valid;
    logic [VMEM_ADDR_W-1:0] core_ea;
    logic [VMEM_ADDR_W-1:0] push_ea;
    logic                   push_slot1;
    logic                   push_valid;
    logic                   ext_valid;

    // HALF_CONFLICT keeps the two slots of a packet on different halves
    assign core_slot1 = op2_r[1].valid && op2_r[1].ea[VMEM_HALF_BIT] == 1'(h);
    assign core_valid = (op2_r[0].valid && op2_r[0].ea[VMEM_HALF_BIT] == 1'(h)) || core_slot1;
    assign core_ea = core_slot1 ? op2_r[1].ea : op2_r[0].ea;

    assign push_slot1 = store4_r[1] && op4_r[1].ea[VMEM_HALF_BIT] == 1'(h);
    assign push_ea = push_slot1 ? op4_r[1].ea : op4_r[0].ea;
    assign push_valid = !i_kill &&
        ((store4_r[0] && op4_r[0].ea[VMEM_HALF_BIT] == 1'(h)) || push_slot1);

    assign ext_valid = (o_vmem_dma_grant && dma_half == 1'(h)) ||
        (o_vmem_axi_grant && axi_half == 1'(h));

    mvd_vmem_half #(
        .LANES   (LANES),
        .LINES   (LINES),
        .SB_DEPTH(SB_DEPTH)
    ) u_half (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_core_valid   (core_valid),
        .i_core_load    (core_slot1 ? op2_r[1].load : op2_r[0].load),
        .i_core_line    (line_of(core_ea)),
        .i_core_offset  (offset_of(core_ea)),
        .i_core_window  (core_slot1 ? window2[1] : window2[0]),
        .i_push_valid   (push_valid),
        .i_push_line    (line_of(push_ea)),
        .i_push_offset  (offset_of(push_ea)),
        .i_push_wbe     (push_slot1 ? wbe4_r[1] : wbe4_r[0]),
        .i_push_data    (push_slot1 ? data4_r[1] : data4_r[0]),
        .o_ext_free     (ext_free[h]),
        .i_ext_valid    (ext_valid),
        .i_ext_write    (ext_req.write),
        .i_ext_line     (ext_req.line[LINE_W-1:0]),
        .i_ext_wbe      (ext_req.wbe[COLUMNS-1:0]),
        .i_ext_wdata    (ext_req.wdata[COLUMNS*8-1:0]),
        .i_parity_inject(i_parity_inject[COLUMNS-1:0]),
        .o_rdata        (half_rdata[h]),
        .o_rerror       (half_rerror[h]),
        .o_fault        (half_fault[h])
    );
  end

  // ===========================================================================
  // External read return
  // ===========================================================================

  // The half answers one cycle after the grant, and the rest of the read
  // latency is a delay line.
  localparam int RETURN_STAGES = VMEM_RD_LATENCY - 1;

  logic                 return_dma_r  [RETURN_STAGES];
  logic                 return_axi_r  [RETURN_STAGES];
  logic [COLUMNS*8-1:0] return_data_r [RETURN_STAGES];
  logic [  COLUMNS-1:0] return_error_r[RETURN_STAGES];

  always_ff @(posedge i_clk) begin
    for (int stage = 0; stage < RETURN_STAGES; stage++) begin
      if (!i_rst_n) begin
        return_dma_r[stage] <= 1'b0;
        return_axi_r[stage] <= 1'b0;
      end else if (stage == 0) begin
        return_dma_r[stage] <= ext_read_dma_r;
        return_axi_r[stage] <= ext_read_axi_r;
      end else begin
        return_dma_r[stage] <= return_dma_r[stage-1];
        return_axi_r[stage] <= return_axi_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int stage = 0; stage < RETURN_STAGES; stage++) begin
      if (stage == 0) begin
        if (ext_read_dma_r || ext_read_axi_r) begin
          return_data_r[stage]  <= half_rdata[ext_half_r];
          return_error_r[stage] <= half_rerror[ext_half_r];
        end
      end else if (return_dma_r[stage-1] || return_axi_r[stage-1]) begin
        return_data_r[stage]  <= return_data_r[stage-1];
        return_error_r[stage] <= return_error_r[stage-1];
      end
    end
  end

  always_comb begin
    o_vmem_rvalid_dma           = return_dma_r[RETURN_STAGES-1];
    o_vmem_rvalid_axi           = return_axi_r[RETURN_STAGES-1];
    o_vmem_rdata                = '0;
    o_vmem_rerror               = '0;
    o_vmem_rdata[COLUMNS*8-1:0] = return_data_r[RETURN_STAGES-1];
    o_vmem_rerror[COLUMNS-1:0]  = return_error_r[RETURN_STAGES-1];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic half_clash;

  assign half_clash = op2_r[0].valid && op2_r[1].valid &&
      op2_r[0].ea[VMEM_HALF_BIT] == op2_r[1].ea[VMEM_HALF_BIT];

  a_no_half_conflict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !half_clash);

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_vmem_dma_grant && o_vmem_axi_grant));

  a_dma_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_vmem_dma_req.valid && !o_vmem_dma_grant && i_rst_n
  ) || (i_vmem_dma_req.valid && i_vmem_dma_req == $past(
      i_vmem_dma_req
  )));

  a_axi_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_vmem_axi_req.valid && !o_vmem_axi_grant && i_rst_n
  ) || (i_vmem_axi_req.valid && i_vmem_axi_req == $past(
      i_vmem_axi_req
  )));

  a_one_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_vmem_rvalid_dma && o_vmem_rvalid_axi));

`ifndef FORMAL
  a_trap_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_trap.valid));
`endif

  if (LINES != 2 ** LINE_W || COLUMNS * LINES > 2 ** VMEM_HALF_BIT) begin : g_bad_lines
    $error("mvd_vmem: LINES must be a power of two that fits a half");
  end

endmodule
