// -----------------------------------------------------------------------------
// tb_vmem.sv
// Vector memory unit test at 16 and 4 lanes
// -----------------------------------------------------------------------------

module tb_vmem;

  localparam int MAX_CYCLES = 400_000;

  logic clk;
  logic done  [2];
  int   errors[2];
  int   checks[2];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Product size
  vmem_check #(
      .LANES(16),
      .LINES(2048)
  ) u_lanes16 (
      .i_clk   (clk),
      .o_done  (done[0]),
      .o_errors(errors[0]),
      .o_checks(checks[0])
  );

  // Proof size with a reduced bank depth
  vmem_check #(
      .LANES(4),
      .LINES(64)
  ) u_lanes4 (
      .i_clk   (clk),
      .o_done  (done[1]),
      .o_errors(errors[1]),
      .o_checks(checks[1])
  );

  initial begin
    automatic int cycles = 0;
    @(posedge clk);
    while (!(done[0] && done[1]) && cycles < MAX_CYCLES) begin
      @(posedge clk);
      cycles++;
    end
    if (!(done[0] && done[1])) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
    end else if (checks[0] == 0 || checks[1] == 0) begin
      $display("TEST FAILED: a configuration made no checks");
    end else if (errors[0] + errors[1] != 0) begin
      $display("TEST FAILED: %0d errors in %0d checks", errors[0] + errors[1],
               checks[0] + checks[1]);
    end else begin
      $display("TEST PASSED: tb_vmem, %0d checks", checks[0] + checks[1]);
    end
    $finish;
  end

endmodule
