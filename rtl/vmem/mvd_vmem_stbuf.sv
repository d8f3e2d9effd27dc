// -----------------------------------------------------------------------------
// mvd_vmem_stbuf.sv
// Delayed-store buffer of one vector memory half
// -----------------------------------------------------------------------------

// A committed store is kept as its line, offset and column-order bytes. On a
// push every older entry gives up the bytes that the new store overwrites, so
// a byte is held by one entry at most and a lookup needs no age order. A
// lookup is presented in the read cycle of the load and answered in the next
// cycle, from the entries as they stand then.
module mvd_vmem_stbuf #(
    parameter  int COLUMNS  = 64,
    parameter  int LINE_W   = 11,
    parameter  int DEPTH    = 4,
    localparam int OFFSET_W = $clog2(COLUMNS),
    localparam int PTR_W    = $clog2(DEPTH)
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_push,
    input  logic [   LINE_W-1:0] i_push_line,
    input  logic [ OFFSET_W-1:0] i_push_offset,
    input  logic [  COLUMNS-1:0] i_push_wbe,
    input  logic [COLUMNS*8-1:0] i_push_data,
    input  logic                 i_pop,
    output logic                 o_empty,
    output logic [   LINE_W-1:0] o_head_line,
    output logic [ OFFSET_W-1:0] o_head_offset,
    output logic [  COLUMNS-1:0] o_head_wbe,
    output logic [COLUMNS*8-1:0] o_head_data,
    input  logic [   LINE_W-1:0] i_look_line,
    input  logic [ OFFSET_W-1:0] i_look_offset,
    output logic [  COLUMNS-1:0] o_look_hit,
    output logic [COLUMNS*8-1:0] o_look_data
);

  // ===========================================================================
  // Column line match
  // ===========================================================================

  // Column c of an access at (line, offset) lies in line + 1 when c < offset.
  // Two accesses meet in a column when their column lines are equal, which
  // takes three line compares per pair instead of one per column.
  function automatic logic [COLUMNS-1:0] column_match(
      logic [LINE_W-1:0] line_a, logic [OFFSET_W-1:0] offset_a, logic [LINE_W-1:0] line_b,
      logic [OFFSET_W-1:0] offset_b);
    logic [COLUMNS-1:0] match;
    logic same_base, a_next, b_next;
    logic a_low, b_low;
    same_base = line_a == line_b;
    a_next    = line_a + LINE_W'(1) == line_b;
    b_next    = line_b + LINE_W'(1) == line_a;
    for (int c = 0; c < COLUMNS; c++) begin
      a_low = c >= int'(offset_a);
      b_low = c >= int'(offset_b);
      if (a_low == b_low) match[c] = same_base;
      else if (a_low) match[c] = b_next;
      else match[c] = a_next;
    end
    return match;
  endfunction

  // ===========================================================================
  // Entries
  // ===========================================================================

  localparam logic [PTR_W:0] FULL = (PTR_W + 1)'(DEPTH);

  logic [    PTR_W-1:0] rd_ptr_r;
  logic [    PTR_W-1:0] wr_ptr_r;
  logic [      PTR_W:0] count_r;
  logic [    PTR_W-1:0] rd_ptr_nxt;
  logic [    PTR_W-1:0] wr_ptr_nxt;
  logic [      PTR_W:0] count_nxt;
  logic [    DEPTH-1:0] live;
  logic [    DEPTH-1:0] live_nxt;
  logic [   LINE_W-1:0] line_r     [DEPTH];
  logic [ OFFSET_W-1:0] offset_r   [DEPTH];
  logic [  COLUMNS-1:0] wbe_r      [DEPTH];
  logic [  COLUMNS-1:0] wbe_nxt    [DEPTH];
  logic [COLUMNS*8-1:0] data_r     [DEPTH];

  // Entry e is live when it lies within count of the read pointer
  for (genvar e = 0; e < DEPTH; e++) begin : g_live
    logic [PTR_W-1:0] distance;
    logic [PTR_W-1:0] distance_nxt;

    assign distance     = PTR_W'(e) - rd_ptr_r;
    assign live[e]      = {1'b0, distance} < count_r;
    assign distance_nxt = PTR_W'(e) - rd_ptr_nxt;
    assign live_nxt[e]  = {1'b0, distance_nxt} < count_nxt;
  end

  assign rd_ptr_nxt = i_pop ? rd_ptr_r + PTR_W'(1) : rd_ptr_r;
  assign wr_ptr_nxt = i_push ? wr_ptr_r + PTR_W'(1) : wr_ptr_r;
  assign count_nxt  = count_r + (PTR_W + 1)'(i_push) - (PTR_W + 1)'(i_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      rd_ptr_r <= rd_ptr_nxt;
      wr_ptr_r <= wr_ptr_nxt;
      count_r  <= count_nxt;
    end
  end

  // Older entries drop the bytes of a new store
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      wbe_nxt[e] = wbe_r[e];
      if (i_push) begin
        wbe_nxt[e] = wbe_r[e] & ~(i_push_wbe &
                                  column_match(line_r[e], offset_r[e], i_push_line, i_push_offset));
      end
      if (i_push && wr_ptr_r == PTR_W'(e)) wbe_nxt[e] = i_push_wbe;
    end
  end

  // Byte enables are masked by live, so they need no reset
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      wbe_r[e] <= wbe_nxt[e];
      if (i_push && wr_ptr_r == PTR_W'(e)) begin
        line_r[e]   <= i_push_line;
        offset_r[e] <= i_push_offset;
        data_r[e]   <= i_push_data;
      end
    end
  end

  // ===========================================================================
  // Head and lookup
  // ===========================================================================

  assign o_empty       = count_r == '0;
  assign o_head_line   = line_r[rd_ptr_r];
  assign o_head_offset = offset_r[rd_ptr_r];
  assign o_head_wbe    = wbe_r[rd_ptr_r];
  assign o_head_data   = data_r[rd_ptr_r];

  // Lookup, one cycle ahead
  // The hits are formed against the entries of the next cycle, with this
  // cycle's push and pop applied, and registered. The parity check of the
  // load then takes its merge mask from flops rather than from the compares.
  logic [COLUMNS-1:0] look_hit_nxt[DEPTH];
  logic [COLUMNS-1:0] look_hit_r  [DEPTH];
  logic [COLUMNS-1:0] push_match;

  assign push_match = column_match(i_push_line, i_push_offset, i_look_line, i_look_offset);

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      logic [COLUMNS-1:0] match;
      match = (i_push && wr_ptr_r == PTR_W'(e)) ? push_match :
          column_match(line_r[e], offset_r[e], i_look_line, i_look_offset);
      look_hit_nxt[e] = {COLUMNS{live_nxt[e]}} & wbe_nxt[e] & match;
    end
  end

  // Hits are loaded in every cycle and read only together with the check and
  // load bits of the half, which are reset, so they need no reset
  always_ff @(posedge i_clk) begin
    look_hit_r <= look_hit_nxt;
  end

  always_comb begin
    o_look_hit  = '0;
    o_look_data = '0;
    for (int e = 0; e < DEPTH; e++) begin
      o_look_hit = o_look_hit | look_hit_r[e];
      for (int c = 0; c < COLUMNS; c++) begin
        if (look_hit_r[e][c]) o_look_data[c*8+:8] = o_look_data[c*8+:8] | data_r[e][c*8+:8];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_push && count_r == FULL && !i_pop));

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_pop && o_empty));

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= FULL);

  a_pointers_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (count_r == FULL) ? (wr_ptr_r == rd_ptr_r) : (wr_ptr_r == rd_ptr_r + PTR_W'(count_r)));

  // Every byte address is held by one live entry at most. The check compares
  // the entries pairwise, because the lookup address is unknown while no load
  // looks. Plain copies of the entry fields keep memory reads out of the
  // assertion, which the proof's front end refuses.
  logic [    COLUMNS-1:0] held_wbe   [DEPTH];
  logic [     LINE_W-1:0] held_line  [DEPTH];
  logic [   OFFSET_W-1:0] held_offset[DEPTH];
  logic [DEPTH*DEPTH-1:0] overlap;

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      held_wbe[e]    = live[e] ? wbe_r[e] : '0;
      held_line[e]   = line_r[e];
      held_offset[e] = offset_r[e];
    end
    overlap = '0;
    for (int a = 0; a < DEPTH; a++) begin
      for (int b = a + 1; b < DEPTH; b++) begin
        overlap[a*DEPTH+b] = |(held_wbe[a] & held_wbe[b] & column_match(
                               held_line[a], held_offset[a], held_line[b], held_offset[b]));
      end
    end
  end

  a_one_holder :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) overlap == '0);

endmodule
