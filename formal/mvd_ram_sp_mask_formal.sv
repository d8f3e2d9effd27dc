// -----------------------------------------------------------------------------
// mvd_ram_sp_mask_formal.sv
// Flop stand-in for mvd_ram_sp_mask in proofs
// -----------------------------------------------------------------------------

// The formal front end refuses the wrapper's implication assertions, so the
// proof reads this copy of its flop branch instead. Read data changes only on
// a read, as in the wrapper.
module mvd_ram_sp_mask #(
    parameter  int DEPTH       = 1024,
    parameter  int WIDTH       = 576,
    parameter  bit FORCE_FLOPS = 1'b0,
    localparam int ADDR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wmask,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] mem_r   [DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_en && i_we) mem_r[i_addr] <= (mem_r[i_addr] & ~i_wmask) | (i_wdata & i_wmask);
    if (i_en && !i_we) rdata_r <= mem_r[i_addr];
  end

  assign o_rdata = rdata_r;

endmodule
