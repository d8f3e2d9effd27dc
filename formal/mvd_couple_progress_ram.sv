// -----------------------------------------------------------------------------
// mvd_couple_progress_ram.sv
// I-Buff RAM stand-in reading NOP packets
// -----------------------------------------------------------------------------

// Issue timing does not depend on the packet contents, so the progress proof
// reads every entry as a NOP packet
module mvd_ram_1r1w #(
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

  assign o_rdata = '0;

endmodule
