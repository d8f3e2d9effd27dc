// -----------------------------------------------------------------------------
// mvd_macro_sp_model.sv
// Behavioral core of the single-port SRAM macro models
// -----------------------------------------------------------------------------

module mvd_macro_sp_model #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  // The array has no initial value, so a read of a word that was never
  // written returns X (random under two-state simulation).
  logic [WIDTH-1:0] mem[DEPTH];

  // ---------------------------------------------------------------------------
  // Access on the rising edge
  // ---------------------------------------------------------------------------

  // An unknown enable or address spoils whatever it could have touched. The
  // read port holds its value while the macro is idle and is unknown after a
  // write, because the macro's datasheet gives no read-during-write behaviour.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= $isunknown(addr_in) ? 'x : mem[addr_in];
    end else if (ce_in !== 1'b0) begin
      rd_out <= 'x;
      if (we_in !== 1'b0) begin
        if ($isunknown(addr_in)) begin
          for (int word = 0; word < DEPTH; word++) mem[word] <= 'x;
        end else begin
          mem[addr_in] <= (ce_in === 1'b1 && we_in === 1'b1) ? wd_in : 'x;
        end
      end
    end
  end

endmodule
