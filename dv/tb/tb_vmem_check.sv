// -----------------------------------------------------------------------------
// tb_vmem_check.sv
// Vector loads against a byte array of the VMEM
// -----------------------------------------------------------------------------

// The property of the unaligned-access proof, checked on every simulated
// program. The byte array takes committed core stores at age 4 and DMA and
// AXI writes at their grant. A load takes its bytes at age 2 and returns
// them at age 6, at any offset and with wrap inside its half. Bytes never
// written are not compared, and neither are bytes that a store of age 3 or
// 4 or an external write within two cycles of the load's read may change,
// because the in-flight rule and the bank arbitration leave their order
// open.
module tb_vmem_check
  import mvd_pkg::*;
#(
    parameter  int LANES   = 16,
    parameter  int LINES   = VMEM_LINES,
    localparam int COLUMNS = LANES * 4,
    localparam int VLEN_W  = LANES * 32
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_kill,
    input logic                          i_ld2      [2],
    input logic        [VMEM_ADDR_W-1:0] i_ea2      [2],
    input logic                          i_st3      [2],
    input logic        [VMEM_ADDR_W-1:0] i_ea3      [2],
    input logic        [    COLUMNS-1:0] i_mask3    [2],
    input logic                          i_st4      [2],
    input logic        [VMEM_ADDR_W-1:0] i_ea4      [2],
    input logic        [    COLUMNS-1:0] i_mask4    [2],
    input logic                          i_ld6      [2],
    input logic        [VMEM_ADDR_W-1:0] i_ea6      [2],
    input logic        [    COLUMNS-1:0] i_size6    [2],
    input logic        [     VLEN_W-1:0] i_ld_data  [2],
    input trace_vmem_t                   i_trace    [2],
    input vmem_req_t                     i_dma_req,
    input logic                          i_dma_grant,
    input vmem_req_t                     i_axi_req,
    input logic                          i_axi_grant
);

  localparam int HALF_BYTES = COLUMNS * LINES;
  localparam longint SETTLE = 2;

  function automatic int byte_address(logic [VMEM_ADDR_W-1:0] ea, int k);
    int half;
    int place;
    half  = int'(ea[VMEM_HALF_BIT]);
    place = (int'(ea[VMEM_HALF_BIT-1:0]) + k) % HALF_BYTES;
    return half * (1 << VMEM_HALF_BIT) + place;
  endfunction

  // ===========================================================================
  // Byte array
  // ===========================================================================

  logic   [7:0] bytes_r   [int];
  longint       external_r[int];
  longint       cycle = 0;

  // The line index holds the half in its top bit, and a line holds COLUMNS
  // bytes at reduced lane counts
  task automatic external(vmem_req_t req);
    int base;
    base = int'(req.line[VMEM_ADDR_W-7]) * (1 << VMEM_HALF_BIT) +
        int'(req.line[VMEM_ADDR_W-8:0]) * COLUMNS;
    for (int k = 0; k < COLUMNS; k++) begin
      if (req.wbe[k]) begin
        bytes_r[base+k]    = req.wdata[8*k+:8];
        external_r[base+k] = cycle;
      end
    end
  endtask

  // ===========================================================================
  // Loads
  // ===========================================================================

  // Expected bytes and the bytes to compare, taken at age 2 before the
  // stores that commit in the same cycle
  logic   [ VLEN_W-1:0] expect_r[2][3:6];
  logic   [COLUMNS-1:0] check_r [2][3:6];
  longint               read_r  [2][3:6];

  function automatic logic store_covers(int address);
    for (int s = 0; s < 2; s++) begin
      for (int k = 0; k < COLUMNS; k++) begin
        if (i_st3[s] && i_mask3[s][k] && byte_address(i_ea3[s], k) == address) return 1'b1;
        if (i_st4[s] && i_mask4[s][k] && byte_address(i_ea4[s], k) == address) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // The snapshot is taken before the array takes this cycle's writes, in
  // one block so that the order is fixed
  always @(posedge i_clk) begin
    for (int s = 0; s < 2; s++) begin
      logic [ VLEN_W-1:0] data;
      logic [COLUMNS-1:0] check;
      data  = '0;
      check = '0;
      if (i_ld2[s]) begin
        for (int k = 0; k < COLUMNS; k++) begin
          int address;
          address = byte_address(i_ea2[s], k);
          if (bytes_r.exists(address) && !store_covers(address)) begin
            data[8*k+:8] = bytes_r[address];
            check[k]     = 1'b1;
          end
        end
      end
      expect_r[s][3] <= data;
      check_r[s][3]  <= check;
      read_r[s][3]   <= cycle;
      for (int age = 4; age <= 6; age++) begin
        expect_r[s][age] <= expect_r[s][age-1];
        check_r[s][age]  <= check_r[s][age-1];
        read_r[s][age]   <= read_r[s][age-1];
      end
    end

    cycle <= cycle + 1;
    for (int s = 0; s < 2; s++) begin
      if (i_trace[s].valid) begin
        for (int k = 0; k < COLUMNS; k++) begin
          if (i_trace[s].mask[k])
            bytes_r[byte_address(i_trace[s].addr, k)] = i_trace[s].data[8*k+:8];
        end
      end
    end
    if (i_dma_grant && i_dma_req.write) external(i_dma_req);
    if (i_axi_grant && i_axi_req.write) external(i_axi_req);
  end

  // A byte written from outside near the load's read is not compared. The
  // compare of a load at age 6 is registered, so it is reported one cycle
  // later.
  logic mismatch_r[2] = '{1'b0, 1'b0};
  logic compared_r[2] = '{1'b0, 1'b0};

  always @(posedge i_clk) begin
    for (int s = 0; s < 2; s++) begin
      logic mismatch;
      mismatch = 1'b0;
      for (int k = 0; k < COLUMNS; k++) begin
        int address;
        address = byte_address(i_ea6[s], k);
        if (i_ld6[s] && check_r[s][6][k] && i_size6[s][k] && !(external_r.exists(
                address
            ) && external_r[address] + SETTLE >= read_r[s][6]) &&
                i_ld_data[s][8*k+:8] !== expect_r[s][6][8*k+:8]) begin
          mismatch = 1'b1;
        end
      end
      mismatch_r[s] <= mismatch && i_rst_n;
      compared_r[s] <= i_ld6[s] && (check_r[s][6] & i_size6[s]) != '0 && i_rst_n;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  int compared = 0;

  always @(posedge i_clk) begin
    for (int s = 0; s < 2; s++) compared += int'(compared_r[s]);
  end

  final $display("VMEM check: %0d loads compared", compared);

  for (genvar s = 0; s < 2; s++) begin : g_slot
    a_load_bytes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !mismatch_r[s]);
  end

endmodule

bind mvd_vmem tb_vmem_check #(
    .LANES(LANES),
    .LINES(LINES)
) u_vmem_check (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_kill     (i_kill),
    .i_ld2      ('{op2_r[0].valid && op2_r[0].load, op2_r[1].valid && op2_r[1].load}),
    .i_ea2      ('{op2_r[0].ea, op2_r[1].ea}),
    .i_st3      ('{op3_r[0].valid && !op3_r[0].load, op3_r[1].valid && !op3_r[1].load}),
    .i_ea3      ('{op3_r[0].ea, op3_r[1].ea}),
    .i_mask3    (st_mask3_r),
    .i_st4      (store4_r),
    .i_ea4      ('{op4_r[0].ea, op4_r[1].ea}),
    .i_mask4    (trace_mask4_r),
    .i_ld6      ('{op6_r[0].valid && op6_r[0].load, op6_r[1].valid && op6_r[1].load}),
    .i_ea6      ('{op6_r[0].ea, op6_r[1].ea}),
    .i_size6    ('{op6_r[0].size_mask, op6_r[1].size_mask}),
    .i_ld_data  (o_ld_data),
    .i_trace    (o_trace_vmem),
    .i_dma_req  (i_vmem_dma_req),
    .i_dma_grant(o_vmem_dma_grant),
    .i_axi_req  (i_vmem_axi_req),
    .i_axi_grant(o_vmem_axi_grant)
);
