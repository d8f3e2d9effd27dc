// -----------------------------------------------------------------------------
// mvd_couple_ibuf_ram.sv
// I-Buff RAM stand-in for the issue-order proof
// -----------------------------------------------------------------------------

// Only kernel rows are ever copied, and each holds the vector packet, so one
// bit per entry records whether that packet was written.
module mvd_ram_1r1w
  import mvd_pkg::*;
  import mvd_couple_formal_pkg::*;
#(
    parameter  int DEPTH       = 128,
    parameter  int WIDTH       = 64,
    parameter  bit FORCE_FLOPS = 1'b0,
    localparam int ADDR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  logic mem_r            [DEPTH];
  logic rdata_r;
  logic started_r = 1'b0;

  // The first step of the proof holds arbitrary register values
  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_ff @(posedge i_clk) begin
    if (i_we) mem_r[i_waddr] <= i_wdata == WIDTH'(vector_packet());
    if (i_re) rdata_r <= mem_r[i_raddr];
  end

  assign o_rdata = rdata_r ? WIDTH'(vector_packet()) : '0;

  // A written packet other than the vector packet would make this model unsound
  always_comb begin
    if (i_we && started_r) assert (i_wdata == WIDTH'(vector_packet()));
  end

endmodule
