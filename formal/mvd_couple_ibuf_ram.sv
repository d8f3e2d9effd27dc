// -----------------------------------------------------------------------------
// mvd_couple_ibuf_ram.sv
// I-Buff RAM stand-in for the issue-order proof
// -----------------------------------------------------------------------------

// The IMEM repeats every ROWS packets and ROWS divides the I-Buff size, so a
// correct copy into entry e always holds program row e mod ROWS. Each entry
// keeps a written bit only, and every write is checked against that row.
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

  logic             written_r        [DEPTH];
  logic             rdata_written_r;
  logic [ROW_W-1:0] rdata_row_r;
  logic [ROW_W-1:0] write_row;
  logic             started_r = 1'b0;

  // The first step of the proof holds arbitrary register values
  always_ff @(posedge i_clk) started_r <= 1'b1;

  assign write_row = i_waddr[ROW_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      for (int e = 0; e < DEPTH; e++) written_r[e] <= 1'b0;
    end else if (i_we) begin
      written_r[i_waddr] <= 1'b1;
    end
    if (i_re) begin
      rdata_written_r <= written_r[i_raddr];
      rdata_row_r     <= i_raddr[ROW_W-1:0];
    end
  end

  // An entry never written reads as a NOP packet
  assign o_rdata = rdata_written_r ? WIDTH'(program_packet(
      mvd_couple_formal.program_kind_r[rdata_row_r], mvd_couple_formal.program_arg_r[rdata_row_r]
  )) : '0;

  // A copy of any other packet would make this stand-in unsound, and a read
  // of the entry written on the same edge is undefined in the wrapper
  always_comb begin
    if (started_r && i_we) begin
      assert (i_wdata == WIDTH'(program_packet(mvd_couple_formal.program_kind_r[write_row],
                                               mvd_couple_formal.program_arg_r[write_row])));
    end
    if (started_r && i_we && i_re) assert (i_waddr != i_raddr);
  end

endmodule
