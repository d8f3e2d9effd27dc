// -----------------------------------------------------------------------------
// mvd_vmem_formal.sv
// Unaligned access harness with a byte-array reference
// -----------------------------------------------------------------------------

// The free inputs are shaped into legal operations, so the harness needs no
// assumption beyond reset and runs unchanged under random stimulus. Address
// registers are set only by CSR writes, and post-modify stays off because the
// unit testbench covers the address modes.
module mvd_vmem_formal
  import mvd_pkg::*;
#(
    parameter  int LANES   = 4,
    parameter  int LINES   = 4,
    localparam int COLUMNS = LANES * 4,
    localparam int VLEN_W  = LANES * 32
) (
    input logic                                     i_clk,
    input logic                                     i_rst_n,
    input logic [                              1:0] i_op       [2],
    input logic                                     i_va       [2],
    input logic [                              9:0] i_imm      [2],
    input logic [                              1:0] i_size     [2],
    input logic [                      COLUMNS-1:0] i_pred     [2],
    input logic [                       VLEN_W-1:0] i_data     [2],
    input logic                                     i_kill,
    input logic                                     i_csr_valid,
    input logic                                     i_csr_va,
    input logic [                  VMEM_ADDR_W-1:0] i_csr_data,
    input logic [$clog2(2 * LANES * 4 * LINES)-1:0] i_track
);

  localparam int HALF_BYTES = COLUMNS * LINES;
  localparam int LOW_W = $clog2(HALF_BYTES);
  localparam int INDEX_W = LOW_W + 1;
  localparam int AGES = 6;

  // ===========================================================================
  // Reference address registers
  // ===========================================================================

  logic [VMEM_ADDR_W-1:0] spec_r     [2];
  logic [VMEM_ADDR_W-1:0] comm_r     [2];
  logic                   csr_valid_r[3];
  logic                   csr_va_r   [3];
  logic [VMEM_ADDR_W-1:0] csr_data_r [3];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spec_r[0] <= '0;
      spec_r[1] <= '0;
      comm_r[0] <= '0;
      comm_r[1] <= '0;
      for (int age = 0; age < 3; age++) csr_valid_r[age] <= 1'b0;
    end else begin
      csr_valid_r[0] <= i_csr_valid && !i_kill;
      csr_valid_r[1] <= csr_valid_r[0] && !i_kill;
      csr_valid_r[2] <= csr_valid_r[1] && !i_kill;
      if (i_kill) begin
        spec_r[0] <= comm_r[0];
        spec_r[1] <= comm_r[1];
      end else begin
        if (i_csr_valid) spec_r[i_csr_va] <= i_csr_data;
        if (csr_valid_r[2]) comm_r[csr_va_r[2]] <= csr_data_r[2];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    csr_va_r[0]   <= i_csr_va;
    csr_data_r[0] <= i_csr_data;
    for (int age = 1; age < 3; age++) begin
      csr_va_r[age]   <= csr_va_r[age-1];
      csr_data_r[age] <= csr_data_r[age-1];
    end
  end

  // ===========================================================================
  // Operations of age 1
  // ===========================================================================

  logic       [VMEM_ADDR_W-1:0] ea   [2];
  logic                         live [2];
  logic                         load [2];
  logic       [    COLUMNS-1:0] sized[2];
  logic       [           31:0] word [2];
  vec_issue_t                   vec;

  for (genvar s = 0; s < 2; s++) begin : g_slot
    logic [VMEM_ADDR_W-1:0] base;

    assign base    = spec_r[i_va[s]];
    assign ea[s]   = {base[VMEM_HALF_BIT], base[VMEM_HALF_BIT-1:0] + 17'($signed(i_imm[s]))};
    assign load[s] = i_op[s] == 2'd1;

    // VL1 gives way when both slots would use one half
    if (s == 0) begin : g_first
      assign live[s] = i_op[s] inside {2'd1, 2'd2};
    end else begin : g_second
      assign live[s] = i_op[s] inside {2'd1, 2'd2} &&
          !(live[0] && ea[0][VMEM_HALF_BIT] == ea[1][VMEM_HALF_BIT]);
    end

    assign word[s] = live[s] ?
        {load[s] ? 6'(VL_LD) : 6'(VL_ST), 3'd0, 5'd3, 2'b00, i_va[s], 1'b0, i_size[s], 2'd0, i_imm[s]} :
        32'd0;

    for (genvar k = 0; k < COLUMNS; k++) begin : g_size
      localparam int BYTES_4 = 4;
      assign sized[s][k] = (i_size[s] == 2'd3) ? (k < BYTES_4) : 1'b1;
    end
  end

  always_comb begin
    vec       = '0;
    vec.valid = 1'b1;
    vec.vl0   = word[0];
    vec.vl1   = word[1];
  end

  // ===========================================================================
  // Reference pipeline
  // ===========================================================================

  typedef struct packed {
    logic                   valid;
    logic                   load;
    logic [VMEM_ADDR_W-1:0] ea;
    logic [COLUMNS-1:0]     mask;
    logic [VLEN_W-1:0]      data;
  } ref_op_t;

  // One byte address, chosen freely while in reset, stands for all of them
  logic    [INDEX_W-1:0] track_r;
  logic    [        7:0] shadow_r;
  logic                  known_r;

  ref_op_t               pipe_r   [2][2:AGES];
  logic    [COLUMNS-1:0] hit_r    [2][3:AGES];
  logic    [        7:0] expect_r [2][3:AGES];

  function automatic logic [INDEX_W-1:0] byte_index(logic [VMEM_ADDR_W-1:0] addr,
                                                    logic [LOW_W-1:0] k);
    logic [LOW_W-1:0] place;
    place = addr[LOW_W-1:0] + k;
    return {addr[VMEM_HALF_BIT], place};
  endfunction

  function automatic logic [COLUMNS-1:0] track_hits(logic [VMEM_ADDR_W-1:0] addr,
                                                    logic [COLUMNS-1:0] mask);
    for (int k = 0; k < COLUMNS; k++)
    track_hits[k] = mask[k] && byte_index(addr, LOW_W'(k)) == track_r;
  endfunction

  // A store of age 3 or 4 is about to write the tracked byte
  logic pending;

  always_comb begin
    pending = 1'b0;
    for (int s = 0; s < 2; s++) begin
      for (int age = 3; age <= 4; age++) begin
        if (pipe_r[s][age].valid && !pipe_r[s][age].load && (|track_hits(
                pipe_r[s][age].ea, pipe_r[s][age].mask
            ))) begin
          pending = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) track_r <= i_track;
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < 2; s++) begin
      if (!i_rst_n) begin
        for (int age = 2; age <= AGES; age++) pipe_r[s][age].valid <= 1'b0;
      end else begin
        pipe_r[s][2].valid <= live[s] && !i_kill;
        for (int age = 3; age <= AGES; age++) begin
          pipe_r[s][age].valid <= pipe_r[s][age-1].valid && (age > 5 || !i_kill);
        end
      end
      pipe_r[s][2].load <= load[s];
      pipe_r[s][2].ea   <= ea[s];
      pipe_r[s][2].mask <= sized[s] & (load[s] ? '1 : i_pred[s]);
      pipe_r[s][2].data <= i_data[s];
      for (int age = 3; age <= AGES; age++) begin
        pipe_r[s][age].load <= pipe_r[s][age-1].load;
        pipe_r[s][age].ea   <= pipe_r[s][age-1].ea;
        pipe_r[s][age].mask <= pipe_r[s][age-1].mask;
        pipe_r[s][age].data <= pipe_r[s][age-1].data;
      end

      // Snapshot of a load at age 2
      hit_r[s][3]    <= (known_r && !pending) ? track_hits(pipe_r[s][2].ea, pipe_r[s][2].mask) : '0;
      expect_r[s][3] <= shadow_r;
      for (int age = 4; age <= AGES; age++) begin
        hit_r[s][age]    <= hit_r[s][age-1];
        expect_r[s][age] <= expect_r[s][age-1];
      end
    end
  end

  // Store commit at age 4
  logic [COLUMNS-1:0] commit_hits[2];

  always_comb begin
    for (int s = 0; s < 2; s++) commit_hits[s] = track_hits(pipe_r[s][4].ea, pipe_r[s][4].mask);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      known_r <= 1'b0;
    end else if (!i_kill) begin
      for (int s = 0; s < 2; s++) begin
        if (pipe_r[s][4].valid && !pipe_r[s][4].load) begin
          for (int k = 0; k < COLUMNS; k++) begin
            if (commit_hits[s][k]) begin
              shadow_r <= pipe_r[s][4].data[k*8+:8];
              known_r  <= 1'b1;
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Design
  // ===========================================================================

  // Outputs outside the property are left open
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       ld_valid    [2];
  logic                       ld_mmrf     [2];
  logic         [        4:0] ld_vd       [2];
  logic         [COLUMNS-1:0] ld_mask     [2];
  logic         [ VLEN_W-1:0] ld_data     [2];
  trap_report_t               trap;
  logic         [        7:0] va_half;
  dbg_access_t                dbg_access  [2];
  logic         [       31:0] csr_rd_data;
  csr_wr_t                    csr_wr_spec;
  csr_wr_t                    csr_wr;
  logic                       dma_grant;
  logic                       axi_grant;
  logic                       rvalid_dma;
  logic                       rvalid_axi;
  logic         [      511:0] rdata;
  logic         [       63:0] rerror;
  trace_vmem_t                trace_vmem  [2];
  trace_csr_t                 trace_csr1;
  trace_csr_t                 trace_csr2;
  logic         [ VLEN_W-1:0] st_data     [2];
  logic         [COLUMNS-1:0] st_mask     [2];
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    csr_wr_spec       = '0;
    csr_wr_spec.valid = i_csr_valid;
    csr_wr_spec.addr  = CSR_VA_ADDR + csr_addr_t'(i_csr_va);
    csr_wr_spec.data  = 32'(i_csr_data);
    csr_wr            = '0;
    csr_wr.valid      = csr_valid_r[2] && !i_kill;
    csr_wr.addr       = CSR_VA_ADDR + csr_addr_t'(csr_va_r[2]);
    csr_wr.data       = 32'(csr_data_r[2]);
    for (int s = 0; s < 2; s++) begin
      st_data[s] = pipe_r[s][2].data;
      st_mask[s] = pipe_r[s][2].mask;
    end
  end

  mvd_vmem #(
      .LANES(LANES),
      .LINES(LINES)
  ) dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_vec            (vec),
      .i_st_data        (st_data),
      .i_st_mask        (st_mask),
      .i_mmrf_st_data   (st_data),
      .o_ld_mmrf        (ld_mmrf),
      .o_ld_valid       (ld_valid),
      .o_ld_vd          (ld_vd),
      .o_ld_mask        (ld_mask),
      .o_ld_data        (ld_data),
      .i_kill           (i_kill),
      .o_trap           (trap),
      .o_va_half        (va_half),
      .o_dbg_access     (dbg_access),
      .i_csr_rd_addr    (CSR_VA_ADDR),
      .o_csr_rd_data    (csr_rd_data),
      .i_csr_wr_spec    (csr_wr_spec),
      .i_csr_wr         (csr_wr),
      .i_vmem_dma_req   ('0),
      .o_vmem_dma_grant (dma_grant),
      .i_vmem_axi_req   ('0),
      .o_vmem_axi_grant (axi_grant),
      .o_vmem_rvalid_dma(rvalid_dma),
      .o_vmem_rvalid_axi(rvalid_axi),
      .o_vmem_rdata     (rdata),
      .o_vmem_rerror    (rerror),
      .i_parity_inject  ('0),
      .o_trace_vmem     (trace_vmem),
      .o_trace_csr1     (trace_csr1),
      .o_trace_csr2     (trace_csr2)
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

  logic load_ok [2];
  logic store_ok[2];

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      load_ok[s] = ld_valid[s] == (pipe_r[s][AGES].valid && pipe_r[s][AGES].load);
      for (int k = 0; k < COLUMNS; k++) begin
        if (pipe_r[s][AGES].valid && pipe_r[s][AGES].load && hit_r[s][AGES][k] &&
            ld_data[s][k*8+:8] != expect_r[s][AGES]) begin
          load_ok[s] = 1'b0;
        end
      end
      store_ok[s] = trace_vmem[s].valid == (pipe_r[s][4].valid && !pipe_r[s][4].load && !i_kill);
      if (trace_vmem[s].valid && trace_vmem[s].addr != pipe_r[s][4].ea) store_ok[s] = 1'b0;
    end
  end

  // Store data reaches the design from the reference pipeline, so the bytes
  // the reference commits are the bytes the design was given.
  a_load_vl0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_ok[0]);

  a_load_vl1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_ok[1]);

  a_store_vl0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) store_ok[0]);

  a_store_vl1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) store_ok[1]);

endmodule
