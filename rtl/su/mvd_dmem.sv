// -----------------------------------------------------------------------------
// mvd_dmem.sv
// Data memory, delayed-store buffers and port arbitration
// -----------------------------------------------------------------------------

// Each half has one RAM port. A core load takes it at age 2, the store buffer
// of the half takes any other slot, and the external ports take what is left.
// External accesses wait until the store buffer of their half is empty, so
// they always find the committed stores in the RAM.
//
// The DMA reads and writes through ports of its own, so a DMA read and a DMA
// write in different halves are served in one cycle. Where they meet on one
// half they take turns. An AXI request that lost a free cycle to the DMA holds
// back the DMA ports it would meet in the next free cycle of its half, in
// which it is granted.
module mvd_dmem
  import mvd_pkg::*;
#(
    parameter int SB_DEPTH = 3
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_kill,

    // Core load, age 2
    input logic                       i_ld_valid,
    input logic     [DMEM_ADDR_W-1:0] i_ld_addr,
    input ls_size_e                   i_ld_size,
    input logic     [ SREG_IDX_W-1:0] i_ld_idx,

    // Load result at age 3, and its commit at age 4
    output logic                  o_ld3_valid,
    output logic [SREG_IDX_W-1:0] o_ld3_idx,
    output logic [    WORD_W-1:0] o_ld3_data,
    output logic                  o_ld4_valid,
    output logic [SREG_IDX_W-1:0] o_ld4_idx,
    output logic [    WORD_W-1:0] o_ld4_data,

    // Store commit, age 4
    input logic                       i_st_valid,
    input logic     [DMEM_ADDR_W-1:0] i_st_addr,
    input ls_size_e                   i_st_size,
    input logic     [     WORD_W-1:0] i_st_data,

    // External ports. DMA element 0 only reads and element 1 only writes,
    // so the data fields of the read request are not used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  dmem_req_t                   i_dma_req   [2],
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [            1:0] o_dma_grant,
    input  dmem_req_t                   i_axi_req,
    output logic                        o_axi_grant,
    output logic                        o_rvalid_dma,
    output logic                        o_rvalid_axi,
    output logic      [DMEM_LINE_W-1:0] o_rdata
);

  localparam int HALVES = 2;
  localparam int DMA_READ = 0;
  localparam int DMA_WRITE = 1;
  localparam int HALF_BIT = DMEM_ADDR_W - 1;
  localparam int LINES = 2 ** (DMEM_LINE_IDX_W - 1);
  localparam int LINE_W = DMEM_LINE_IDX_W - 1;
  localparam int WORD_IDX_W = HALF_BIT - 2;
  localparam int WORD_B = WORD_W / 8;
  localparam int WORDS_PER_LINE = DMEM_LINE_B / WORD_B;
  localparam int COUNT_W = $clog2(SB_DEPTH + 1);

  typedef struct packed {
    logic [WORD_IDX_W-1:0] word;
    logic [WORD_B-1:0]     be;
    logic [WORD_W-1:0]     data;
  } sb_entry_t;

  // Store buffers
  sb_entry_t                   sb_r         [HALVES] [SB_DEPTH];
  logic      [    COUNT_W-1:0] sb_count_r   [HALVES];
  logic                        sb_push      [HALVES];
  logic                        sb_pop       [HALVES];
  sb_entry_t                   st_entry;

  // Port arbitration
  logic      [     HALVES-1:0] core_use;
  logic      [     HALVES-1:0] drain_use;
  logic      [     HALVES-1:0] ext_free;
  logic      [     HALVES-1:0] dma_rd_want;
  logic      [     HALVES-1:0] dma_wr_want;
  logic      [     HALVES-1:0] dma_want;
  logic      [     HALVES-1:0] dma_read;
  logic      [     HALVES-1:0] dma_use;
  logic      [     HALVES-1:0] axi_use;
  logic      [     LINE_W-1:0] dma_line     [HALVES];
  logic                        dma_rd_half;
  logic                        dma_wr_half;
  logic                        axi_half;
  logic                        turn_write_r;
  logic                        dma_contest;
  logic                        axi_hold;
  logic                        dma_rd_held;
  logic                        dma_wr_held;

  // RAM ports
  logic                        ram_en       [HALVES];
  logic                        ram_we       [HALVES];
  logic      [DMEM_LINE_B-1:0] ram_be       [HALVES];
  logic      [     LINE_W-1:0] ram_addr     [HALVES];
  logic      [DMEM_LINE_W-1:0] ram_wdata    [HALVES];
  logic      [DMEM_LINE_W-1:0] ram_rdata    [HALVES];

  // Load merge, ages 2 and 3
  logic      [     WORD_B-1:0] merge_mask;
  logic      [     WORD_W-1:0] merge_data;
  logic                        ld3_valid_r;
  logic      [DMEM_ADDR_W-1:0] ld3_addr_r;
  ls_size_e                    ld3_size_r;
  logic      [ SREG_IDX_W-1:0] ld3_idx_r;
  logic      [     WORD_B-1:0] ld3_mask_r;
  logic      [     WORD_W-1:0] ld3_data_r;
  logic      [     WORD_W-1:0] ld3_word;
  // Only the byte and halfword forms take the shifted word
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [     WORD_W-1:0] ld3_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        ld4_valid_r;
  logic      [ SREG_IDX_W-1:0] ld4_idx_r;
  logic      [     WORD_W-1:0] ld4_data_r;

  // External read return
  logic                        xr1_valid_r;
  logic                        xr1_dma_r;
  logic                        xr1_half_r;
  logic                        xr2_valid_r;
  logic                        xr2_dma_r;
  logic      [DMEM_LINE_W-1:0] xr2_data_r;
  logic                        xr3_valid_r;
  logic                        xr3_dma_r;
  logic      [DMEM_LINE_W-1:0] xr3_data_r;

  // ---------------------------------------------------------------------------
  // Arbitration
  // ---------------------------------------------------------------------------

  assign dma_rd_half = i_dma_req[DMA_READ].line[DMEM_LINE_IDX_W-1];
  assign dma_wr_half = i_dma_req[DMA_WRITE].line[DMEM_LINE_IDX_W-1];
  assign axi_half    = i_axi_req.line[DMEM_LINE_IDX_W-1];
  assign dma_contest = (dma_rd_want & dma_wr_want) != '0;

  mvd_mem_share u_share (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_sub_valid(i_axi_req.valid),
      .i_sub_free (ext_free[axi_half]),
      .i_sub_grant(o_axi_grant),
      .o_sub_hold (axi_hold)
  );

  // A held-back DMA port counts as not requesting, also for the turn
  assign dma_rd_held = axi_hold && (!i_axi_req.write || axi_half == dma_rd_half);
  assign dma_wr_held = axi_hold && axi_half == dma_wr_half;

  // Port use of the core and the store buffers
  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      core_use[h]  = i_ld_valid && (i_ld_addr[HALF_BIT] == 1'(h));
      drain_use[h] = !core_use[h] && (sb_count_r[h] != '0);
      ext_free[h]  = i_rst_n && !core_use[h] && (sb_count_r[h] == '0);
    end
  end

  // The DMA choice of a half depends on the requests, the turn and the free
  // term of the waiting AXI request's half
  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      dma_rd_want[h] = i_dma_req[DMA_READ].valid && !dma_rd_held && (dma_rd_half == 1'(h));
      dma_wr_want[h] = i_dma_req[DMA_WRITE].valid && !dma_wr_held && (dma_wr_half == 1'(h));
      dma_want[h] = dma_rd_want[h] || dma_wr_want[h];
      dma_read[h] = dma_rd_want[h] && !(dma_wr_want[h] && turn_write_r);
      dma_use[h] = ext_free[h] && dma_want[h];
      dma_line[h]    = dma_read[h] ? i_dma_req[DMA_READ].line[LINE_W-1:0] :
          i_dma_req[DMA_WRITE].line[LINE_W-1:0];
    end

    o_dma_grant[DMA_READ]  = (dma_use & dma_read) != '0;
    o_dma_grant[DMA_WRITE] = (dma_use & ~dma_read) != '0;

    // Only one read returns per cycle on the shared data bus
    for (int h = 0; h < HALVES; h++) begin
      axi_use[h] = ext_free[h] && !dma_want[h] && i_axi_req.valid && (axi_half == 1'(h)) &&
          !(o_dma_grant[DMA_READ] && !i_axi_req.write);
    end
    o_axi_grant = axi_use != '0;
  end

  // The turn passes when the reader and the writer met on one half and one of
  // them was served
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) turn_write_r <= 1'b0;
    else if (dma_contest && o_dma_grant != '0) turn_write_r <= o_dma_grant[DMA_READ];
  end

  // ---------------------------------------------------------------------------
  // Store buffers
  // ---------------------------------------------------------------------------

  always_comb begin
    logic [WORD_B-1:0] size_be;
    case (i_st_size)
      SIZE_B, SIZE_BU: size_be = 4'b0001;
      SIZE_H, SIZE_HU: size_be = 4'b0011;
      default:         size_be = 4'b1111;
    endcase
    st_entry.word = i_st_addr[HALF_BIT-1:2];
    st_entry.be   = size_be << i_st_addr[1:0];
    st_entry.data = i_st_data << (8 * i_st_addr[1:0]);
  end

  for (genvar h = 0; h < HALVES; h++) begin : g_sb
    assign sb_push[h] = i_st_valid && !i_kill && (i_st_addr[HALF_BIT] == 1'(h));
    assign sb_pop[h]  = drain_use[h];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        sb_count_r[h] <= '0;
      end else begin
        sb_count_r[h] <= sb_count_r[h] + COUNT_W'(sb_push[h]) - COUNT_W'(sb_pop[h]);
      end
    end

    // Entries shift towards slot 0 on a drain, so slot 0 is always the oldest
    always_ff @(posedge i_clk) begin
      for (int slot = 0; slot < SB_DEPTH; slot++) begin
        if (sb_push[h] && (32'(sb_count_r[h]) - 32'(sb_pop[h]) == slot)) begin
          sb_r[h][slot] <= st_entry;
        end else if (sb_pop[h] && (slot < SB_DEPTH - 1)) begin
          sb_r[h][slot] <= sb_r[h][slot+1];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RAM ports
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      sb_entry_t head;
      head         = sb_r[h][0];
      ram_en[h]    = 1'b0;
      ram_we[h]    = 1'b0;
      ram_be[h]    = '0;
      ram_addr[h]  = '0;
      ram_wdata[h] = '0;

      if (core_use[h]) begin
        ram_en[h]   = 1'b1;
        ram_addr[h] = i_ld_addr[HALF_BIT-1:5];
      end else if (drain_use[h]) begin
        ram_en[h]    = 1'b1;
        ram_we[h]    = 1'b1;
        ram_addr[h]  = head.word[WORD_IDX_W-1:3];
        ram_wdata[h] = {WORDS_PER_LINE{head.data}};
        for (int col = 0; col < DMEM_LINE_B; col++) begin
          ram_be[h][col] = ((col / WORD_B) == 32'(head.word[2:0])) && head.be[col%WORD_B];
        end
      end else if (dma_use[h]) begin
        ram_en[h]    = 1'b1;
        ram_we[h]    = !dma_read[h];
        ram_be[h]    = i_dma_req[DMA_WRITE].wbe;
        ram_addr[h]  = dma_line[h];
        ram_wdata[h] = i_dma_req[DMA_WRITE].wdata;
      end else if (axi_use[h]) begin
        ram_en[h]    = 1'b1;
        ram_we[h]    = i_axi_req.write;
        ram_be[h]    = i_axi_req.wbe;
        ram_addr[h]  = i_axi_req.line[LINE_W-1:0];
        ram_wdata[h] = i_axi_req.wdata;
      end
    end
  end

  // Each half is one RAM of whole lines with byte writes, tiled from the
  // register file macros because the single-port macros have no write mask
  for (genvar h = 0; h < HALVES; h++) begin : g_half
    mvd_ram_sp_be #(
        .DEPTH(LINES),
        .WIDTH(DMEM_LINE_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (ram_en[h]),
        .i_we   (ram_we[h]),
        .i_be   (ram_be[h]),
        .i_addr (ram_addr[h]),
        .i_wdata(ram_wdata[h]),
        .o_rdata(ram_rdata[h])
    );
  end

  // ---------------------------------------------------------------------------
  // Core load
  // ---------------------------------------------------------------------------

  // Buffered bytes are taken at age 2, when the RAM is read, because an entry
  // may drain into the RAM in the following cycle.
  always_comb begin
    logic ld_half;
    ld_half    = i_ld_addr[HALF_BIT];
    merge_mask = '0;
    merge_data = '0;
    for (int slot = 0; slot < SB_DEPTH; slot++) begin
      sb_entry_t entry;
      entry = sb_r[ld_half][slot];
      if ((32'(sb_count_r[ld_half]) > slot) && (entry.word == i_ld_addr[HALF_BIT-1:2])) begin
        for (int byte_index = 0; byte_index < WORD_B; byte_index++) begin
          if (entry.be[byte_index]) begin
            merge_mask[byte_index]      = 1'b1;
            merge_data[8*byte_index+:8] = entry.data[8*byte_index+:8];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ld3_valid_r <= 1'b0;
      ld4_valid_r <= 1'b0;
    end else begin
      ld3_valid_r <= i_ld_valid && !i_kill;
      ld4_valid_r <= ld3_valid_r && !i_kill;
    end
  end

  always_ff @(posedge i_clk) begin
    ld3_addr_r <= i_ld_addr;
    ld3_size_r <= i_ld_size;
    ld3_idx_r  <= i_ld_idx;
    ld3_mask_r <= merge_mask;
    ld3_data_r <= merge_data;
    ld4_idx_r  <= ld3_idx_r;
    ld4_data_r <= o_ld3_data;
  end

  always_comb begin
    logic [DMEM_LINE_W-1:0] line;
    line     = ram_rdata[ld3_addr_r[HALF_BIT]];
    ld3_word = line[WORD_W*ld3_addr_r[4:2]+:WORD_W];
    for (int byte_index = 0; byte_index < WORD_B; byte_index++) begin
      if (ld3_mask_r[byte_index]) ld3_word[8*byte_index+:8] = ld3_data_r[8*byte_index+:8];
    end
    ld3_shifted = ld3_word >> (8 * ld3_addr_r[1:0]);

    case (ld3_size_r)
      SIZE_B:  o_ld3_data = {{(WORD_W - 8) {ld3_shifted[7]}}, ld3_shifted[7:0]};
      SIZE_BU: o_ld3_data = {{(WORD_W - 8) {1'b0}}, ld3_shifted[7:0]};
      SIZE_H:  o_ld3_data = {{(WORD_W - 16) {ld3_shifted[15]}}, ld3_shifted[15:0]};
      SIZE_HU: o_ld3_data = {{(WORD_W - 16) {1'b0}}, ld3_shifted[15:0]};
      default: o_ld3_data = ld3_word;
    endcase
  end

  assign o_ld3_valid = ld3_valid_r;
  assign o_ld3_idx   = ld3_idx_r;
  assign o_ld4_valid = ld4_valid_r && !i_kill;
  assign o_ld4_idx   = ld4_idx_r;
  assign o_ld4_data  = ld4_data_r;

  // ---------------------------------------------------------------------------
  // External read return
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xr1_valid_r <= 1'b0;
      xr2_valid_r <= 1'b0;
      xr3_valid_r <= 1'b0;
    end else begin
      xr1_valid_r <= o_dma_grant[DMA_READ] || (o_axi_grant && !i_axi_req.write);
      xr2_valid_r <= xr1_valid_r;
      xr3_valid_r <= xr2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    xr1_dma_r  <= o_dma_grant[DMA_READ];
    xr1_half_r <= o_dma_grant[DMA_READ] ? dma_rd_half : axi_half;
    xr2_dma_r  <= xr1_dma_r;
    xr2_data_r <= ram_rdata[xr1_half_r];
    xr3_dma_r  <= xr2_dma_r;
    xr3_data_r <= xr2_data_r;
  end

  assign o_rvalid_dma = xr3_valid_r && xr3_dma_r;
  assign o_rvalid_axi = xr3_valid_r && !xr3_dma_r;
  assign o_rdata      = xr3_data_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_commit_known :
  assert property (!$isunknown({i_ld_valid, i_st_valid, o_ld4_valid}));

  a_request_known :
  assert property (!$isunknown(
      {i_dma_req[DMA_READ].valid, i_dma_req[DMA_WRITE].valid, i_axi_req.valid}
  ));

  a_dma_read_port_reads :
  assert property (i_dma_req[DMA_READ].valid |-> !i_dma_req[DMA_READ].write);

  a_dma_write_port_writes :
  assert property (i_dma_req[DMA_WRITE].valid |-> i_dma_req[DMA_WRITE].write);

  a_dma_read_grant_needs_request :
  assert property (o_dma_grant[DMA_READ] |-> i_dma_req[DMA_READ].valid);

  a_dma_write_grant_needs_request :
  assert property (o_dma_grant[DMA_WRITE] |-> i_dma_req[DMA_WRITE].valid);

  a_axi_grant_needs_request :
  assert property (o_axi_grant |-> i_axi_req.valid);

  a_one_read_return :
  assert property (!(o_dma_grant[DMA_READ] && o_axi_grant && !i_axi_req.write));

  a_axi_after_dma :
  assert property (o_axi_grant |-> !dma_want[axi_half]);

  a_dma_both_served :
  assert property (dma_rd_want != '0 && dma_wr_want != '0 && !dma_contest && ext_free == '1 |->
                   o_dma_grant == 2'b11);

  a_dma_held_back :
  assert property (axi_hold |-> o_axi_grant && !(o_dma_grant[DMA_READ] && !i_axi_req.write));

  a_dma_turn_kept :
  assert property (dma_contest && ext_free[dma_rd_half] |->
                   o_dma_grant == (turn_write_r ? 2'b10 : 2'b01));

  a_dma_turn_passes :
  assert property (dma_contest && o_dma_grant != '0 |=> turn_write_r != $past(turn_write_r));

  a_turn_held :
  assert property (!(dma_contest && o_dma_grant != '0) |=> $stable(turn_write_r));

  a_nothing_granted_in_reset :
  assert property (@(posedge i_clk) disable iff (1'b0) !i_rst_n |-> o_dma_grant == '0 &&
                   !o_axi_grant);

  for (genvar h = 0; h < HALVES; h++) begin : g_half_checks
    a_sb_no_overflow :
    assert property (sb_push[h] && !sb_pop[h] |-> sb_count_r[h] < COUNT_W'(SB_DEPTH));

    // A count register that cannot exceed the depth needs no range check
    if (SB_DEPTH < 2 ** COUNT_W - 1) begin : g_count_range
      a_sb_count_range :
      assert property (sb_count_r[h] <= COUNT_W'(SB_DEPTH));
    end

    a_port_single_user :
    assert property ($onehot0({core_use[h], drain_use[h], dma_use[h], axi_use[h]}));

    a_ext_after_drain :
    assert property (dma_use[h] || axi_use[h] |-> sb_count_r[h] == '0);
  end

endmodule
