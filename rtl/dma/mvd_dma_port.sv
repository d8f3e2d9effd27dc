// -----------------------------------------------------------------------------
// mvd_dma_port.sv
// Reader and writer share of one local memory port
// -----------------------------------------------------------------------------

// The memory requires a request that was not granted to be presented again
// unchanged, so the arbiter locks onto it until the grant.
module mvd_dma_port #(
    parameter int WIDTH = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [      1:0] i_valid,
    input  logic [WIDTH-1:0] i_data [2],
    output logic [      1:0] o_grant,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data,
    input  logic             i_grant
);

  logic lock_r;
  logic lock_source_r;
  logic prio_r;
  logic source;

  always_comb begin
    if (lock_r) source = lock_source_r;
    else if (i_valid == 2'b11) source = prio_r;
    else source = i_valid[1];
  end

  assign o_valid = i_valid[source];
  assign o_data  = i_data[source];

  always_comb begin
    o_grant         = '0;
    o_grant[source] = i_grant && o_valid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_r        <= 1'b0;
      lock_source_r <= 1'b0;
      prio_r        <= 1'b0;
    end else begin
      lock_r        <= o_valid && !i_grant;
      lock_source_r <= source;
      if (o_valid && i_grant) prio_r <= !source;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_locked_source_valid :
  assert property (lock_r |-> i_valid[lock_source_r]);

  a_request_held :
  assert property (o_valid && !i_grant |=> o_valid && $stable(o_data));

  a_priority_turns_on_grant :
  assert property (prio_r != $past(prio_r) |-> $past(o_valid && i_grant));

endmodule
