// -----------------------------------------------------------------------------
// tb_ram_sp_mask.sv
// Unit test of mvd_ram_sp_mask over flop and macro builds
// -----------------------------------------------------------------------------

module tb_ram_sp_mask;

  localparam int NUM_CHECKS = 5;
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

  // Vector memory bank at 16 lanes
  ram_sp_mask_check #(
      .DEPTH      (1024),
      .WIDTH      (576),
      .EXP_FLOPS  (1'b0),
      .EXP_M_DEPTH(128),
      .EXP_M_WIDTH(64),
      .EXP_ROWS   (8),
      .EXP_COLS   (9),
      .OPS        (4000)
  ) u_bank16 (
      .i_clk   (clk),
      .o_done  (done[0]),
      .o_errors(errors[0]),
      .o_checks(checks[0])
  );

  // Vector memory bank of the layout size, padded in width
  ram_sp_mask_check #(
      .DEPTH      (256),
      .WIDTH      (144),
      .EXP_FLOPS  (1'b0),
      .EXP_M_DEPTH(128),
      .EXP_M_WIDTH(64),
      .EXP_ROWS   (2),
      .EXP_COLS   (3)
  ) u_bank4 (
      .i_clk   (clk),
      .o_done  (done[1]),
      .o_errors(errors[1]),
      .o_checks(checks[1])
  );

  // Vector memory bank of the 4-lane unit test
  ram_sp_mask_check #(
      .DEPTH      (32),
      .WIDTH      (144),
      .EXP_FLOPS  (1'b0),
      .EXP_M_DEPTH(32),
      .EXP_M_WIDTH(46),
      .EXP_ROWS   (1),
      .EXP_COLS   (4)
  ) u_small (
      .i_clk   (clk),
      .o_done  (done[2]),
      .o_errors(errors[2]),
      .o_checks(checks[2])
  );

  // Proof size in flops
  ram_sp_mask_check #(
      .DEPTH    (2),
      .WIDTH    (144),
      .EXP_FLOPS(1'b1)
  ) u_flops (
      .i_clk   (clk),
      .o_done  (done[3]),
      .o_errors(errors[3]),
      .o_checks(checks[3])
  );

  // Forced flops
  ram_sp_mask_check #(
      .DEPTH      (256),
      .WIDTH      (144),
      .FORCE_FLOPS(1'b1),
      .EXP_FLOPS  (1'b1)
  ) u_forced (
      .i_clk   (clk),
      .o_done  (done[4]),
      .o_errors(errors[4]),
      .o_checks(checks[4])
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
      $display("TEST PASSED: tb_ram_sp_mask, %0d checks", total_checks);
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: tb_ram_sp_mask, %0d errors in %0d checks", total_errors,
             total_checks);
    end
  end

endmodule
