// -----------------------------------------------------------------------------
// mvd_shuf_ram_formal.sv
// Template bank stand-in keeping the tracked template only
// -----------------------------------------------------------------------------

// Only the template that the harness tracks is stored. A read of any other
// template, and a read of the word written on the same edge, which the
// wrapper leaves undefined, returns the harness's free junk word instead.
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

  logic [ADDR_W-1:0] track;
  logic [ WIDTH-1:0] word_r;
  logic [ WIDTH-1:0] rdata_r;
  logic              defined;

  assign track   = ADDR_W'(mvd_shuf_template_formal.track_r);
  assign defined = i_raddr == track && !(i_we && i_waddr == i_raddr);

  always_ff @(posedge i_clk) begin
    if (i_we && i_waddr == track) word_r <= i_wdata;
    if (i_re) rdata_r <= defined ? word_r : WIDTH'(mvd_shuf_template_formal.i_junk);
  end

  assign o_rdata = rdata_r;

endmodule
