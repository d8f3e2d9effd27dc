// -----------------------------------------------------------------------------
// mvd_mem_share.sv
// Free memory cycles shared by the DMA and the AXI subordinate
// -----------------------------------------------------------------------------

// The DMA is served first on a memory, but a subordinate request that lost a
// free cycle of its half takes the next free cycle of its half. The memory
// holds back the DMA requests that would meet it while o_sub_hold is high.
// The hold waits for the free cycle, so a busy half costs the DMA nothing.
module mvd_mem_share (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_sub_valid,
    input  logic i_sub_free,
    input  logic i_sub_grant,
    output logic o_sub_hold
);

  logic refused_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) refused_r <= 1'b0;
    else if (i_sub_grant) refused_r <= 1'b0;
    else if (i_sub_valid && i_sub_free) refused_r <= 1'b1;
  end

  assign o_sub_hold = refused_r && i_sub_valid && i_sub_free;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // Clocked in each property and free of implications, because the proofs
  // read this module too
  a_grant_on_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_sub_grant || i_sub_valid);

  // The subordinate keeps a refused request until its grant
  a_refused_request_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !refused_r || i_sub_valid);

  // At most one free cycle of its half is lost to the DMA
  a_hold_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_sub_hold || i_sub_grant);

`ifndef FORMAL
  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_sub_valid, i_sub_grant}));

  a_free_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_sub_valid || !$isunknown(i_sub_free));
`endif

endmodule
