// -----------------------------------------------------------------------------
// mvd_vmem_half.sv
// One vector memory half with its store buffer
// -----------------------------------------------------------------------------

module mvd_vmem_half #(
    parameter  int LANES    = 16,
    parameter  int LINES    = 2048,
    parameter  int SB_DEPTH = 4,
    localparam int COLUMNS  = LANES * 4,
    localparam int OFFSET_W = $clog2(COLUMNS),
    localparam int LINE_W   = $clog2(LINES)
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // Core access at age 2
    input  logic                 i_core_valid,
    input  logic                 i_core_load,
    input  logic [   LINE_W-1:0] i_core_line,
    input  logic [ OFFSET_W-1:0] i_core_offset,
    input  logic [  COLUMNS-1:0] i_core_window,
    // Committed store at age 4
    input  logic                 i_push_valid,
    input  logic [   LINE_W-1:0] i_push_line,
    input  logic [ OFFSET_W-1:0] i_push_offset,
    input  logic [  COLUMNS-1:0] i_push_wbe,
    input  logic [COLUMNS*8-1:0] i_push_data,
    // External access, granted only while o_ext_free
    output logic                 o_ext_free,
    input  logic                 i_ext_valid,
    input  logic                 i_ext_write,
    input  logic [   LINE_W-1:0] i_ext_line,
    input  logic [  COLUMNS-1:0] i_ext_wbe,
    input  logic [COLUMNS*8-1:0] i_ext_wdata,
    input  logic [  COLUMNS-1:0] i_parity_inject,
    // Read result, one cycle after the access
    output logic [COLUMNS*8-1:0] o_rdata,
    output logic [  COLUMNS-1:0] o_rerror,
    // Parity fault of a core load, checked bytes only
    output logic                 o_fault
);

  localparam int BANKS = 2;
  localparam int BANK_DEPTH = (LINES > 2) ? LINES / 2 : 1;
  localparam int BANK_W = (LINE_W > 1) ? LINE_W - 1 : 1;
  localparam int WORD_W = COLUMNS * 9;

  // ===========================================================================
  // Store buffer
  // ===========================================================================

  logic                 sb_empty;
  logic                 sb_pop;
  logic [   LINE_W-1:0] head_line;
  logic [ OFFSET_W-1:0] head_offset;
  logic [  COLUMNS-1:0] head_wbe;
  logic [COLUMNS*8-1:0] head_data;
  logic [  COLUMNS-1:0] look_hit;
  logic [COLUMNS*8-1:0] look_data;
  logic                 core_load;
  logic                 load_r;

  // The buffer drains in the slot of a core store or in an idle slot
  assign core_load  = i_core_valid && i_core_load;
  assign sb_pop     = !sb_empty && !core_load;
  assign o_ext_free = sb_empty && !i_core_valid;

  mvd_vmem_stbuf #(
      .COLUMNS(COLUMNS),
      .LINE_W (LINE_W),
      .DEPTH  (SB_DEPTH)
  ) u_stbuf (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (i_push_valid),
      .i_push_line  (i_push_line),
      .i_push_offset(i_push_offset),
      .i_push_wbe   (i_push_wbe),
      .i_push_data  (i_push_data),
      .i_pop        (sb_pop),
      .o_empty      (sb_empty),
      .o_head_line  (head_line),
      .o_head_offset(head_offset),
      .o_head_wbe   (head_wbe),
      .o_head_data  (head_data),
      .i_look_line  (i_core_line),
      .i_look_offset(i_core_offset),
      .o_look_hit   (look_hit),
      .o_look_data  (look_data)
  );

  // ===========================================================================
  // Access select
  // ===========================================================================

  // Even lines are held in bank 0 and odd lines in bank 1. The columns of an
  // access at line L lie in lines L and L + 1, one in each bank, so every
  // bank sees a single address. Bank 1 takes line L or L + 1 at L div 2, and
  // bank 0 takes its even line at (L + L[0]) div 2.
  logic                 ext_write;
  logic                 ext_read;
  logic [   LINE_W-1:0] line;
  logic [   LINE_W-1:0] line_next;
  logic [ OFFSET_W-1:0] offset;
  logic [  COLUMNS-1:0] local_en;
  logic [  COLUMNS-1:0] column_en;
  logic [  COLUMNS-1:0] column_odd;
  logic [    BANKS-1:0] bank_en;
  logic [   BANK_W-1:0] bank_addr  [BANKS];
  logic                 write;
  logic [COLUMNS*8-1:0] wdata;
  logic [  COLUMNS-1:0] wparity;
  logic [   WORD_W-1:0] bank_wdata;

  assign ext_write = i_ext_valid && i_ext_write;
  assign ext_read  = i_ext_valid && !i_ext_write;

  // The external request is the default, because its valid comes late
  always_comb begin
    if (core_load) begin
      line   = i_core_line;
      offset = i_core_offset;
    end else if (!sb_empty) begin
      line   = head_line;
      offset = head_offset;
    end else begin
      line   = i_ext_line;
      offset = '0;
    end
  end

  assign local_en     = core_load ? i_core_window : ({COLUMNS{sb_pop}} & head_wbe);
  assign column_en    = local_en | {COLUMNS{ext_read}} | ({COLUMNS{ext_write}} & i_ext_wbe);
  assign write        = sb_pop || ext_write;
  assign line_next    = line + LINE_W'(1);
  assign bank_addr[0] = BANK_W'((line[0] ? line_next : line) >> 1);
  assign bank_addr[1] = BANK_W'(line >> 1);

  // Columns below the offset take the next line, wrapping inside the half
  for (genvar c = 0; c < COLUMNS; c++) begin : g_column_bank
    assign column_odd[c] = line[0] ^ (c < int'(offset));
  end

  // An external access moves one line of one bank. Its valid comes late, so
  // it enters the bank enables after the wide OR of the local access.
  assign bank_en[0] = |(local_en & ~column_odd) || (i_ext_valid && !i_ext_line[0]);
  assign bank_en[1] = |(local_en & column_odd) || (i_ext_valid && i_ext_line[0]);

  // ===========================================================================
  // Banks
  // ===========================================================================

  // A bank word holds the data bytes of every column, then their parity bits
  logic [WORD_W-1:0] bank_rdata[BANKS];

  assign wdata = sb_pop ? head_data : i_ext_wdata;

  mvd_parity #(
      .BYTES(COLUMNS)
  ) u_wparity (
      .i_data  (wdata),
      .o_parity(wparity)
  );

  assign bank_wdata = {wparity ^ i_parity_inject, wdata};

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [COLUMNS-1:0] write_columns;
    logic [ WORD_W-1:0] wmask;

    assign write_columns = column_en & (b == 0 ? ~column_odd : column_odd);

    always_comb begin
      wmask = '0;
      for (int c = 0; c < COLUMNS; c++) begin
        wmask[c*8+:8]      = {8{write_columns[c]}};
        wmask[COLUMNS*8+c] = write_columns[c];
      end
    end

    mvd_ram_sp_mask #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WORD_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_en[b]),
        .i_we   (write),
        .i_addr (bank_addr[b]),
        .i_wmask(wmask),
        .i_wdata(bank_wdata),
        .o_rdata(bank_rdata[b])
    );
  end

  // ===========================================================================
  // Read result
  // ===========================================================================

  // The core check mask and the buffer hits come from flops, so the parity
  // fault of a load passes the byte parity and one OR tree after the macros.
  logic [COLUMNS-1:0] odd_r;
  logic [COLUMNS-1:0] core_check_r;
  logic               ext_check_r;
  logic [COLUMNS-1:0] fault;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_r       <= 1'b0;
      core_check_r <= '0;
      ext_check_r  <= 1'b0;
    end else begin
      load_r       <= core_load;
      core_check_r <= {COLUMNS{core_load}} & i_core_window;
      ext_check_r  <= ext_read;
    end
  end

  // Bank select of each column, loaded on every read
  always_ff @(posedge i_clk) begin
    if (core_load || ext_read) odd_r <= column_odd;
  end

  for (genvar c = 0; c < COLUMNS; c++) begin : g_result
    logic [8:0] column_rdata;
    logic       merged;
    logic       parity_error;

    assign column_rdata = odd_r[c] ?
        {bank_rdata[1][COLUMNS*8+c], bank_rdata[1][c*8+:8]} :
        {bank_rdata[0][COLUMNS*8+c], bank_rdata[0][c*8+:8]};
    assign parity_error = ^column_rdata;
    assign merged = load_r && look_hit[c];
    assign o_rdata[c*8+:8] = merged ? look_data[c*8+:8] : column_rdata[7:0];
    assign fault[c] = core_check_r[c] && !look_hit[c] && parity_error;
    assign o_rerror[c] = fault[c] || (ext_check_r && parity_error);
  end

  assign o_fault = |fault;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_ext_only_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_ext_valid && !o_ext_free));

  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(sb_pop && i_ext_valid));

`ifndef FORMAL
  a_core_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_core_valid, i_push_valid, i_ext_valid}
  ));
`endif

endmodule
