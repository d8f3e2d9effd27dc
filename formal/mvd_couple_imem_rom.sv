// -----------------------------------------------------------------------------
// mvd_couple_imem_rom.sv
// IMEM block stand-in holding the proof program
// -----------------------------------------------------------------------------

// The choice registers hold their arbitrary initial value for the whole
// proof, so every program of the shape in the package is covered. Writes are
// ignored because the proof drives no external port.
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

  localparam int ROW_W = $clog2(ROWS);

  logic [  ROWS-1:0][CHOICE_W-1:0] choices;
  logic [       5:0]               kernel_choice;
  logic [ADDR_W-1:0]               addr_r;
  logic                            unused_write;

  assign unused_write = ^{i_we, i_wdata};

  always_ff @(posedge i_clk) begin
    choices       <= choices;
    kernel_choice <= kernel_choice;
  end

  // The row is registered and the packet decoded from it, which keeps the
  // proof's state small
  always_ff @(posedge i_clk) begin
    if (i_en && !i_we) addr_r <= i_addr;
  end

  assign o_rdata = WIDTH'(program_packet(
      int'(addr_r), choices[addr_r[ROW_W-1:0]], kernel_of(kernel_choice)
  ));

endmodule
