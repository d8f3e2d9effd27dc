// -----------------------------------------------------------------------------
// tb_shuf4.sv
// Shuffle unit test at 4 lanes
// -----------------------------------------------------------------------------

module tb_shuf4;

  localparam int MAX_NS = 10_000_000;

  logic done;
  int   errors;
  int   checks;

  shuf_bench #(
      .LANES(4)
  ) u_bench (
      .o_done  (done),
      .o_errors(errors),
      .o_checks(checks)
  );

  initial begin
    wait (done === 1'b1);
    if (errors == 0 && checks > 1000) begin
      $display("TEST PASSED: tb_shuf4, %0d checks", checks);
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: tb_shuf4, %0d errors in %0d checks", errors, checks);
    end
  end

  initial begin
    #(MAX_NS);
    $fatal(1, "TEST FAILED: tb_shuf4 did not finish");
  end

endmodule
