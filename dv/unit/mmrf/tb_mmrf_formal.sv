// -----------------------------------------------------------------------------
// tb_mmrf_formal.sv
// Random run of the MMRF read-back proof harness
// -----------------------------------------------------------------------------

module tb_mmrf_formal;

  localparam int LANES = 4;
  localparam int VLEN_W = LANES * 32;
  localparam int CYCLES = 40_000;

  logic              clk;
  logic              rst_n;
  logic [       1:0] kind      [4];
  logic              col       [4];
  logic [       3:0] matrix    [4];
  logic [       3:0] index     [4];
  logic [       1:0] code;
  logic              kill;
  logic [VLEN_W-1:0] src       [2];
  logic [VLEN_W-1:0] ld_data   [2];
  logic [       1:0] track_row;
  logic [       1:0] track_col;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  mvd_mmrf_formal #(
      .LANES(LANES)
  ) u_harness (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_kind     (kind),
      .i_col      (col),
      .i_matrix   (matrix),
      .i_index    (index),
      .i_code     (code),
      .i_kill     (kill),
      .i_src      (src),
      .i_ld_data  (ld_data),
      .i_track_row(track_row),
      .i_track_col(track_col)
  );

  // A fresh tracked word every 400 cycles, chosen in reset. The run counts
  // the reads that the properties compared.
  initial begin
    automatic int compared = 0;
    automatic int by_row       [3] = '{0, 0, 0};
    automatic int by_column    [3] = '{0, 0, 0};
    rst_n = 1'b0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      rst_n     = (cycle % 400) >= 2;
      track_row = 2'($urandom());
      track_col = 2'($urandom());
      kill      = $urandom_range(59) == 0;
      code      = 2'($urandom());
      for (int slot = 0; slot < 4; slot++) begin
        kind[slot]   = ($urandom_range(99) < 8) ? 2'd3 : 2'($urandom_range(2));
        col[slot]    = 1'($urandom());
        matrix[slot] = 4'($urandom());
        index[slot]  = 4'($urandom());
      end
      for (int slot = 0; slot < 2; slot++) begin
        src[slot]     = {$urandom(), $urandom(), $urandom(), $urandom()};
        ld_data[slot] = {$urandom(), $urandom(), $urandom(), $urandom()};
      end
      #1;
      for (int slot = 0; slot < 2; slot++) begin
        if (rst_n && u_harness.rd_valid_r[slot][4] && u_harness.rd_check_r[slot][4] && !kill) begin
          compared++;
          if (u_harness.rd_col_r[slot][4] && u_harness.rd_by_row_r[slot][4])
            by_row[u_harness.rd_code_r[slot][4]]++;
          if (!u_harness.rd_col_r[slot][4] && !u_harness.rd_by_row_r[slot][4])
            by_column[u_harness.rd_code_r[slot][4]]++;
        end
        if (rst_n && u_harness.rd_check_r[2+slot][2]) compared++;
      end
    end
    $display("%0d reads of the tracked word compared", compared);
    $display("row writes read by column per order: %0d %0d %0d", by_row[0], by_row[1], by_row[2]);
    $display("column writes read by row per order: %0d %0d %0d", by_column[0], by_column[1],
             by_column[2]);
    if (compared > 0 && by_row[0] > 0 && by_row[1] > 0 && by_row[2] > 0 && by_column[0] > 0
        && by_column[1] > 0 && by_column[2] > 0)
      $display("TEST PASSED");
    else $display("TEST FAILED: a case was never compared");
    $finish;
  end

endmodule
