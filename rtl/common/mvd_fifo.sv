// -----------------------------------------------------------------------------
// mvd_fifo.sv
// Flop-based synchronous FIFO with valid/ready on both sides
// -----------------------------------------------------------------------------

// o_ready depends on the fill level alone, never on i_ready, so a full FIFO
// takes no entry in the cycle it gives one. A DEPTH of 1 therefore moves at
// most one entry every two cycles.
module mvd_fifo #(
    parameter  int DEPTH   = 4,
    parameter  int WIDTH   = 32,
    localparam int PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  logic [  WIDTH-1:0] mem_r      [DEPTH];
  logic [  PTR_W-1:0] wr_ptr_r;
  logic [  PTR_W-1:0] wr_ptr_nxt;
  logic [  PTR_W-1:0] rd_ptr_r;
  logic [  PTR_W-1:0] rd_ptr_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic               push;
  logic               pop;

  // ---------------------------------------------------------------------------
  // Handshake
  // ---------------------------------------------------------------------------

  assign o_ready = (count_r != FULL);
  assign o_valid = (count_r != '0);
  assign push    = i_valid && o_ready;
  assign pop     = o_valid && i_ready;

  // ---------------------------------------------------------------------------
  // Pointers and fill level
  // ---------------------------------------------------------------------------

  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    count_nxt  = count_r;

    if (push) wr_ptr_nxt = (wr_ptr_r == LAST) ? '0 : wr_ptr_r + 1'b1;
    if (pop) rd_ptr_nxt = (rd_ptr_r == LAST) ? '0 : rd_ptr_r + 1'b1;

    if (push && !pop) count_nxt = count_r + 1'b1;
    else if (pop && !push) count_nxt = count_r - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (push) mem_r[wr_ptr_r] <= i_data;
  end

  // Read mux written out by entry, so that a DEPTH other than a power of two
  // leaves no index past the end of the array
  always_comb begin
    o_data = mem_r[0];
    for (int entry = 1; entry < DEPTH; entry++) begin
      if (rd_ptr_r == PTR_W'(entry)) o_data = mem_r[entry];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_handshake_known :
  assert property (!$isunknown({i_valid, i_ready}));

  // An offer that was not taken is held unchanged on either side
  a_input_held :
  assert property (i_valid && !o_ready |=> i_valid && $stable(i_data));

  a_output_held :
  assert property (o_valid && !i_ready |=> o_valid && $stable(o_data));

  a_no_overflow :
  assert property (push |-> count_r < FULL);

  a_no_underflow :
  assert property (pop |-> count_r != '0);

  // A count register that cannot hold more than DEPTH needs no range check
  if (DEPTH < 2 ** COUNT_W - 1) begin : g_count_range
    a_count_range :
    assert property (count_r <= FULL);
  end

  // The write pointer leads the read pointer by the fill level, modulo DEPTH
  int unsigned wr_ptr_expected;

  always_comb begin
    wr_ptr_expected = 32'(rd_ptr_r) + 32'(count_r);
    if (wr_ptr_expected >= DEPTH) wr_ptr_expected = wr_ptr_expected - DEPTH;
  end

  a_pointers_agree :
  assert property (32'(wr_ptr_r) == wr_ptr_expected);

endmodule
