// -----------------------------------------------------------------------------
// tb_fifo.sv
// Unit test of mvd_fifo at several depths
// -----------------------------------------------------------------------------

module tb_fifo;

  localparam int NUM_CHECKS = 6;
  localparam int MAX_CYCLES = 100_000;

  logic clk;
  logic done  [NUM_CHECKS];
  int   errors[NUM_CHECKS];
  int   checks[NUM_CHECKS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Configurations
  // ---------------------------------------------------------------------------

  // One entry
  fifo_check #(
      .DEPTH(1),
      .WIDTH(8)
  ) u_depth1 (
      .i_clk   (clk),
      .o_done  (done[0]),
      .o_errors(errors[0]),
      .o_checks(checks[0])
  );

  // Two entries
  fifo_check #(
      .DEPTH(2),
      .WIDTH(16)
  ) u_depth2 (
      .i_clk   (clk),
      .o_done  (done[1]),
      .o_errors(errors[1]),
      .o_checks(checks[1])
  );

  // Odd depth
  fifo_check #(
      .DEPTH(3),
      .WIDTH(33)
  ) u_depth3 (
      .i_clk   (clk),
      .o_done  (done[2]),
      .o_errors(errors[2]),
      .o_checks(checks[2])
  );

  // Power of two
  fifo_check #(
      .DEPTH(4),
      .WIDTH(1)
  ) u_depth4 (
      .i_clk   (clk),
      .o_done  (done[3]),
      .o_errors(errors[3]),
      .o_checks(checks[3])
  );

  // Deeper, not a power of two
  fifo_check #(
      .DEPTH(6),
      .WIDTH(64)
  ) u_depth6 (
      .i_clk   (clk),
      .o_done  (done[4]),
      .o_errors(errors[4]),
      .o_checks(checks[4])
  );

  // Deep
  fifo_check #(
      .DEPTH(16),
      .WIDTH(32)
  ) u_depth16 (
      .i_clk   (clk),
      .o_done  (done[5]),
      .o_errors(errors[5]),
      .o_checks(checks[5])
  );

  // ---------------------------------------------------------------------------
  // Verdict
  // ---------------------------------------------------------------------------

  initial begin
    int total_errors;
    int total_checks;
    int cycles;

    total_errors = 0;
    total_checks = 0;
    cycles       = 0;
    while (cycles < MAX_CYCLES) begin
      bit all_done;
      all_done = 1'b1;
      @(posedge clk);
      cycles++;
      foreach (done[index]) all_done &= (done[index] === 1'b1);
      if (all_done) break;
    end

    foreach (done[index]) begin
      if (done[index] !== 1'b1) begin
        $error("configuration %0d did not finish within %0d cycles", index, MAX_CYCLES);
        total_errors++;
      end
      total_errors += errors[index];
      total_checks += checks[index];
      if (checks[index] < 100) begin
        $error("configuration %0d made only %0d checks", index, checks[index]);
        total_errors++;
      end
    end

    if (total_errors == 0) begin
      $display("TEST PASSED: tb_fifo, %0d checks", total_checks);
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: tb_fifo, %0d errors in %0d checks", total_errors, total_checks);
    end
  end

endmodule
