// -----------------------------------------------------------------------------
// mvd_vagu.sv
// Vector address registers va0 to va7 and effective addresses
// -----------------------------------------------------------------------------

module mvd_vagu
  import mvd_pkg::*;
#(
    parameter int LANES = 16
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // Only the valid bit and the two VL slot words are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  vec_issue_t                   i_vec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         i_kill,
    output logic       [VMEM_ADDR_W-1:0] o_ea         [2],
    output logic       [   VA_COUNT-1:0] o_va_half,
    input  csr_addr_t                    i_csr_rd_addr,
    output logic       [           31:0] o_csr_rd_data,
    input  csr_wr_t                      i_csr_wr_spec,
    input  csr_wr_t                      i_csr_wr,
    output trace_csr_t                   o_trace_csr1,
    output trace_csr_t                   o_trace_csr2
);

  localparam int ADDR_W = VMEM_ADDR_W;
  localparam int LOW_W = VMEM_HALF_BIT;
  localparam int MODE_W = 2;
  localparam int COLUMNS = LANES * 4;
  localparam int WIDE_W = ADDR_W + 2;
  localparam int SIZES = 4;

  localparam int FIELD_ADDR = 0;
  localparam int FIELD_STEP = 1;
  localparam int FIELD_BASE = 2;
  localparam int FIELD_LEN = 3;
  localparam int FIELD_MODE = 4;

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [ADDR_W-1:0] step;
    logic [ADDR_W-1:0] base;
    logic [ADDR_W-1:0] len;
    logic [MODE_W-1:0] mode;
  } va_reg_t;

  typedef struct packed {
    logic                valid;
    logic [VA_IDX_W-1:0] va;
    logic [ADDR_W-1:0]   addr;
  } va_update_t;

  // ===========================================================================
  // Register copies
  // ===========================================================================

  va_reg_t              spec_r   [VA_COUNT];
  va_reg_t              spec_nxt [VA_COUNT];
  va_reg_t              spec_kept[VA_COUNT];
  va_reg_t              comm_r   [VA_COUNT];
  va_reg_t              comm_nxt [VA_COUNT];

  // Post-modified address of each register for each access size, a cycle
  // ahead of the access, so that an issuing access only selects it
  logic    [ADDR_W-1:0] post_r   [VA_COUNT] [SIZES];

  // ===========================================================================
  // Slot decode and address arithmetic
  // ===========================================================================

  function automatic logic [LOW_W-1:0] reverse(logic [LOW_W-1:0] value);
    for (int b = 0; b < LOW_W; b++) reverse[b] = value[LOW_W-1-b];
  endfunction

  // Bytes moved by an access, limited to the vector length
  function automatic logic [LOW_W-1:0] access_bytes(logic [1:0] size);
    int bytes;
    case (vsize_e'(size))
      VSIZE_64: bytes = 64;
      VSIZE_32: bytes = 32;
      VSIZE_16: bytes = 16;
      default:  bytes = 4;
    endcase
    if (bytes > COLUMNS) bytes = COLUMNS;
    return LOW_W'(bytes);
  endfunction

  function automatic logic [ADDR_W-1:0] post_modify(va_reg_t va, logic [1:0] size);
    logic [ LOW_W-1:0] next;
    logic [WIDE_W-1:0] sum;
    logic [WIDE_W-1:0] limit;
    logic [WIDE_W-1:0] start;
    logic [ LOW_W-1:0] bytes;
    bytes = access_bytes(size);
    start = WIDE_W'(va.base[LOW_W-1:0]);
    sum   = WIDE_W'(va.addr[LOW_W-1:0]) + {{(WIDE_W - ADDR_W) {va.step[ADDR_W-1]}}, va.step};
    limit = start + WIDE_W'(va.len);
    case (va_mode_e'(va.mode))
      VA_LINEAR: next = va.addr[LOW_W-1:0] + bytes;
      VA_STRIDE: next = sum[LOW_W-1:0];
      VA_CIRCULAR: begin
        next = sum[LOW_W-1:0];
        if (!va.step[ADDR_W-1] && sum >= limit) next = sum[LOW_W-1:0] - va.len[LOW_W-1:0];
        if (va.step[ADDR_W-1] && $signed(sum) < $signed(start)) begin
          next = sum[LOW_W-1:0] + va.len[LOW_W-1:0];
        end
      end
      default:   next = reverse(reverse(va.addr[LOW_W-1:0]) + reverse(va.step[LOW_W-1:0]));
    endcase
    return {va.addr[VMEM_HALF_BIT], next};
  endfunction

  va_update_t update_age1[2];
  va_update_t update_r   [2] [3];
  va_update_t update_nxt [2] [3];

  for (genvar s = 0; s < 2; s++) begin : g_slot
    // The register fields of the slot word belong to the lanes
    /* verilator lint_off UNUSEDSIGNAL */
    slot_word_t                word;
    /* verilator lint_on UNUSEDSIGNAL */
    vl_op_e                    op;
    logic                      access;
    logic                      mmrf;
    logic       [VA_IDX_W-1:0] va;
    logic                      pm;
    logic       [         1:0] size;
    logic       [   LOW_W-1:0] offset;
    logic       [  ADDR_W-1:0] reg_addr;

    assign word     = (s == 0) ? i_vec.vl0 : i_vec.vl1;
    assign op       = vl_op_e'(word[31:26]);
    assign access   = op inside {VL_LD, VL_ST, VL_LD_M, VL_ST_M};
    assign mmrf     = op inside {VL_LD_M, VL_ST_M};
    assign va       = mmrf ? word[16:14] : word[17:15];
    assign pm       = mmrf ? word[13] : word[14];
    assign size     = mmrf ? VSIZE_64 : word[13:12];

    // The immediate of vaadd is 15 bits, that of an access 10 bits
    assign offset   = (op == VL_VAADD) ? LOW_W'($signed(word[14:0])) : LOW_W'($signed(word[9:0]));
    assign reg_addr = spec_r[va].addr;

    assign o_ea[s]  = {reg_addr[VMEM_HALF_BIT], reg_addr[LOW_W-1:0] + offset};

    always_comb begin
      update_age1[s].valid = i_vec.valid && ((access && pm) || op == VL_VAADD);
      update_age1[s].va    = va;
      update_age1[s].addr  = (op == VL_VAADD) ? o_ea[s] : post_r[va][size];
    end
  end

  // ===========================================================================
  // Update pipeline to the commit point
  // ===========================================================================

  // Entries are ages 2, 3 and 4. A kill drops every one of them.
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      update_nxt[s][0] = update_age1[s];
      update_nxt[s][1] = update_r[s][0];
      update_nxt[s][2] = update_r[s][1];
      for (int age = 0; age < 3; age++) begin
        if (i_kill) update_nxt[s][age].valid = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < 2; s++) begin
      for (int age = 0; age < 3; age++) begin
        if (!i_rst_n) update_r[s][age].valid <= 1'b0;
        else update_r[s][age].valid <= update_nxt[s][age].valid;
        update_r[s][age].va   <= update_nxt[s][age].va;
        update_r[s][age].addr <= update_nxt[s][age].addr;
      end
    end
  end

  // ===========================================================================
  // Next register state
  // ===========================================================================

  function automatic va_reg_t csr_write(va_reg_t value, csr_wr_t wr, logic [VA_IDX_W-1:0] index);
    va_reg_t result = value;
    if (wr.valid && wr.addr[CSR_ADDR_W-1:6] == CSR_VA_ADDR[CSR_ADDR_W-1:6] &&
        wr.addr[2:0] == index) begin
      case (int'(wr.addr[5:3]))
        FIELD_ADDR: result.addr = wr.data[ADDR_W-1:0];
        FIELD_STEP: result.step = wr.data[ADDR_W-1:0];
        FIELD_BASE: result.base = wr.data[ADDR_W-1:0];
        FIELD_LEN:  result.len = wr.data[ADDR_W-1:0];
        FIELD_MODE: result.mode = wr.data[MODE_W-1:0];
        default:    ;
      endcase
    end
    return result;
  endfunction

  // Two writes of one register in one cycle break the in-flight rule. VL0
  // is then kept over VL1, and both over a CSR write.
  // The address updates of the issuing packet are applied last, so that the
  // CSR read below can take them through a short mux.
  always_comb begin
    for (int index = 0; index < VA_COUNT; index++) begin
      spec_kept[index] = csr_write(spec_r[index], i_csr_wr_spec, VA_IDX_W'(index));
      comm_nxt[index]  = csr_write(comm_r[index], i_csr_wr, VA_IDX_W'(index));
      for (int s = 1; s >= 0; s--) begin
        if (update_r[s][2].valid && update_r[s][2].va == VA_IDX_W'(index)) begin
          comm_nxt[index].addr = update_r[s][2].addr;
        end
      end
      if (i_kill) begin
        spec_kept[index] = comm_r[index];
        comm_nxt[index]  = comm_r[index];
      end

      spec_nxt[index] = spec_kept[index];
      for (int s = 1; s >= 0; s--) begin
        if (!i_kill && update_age1[s].valid && update_age1[s].va == VA_IDX_W'(index)) begin
          spec_nxt[index].addr = update_age1[s].addr;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int index = 0; index < VA_COUNT; index++) begin
      if (!i_rst_n) begin
        spec_r[index] <= '0;
        comm_r[index] <= '0;
      end else begin
        spec_r[index] <= spec_nxt[index];
        comm_r[index] <= comm_nxt[index];
      end
    end
  end

  // Post-modify table, loaded with the value that each register takes
  always_ff @(posedge i_clk) begin
    for (int index = 0; index < VA_COUNT; index++) begin
      for (int size = 0; size < SIZES; size++) begin
        if (!i_rst_n) post_r[index][size] <= post_modify('0, 2'(size));
        else post_r[index][size] <= post_modify(spec_nxt[index], 2'(size));
      end
    end
  end

  // ===========================================================================
  // Half bits, CSR read and trace
  // ===========================================================================

  // A packet issuing now reads the registers in the next cycle
  for (genvar index = 0; index < VA_COUNT; index++) begin : g_half
    assign o_va_half[index] = spec_nxt[index].addr[VMEM_HALF_BIT];
  end

  // Reads see the updates of the issuing packet, taken from the update words
  // rather than from spec_nxt to keep the path short
  always_comb begin
    va_reg_t value;
    value = spec_kept[i_csr_rd_addr[2:0]];
    for (int s = 1; s >= 0; s--) begin
      if (!i_kill && update_age1[s].valid && update_age1[s].va == i_csr_rd_addr[2:0]) begin
        value.addr = update_age1[s].addr;
      end
    end
    o_csr_rd_data = '0;
    if (i_csr_rd_addr[CSR_ADDR_W-1:6] == CSR_VA_ADDR[CSR_ADDR_W-1:6]) begin
      case (int'(i_csr_rd_addr[5:3]))
        FIELD_ADDR: o_csr_rd_data = 32'(value.addr);
        FIELD_STEP: o_csr_rd_data = 32'(value.step);
        FIELD_BASE: o_csr_rd_data = 32'(value.base);
        FIELD_LEN:  o_csr_rd_data = 32'(value.len);
        FIELD_MODE: o_csr_rd_data = 32'(value.mode);
        default:    o_csr_rd_data = '0;
      endcase
    end
  end

  always_comb begin
    o_trace_csr1.valid = update_r[0][2].valid && !i_kill;
    o_trace_csr1.addr  = CSR_VA_ADDR + csr_addr_t'(update_r[0][2].va);
    o_trace_csr1.data  = 32'(update_r[0][2].addr);
    o_trace_csr2.valid = update_r[1][2].valid && !i_kill;
    o_trace_csr2.addr  = CSR_VA_ADDR + csr_addr_t'(update_r[1][2].va);
    o_trace_csr2.data  = 32'(update_r[1][2].addr);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The half bit of an address register changes only by a CSR write or a kill
  for (genvar index = 0; index < VA_COUNT; index++) begin : g_check
    logic spec_written;
    logic half_kept;

    assign spec_written = i_csr_wr_spec.valid &&
        i_csr_wr_spec.addr == CSR_VA_ADDR + csr_addr_t'(index);
    assign half_kept = spec_nxt[index].addr[VMEM_HALF_BIT] == spec_r[index].addr[VMEM_HALF_BIT];

    a_half_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_kill || spec_written || half_kept);
  end

`ifndef FORMAL
  for (genvar index = 0; index < VA_COUNT; index++) begin : g_post_check
    for (genvar size = 0; size < SIZES; size++) begin : g_size
      a_post_table :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) post_r[index][size] == post_modify(
          spec_r[index], 2'(size)
      ));
    end
  end

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_vec.valid, i_kill, i_csr_wr_spec.valid, i_csr_wr.valid}
  ));
`endif

endmodule
