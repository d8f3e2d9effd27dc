// -----------------------------------------------------------------------------
// tb_apb_checker.sv : protocol checks on the APB4 subordinate port
// -----------------------------------------------------------------------------

module tb_apb_checker (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_psel,
    input logic        i_penable,
    input logic        i_pwrite,
    input logic [11:0] i_paddr,
    input logic [31:0] i_pwdata,
    input logic [ 3:0] i_pstrb,
    input logic [ 2:0] i_pprot,
    input logic [31:0] i_prdata,
    input logic        i_pready,
    input logic        i_pslverr
);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Setup phase is exactly one cycle and leads to the access phase
  setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_psel && !i_penable |=> i_psel && i_penable);

  access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_penable |-> i_psel);

  // Access phase holds until the subordinate is ready
  access_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_psel && i_penable && !i_pready |=> i_psel && i_penable
      && $stable(
      {i_pwrite, i_paddr, i_pwdata, i_pstrb, i_pprot}
  ));

  setup_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_psel && !i_penable |=> $stable(
      {i_pwrite, i_paddr, i_pwdata, i_pstrb, i_pprot}
  ));

  ready_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_psel && i_penable |-> !$isunknown(
      {i_pready, i_pslverr}
  ));

  read_data_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_psel && i_penable && i_pready && !i_pwrite && !i_pslverr |-> !$isunknown(
      i_prdata
  ));

endmodule
