// -----------------------------------------------------------------------------
// mvd_bcq.sv
// Broadcast queue from the SU to the vector side
// -----------------------------------------------------------------------------

module mvd_bcq
  import mvd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_kill,

    // Pushes at commit, S1 before CTL
    input logic              i_push_valid[2],
    input logic [WORD_W-1:0] i_push_data [2],

    // Pushes issued this cycle, counted for the full check
    input logic [1:0] i_push_issue,

    // Pops at issue, head first
    input  logic [       2:0] i_pop_count,
    output logic [WORD_W-1:0] o_word     [BCQ_HEAD_WORDS],

    // Words present for a pop, and words once every issued push lands
    output logic [BCQ_COUNT_W-1:0] o_avail,
    output logic [BCQ_COUNT_W-1:0] o_fill
);

  // ===========================================================================
  // Types
  // ===========================================================================

  localparam int PTR_W = $clog2(BCQ_DEPTH);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [BCQ_COUNT_W-1:0] count_t;

  logic   [WORD_W-1:0] data_r         [ BCQ_DEPTH];
  ptr_t                tail_r;
  ptr_t                spec_head_r;
  ptr_t                commit_head_r;
  count_t              spec_count_r;
  count_t              commit_count_r;
  count_t              fill_r;
  logic   [       2:0] pop_age_r      [COMMIT_AGE];

  logic   [       1:0] push_commit;
  logic   [       2:0] pop_commit;

  assign push_commit = 2'(i_push_valid[0]) + 2'(i_push_valid[1]);
  assign pop_commit  = i_kill ? 3'd0 : pop_age_r[COMMIT_AGE-1];

  // ===========================================================================
  // Head words
  // ===========================================================================

  // A push in its commit cycle is forwarded, so a pop issued in that cycle
  // already sees the word
  for (genvar k = 0; k < BCQ_HEAD_WORDS; k++) begin : g_word
    count_t beyond;

    assign beyond = count_t'(k) - spec_count_r;

    always_comb begin
      if (count_t'(k) < spec_count_r) o_word[k] = data_r[spec_head_r+ptr_t'(k)];
      else if (beyond == '0 && i_push_valid[0]) o_word[k] = i_push_data[0];
      else o_word[k] = i_push_data[1];
    end
  end

  assign o_avail = spec_count_r + count_t'(push_commit);
  assign o_fill  = fill_r;

  // ===========================================================================
  // Storage
  // ===========================================================================

  // Words are written at commit only, so the tail has no speculative copy
  always_ff @(posedge i_clk) begin
    if (i_push_valid[0]) data_r[tail_r] <= i_push_data[0];
    if (i_push_valid[1]) data_r[tail_r+ptr_t'(i_push_valid[0])] <= i_push_data[1];
  end

  // ===========================================================================
  // Pointers and counts
  // ===========================================================================

  // A pop moves the speculative head at issue and the committed head at age
  // 4. A kill restores the speculative copy, and every uncommitted push is
  // dropped with it, so the fill count falls back to the committed count.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r         <= '0;
      spec_head_r    <= '0;
      commit_head_r  <= '0;
      spec_count_r   <= '0;
      commit_count_r <= '0;
      fill_r         <= '0;
      for (int a = 0; a < COMMIT_AGE; a++) pop_age_r[a] <= '0;
    end else begin
      tail_r         <= tail_r + ptr_t'(push_commit);
      commit_head_r  <= commit_head_r + ptr_t'(pop_commit);
      commit_count_r <= commit_count_r + count_t'(push_commit) - count_t'(pop_commit);
      pop_age_r[0]   <= i_pop_count;
      for (int a = 1; a < COMMIT_AGE; a++) pop_age_r[a] <= pop_age_r[a-1];

      if (i_kill) begin
        spec_head_r  <= commit_head_r;
        spec_count_r <= commit_count_r + count_t'(push_commit);
        fill_r       <= commit_count_r + count_t'(push_commit);
        for (int a = 0; a < COMMIT_AGE; a++) pop_age_r[a] <= '0;
      end else begin
        spec_head_r  <= spec_head_r + ptr_t'(i_pop_count);
        spec_count_r <= spec_count_r + count_t'(push_commit) - count_t'(i_pop_count);
        fill_r       <= fill_r + count_t'(i_push_issue) - count_t'(i_pop_count);
      end
    end
  end

  // Sequence and implication operators are outside the proof front end
`ifndef FORMAL

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_pop_has_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_t'(i_pop_count) <= o_avail);

  a_push_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_r <= count_t'(BCQ_DEPTH) && commit_count_r <= count_t'(BCQ_DEPTH));

  a_counts_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spec_count_r <= fill_r);

  a_no_pop_in_kill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_kill |-> i_pop_count == '0);

  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_push_valid[0], i_push_valid[1], i_pop_count, i_push_issue, i_kill}
  ));

`endif

endmodule
