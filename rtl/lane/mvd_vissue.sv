// -----------------------------------------------------------------------------
// mvd_vissue.sv
// Vector issue register from dispatch to the lanes
// -----------------------------------------------------------------------------

module mvd_vissue
  import mvd_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_kill,
    input  vec_issue_t i_vec_issue,
    input  vec_issue_t i_seq_vec,
    output vec_issue_t o_vec
);

  vec_issue_t source;
  vec_issue_t vec_nxt;
  vec_issue_t vec_r;
  logic       valid_r;

  // ---------------------------------------------------------------------------
  // Source select
  // ---------------------------------------------------------------------------

  // Dispatch in tight mode, the sequencer in loose mode. Both pass through the
  // same register, so every latency is the same in both modes.
  assign source = i_seq_vec.valid ? i_seq_vec : i_vec_issue;

  // ---------------------------------------------------------------------------
  // Issue register
  // ---------------------------------------------------------------------------

  // Slot words of an empty cycle are cleared so that every consumer decodes NOP
  always_comb begin
    vec_nxt = source;
    if (!source.valid) begin
      vec_nxt.v0  = '0;
      vec_nxt.v1  = '0;
      vec_nxt.vl0 = '0;
      vec_nxt.vl1 = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= 1'b0;
    else valid_r <= source.valid && !i_kill;
  end

  always_ff @(posedge i_clk) begin
    vec_r <= vec_nxt;
  end

  always_comb begin
    o_vec       = vec_r;
    o_vec.valid = valid_r;
    if (!valid_r) begin
      o_vec.v0  = '0;
      o_vec.v1  = '0;
      o_vec.vl0 = '0;
      o_vec.vl1 = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_kill_drops_age0 :
  assert property (i_kill |=> !o_vec.valid);

  a_valid_follows_source :
  assert property (source.valid && !i_kill |=> o_vec.valid);

  a_valid_known :
  assert property (!$isunknown(o_vec.valid));

  a_one_source :
  assert property (!(i_seq_vec.valid && i_vec_issue.valid));

endmodule
