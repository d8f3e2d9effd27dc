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
    output logic [  COLUMNS-1:0] o_rerror
);

  localparam int RAM_W = 9;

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
  logic [   LINE_W-1:0] load_line_r;
  logic [ OFFSET_W-1:0] load_offset_r;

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
      .i_look_line  (load_line_r),
      .i_look_offset(load_offset_r),
      .o_look_hit   (look_hit),
      .o_look_data  (look_data)
  );

  // ===========================================================================
  // Byte columns
  // ===========================================================================

  logic                 ext_write;
  logic                 ext_read;
  logic [COLUMNS*8-1:0] wdata;
  logic [  COLUMNS-1:0] wparity;
  logic [  COLUMNS-1:0] check_nxt;
  logic [  COLUMNS-1:0] check_r;
  logic [    RAM_W-1:0] ram_rdata [COLUMNS];

  assign ext_write = i_ext_valid && i_ext_write;
  assign ext_read  = i_ext_valid && !i_ext_write;
  assign wdata     = sb_pop ? head_data : i_ext_wdata;

  mvd_parity #(
      .BYTES(COLUMNS)
  ) u_wparity (
      .i_data  (wdata),
      .o_parity(wparity)
  );

  for (genvar c = 0; c < COLUMNS; c++) begin : g_column
    logic              enable;
    logic [LINE_W-1:0] line;
    logic [LINE_W-1:0] core_line;
    logic [LINE_W-1:0] head_column_line;

    // Columns below the offset take the next line, wrapping inside the half
    assign core_line        = (c >= int'(i_core_offset)) ? i_core_line : i_core_line + LINE_W'(1);
    assign head_column_line = (c >= int'(head_offset)) ? head_line : head_line + LINE_W'(1);

    always_comb begin
      if (core_load) line = core_line;
      else if (sb_pop) line = head_column_line;
      else line = i_ext_line;
    end

    assign enable = (core_load && i_core_window[c]) || (sb_pop && head_wbe[c]) ||
        ext_read || (ext_write && i_ext_wbe[c]);

    assign check_nxt[c] = (core_load && i_core_window[c]) || ext_read;

    mvd_ram_sp #(
        .DEPTH(LINES),
        .WIDTH(RAM_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (enable),
        .i_we   (sb_pop || ext_write),
        .i_addr (line),
        .i_wdata({wparity[c] ^ i_parity_inject[c], wdata[c*8+:8]}),
        .o_rdata(ram_rdata[c])
    );
  end

  // ===========================================================================
  // Read result
  // ===========================================================================

  // The merge looks up the buffer one cycle after the read. Nothing leaves
  // the buffer in the read cycle, and a store that enters it then is one that
  // the load may not see, so both lookups agree on every legal program.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_r  <= 1'b0;
      check_r <= '0;
    end else begin
      load_r  <= core_load;
      check_r <= check_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (core_load) begin
      load_line_r   <= i_core_line;
      load_offset_r <= i_core_offset;
    end
  end

  for (genvar c = 0; c < COLUMNS; c++) begin : g_result
    logic merged;

    assign merged          = load_r && look_hit[c];
    assign o_rdata[c*8+:8] = merged ? look_data[c*8+:8] : ram_rdata[c][7:0];
    assign o_rerror[c]     = check_r[c] && !merged && (^ram_rdata[c]);
  end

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
