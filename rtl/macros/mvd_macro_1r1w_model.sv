// -----------------------------------------------------------------------------
// mvd_macro_1r1w_model.sv
// Behavioral core of the 1R1W register file macro models
// -----------------------------------------------------------------------------

module mvd_macro_1r1w_model #(
    parameter  int DEPTH  = 128,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out,
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in
);

  // No initial value: a never-written word reads as X
  logic [WIDTH-1:0] mem[DEPTH];

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------

  // A read of the word being written on the same edge returns X. The check
  // compares the write inputs at the read edge, which is exact only when both
  // clocks are tied together, as the wrappers do.
  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      if ($isunknown(raddr_in)) begin
        rdata_out <= 'x;
      end else if (wen_in !== 1'b0 && ($isunknown(waddr_in) || waddr_in == raddr_in)) begin
        rdata_out <= 'x;
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end else if (ren_in !== 1'b0) begin
      rdata_out <= 'x;
    end
  end

  // ---------------------------------------------------------------------------
  // Write port
  // ---------------------------------------------------------------------------

  always @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if ($isunknown(waddr_in)) begin
        for (int word = 0; word < DEPTH; word++) mem[word] <= 'x;
      end else if (wen_in === 1'b1) begin
        mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
      end else begin
        mem[waddr_in] <= 'x;
      end
    end
  end

endmodule
