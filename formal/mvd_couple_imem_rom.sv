// -----------------------------------------------------------------------------
// mvd_couple_imem_rom.sv
// IMEM block stand-in reading the proof program
// -----------------------------------------------------------------------------

// Every block returns the program of the harness, repeated every ROWS
// packets. Writes are ignored because the proof drives no external port.
module mvd_ram_sp
  import mvd_pkg::*;
  import mvd_couple_formal_pkg::*;
#(
    parameter  int DEPTH       = 256,
    parameter  int WIDTH       = 32,
    parameter  bit FORCE_FLOPS = 1'b0,
    localparam int ADDR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  logic [ROW_W-1:0] row_r;
  logic             unused_write;

  assign unused_write = ^{i_we, i_wdata, i_addr[ADDR_W-1:ROW_W]};

  // The row is registered and the packet decoded from it, which keeps the
  // proof's state small
  always_ff @(posedge i_clk) begin
    if (i_en && !i_we) row_r <= i_addr[ROW_W-1:0];
  end

  assign o_rdata = WIDTH'(program_packet(
      mvd_couple_formal.program_kind_r[row_r], mvd_couple_formal.program_arg_r[row_r]
  ));

endmodule
