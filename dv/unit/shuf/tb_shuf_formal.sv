// -----------------------------------------------------------------------------
// tb_shuf_formal.sv
// Decompression property under random templates
// -----------------------------------------------------------------------------

// The proof's harness runs here at 4 and 16 lanes, and its assertion ends
// the run on the first mismatch
module tb_shuf_formal;

  import mvd_pkg::*;

  localparam int CYCLES = 20000;

  logic                  clk;
  logic [TEMPLATE_W-1:0] template_bits;
  logic [           1:0] grain;
  logic [         127:0] src_small;
  logic [         511:0] src_large;
  int                    grains        [4];

  mvd_shuf_formal #(
      .LANES(4)
  ) u_small (
      .i_clk     (clk),
      .i_template(template_bits),
      .i_grain   (grain),
      .i_src     (src_small)
  );

  mvd_shuf_formal #(
      .LANES(16)
  ) u_large (
      .i_clk     (clk),
      .i_template(template_bits),
      .i_grain   (grain),
      .i_src     (src_large)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    foreach (grains[index]) grains[index] = 0;
    template_bits = '0;
    grain         = '0;
    src_small     = '0;
    src_large     = '0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      for (int word = 0; word < TEMPLATE_W / 32; word++) template_bits[32*word+:32] = $urandom();
      for (int word = 0; word < 16; word++) src_large[32*word+:32] = $urandom();
      src_small = {$urandom(), $urandom(), $urandom(), $urandom()};
      grain     = 2'($urandom_range(0, 3));
      grains[grain]++;
    end
    @(negedge clk);
    foreach (grains[index]) begin
      if (grains[index] == 0)
        $fatal(1, "TEST FAILED: tb_shuf_formal, grain %0d never drawn", index);
    end
    $display("TEST PASSED: tb_shuf_formal, %0d cycles at 4 and 16 lanes", CYCLES);
    $finish;
  end

endmodule
