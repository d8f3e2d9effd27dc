// -----------------------------------------------------------------------------
// tb_vmem_formal.sv
// Random run of the unaligned access proof harness
// -----------------------------------------------------------------------------

module tb_vmem_formal;

  localparam int LANES = 4;
  localparam int LINES = 4;
  localparam int COLUMNS = LANES * 4;
  localparam int CYCLES = 20_000;

  logic                               clk;
  logic                               rst_n;
  logic [                        1:0] op        [2];
  logic                               va        [2];
  logic [                        9:0] imm       [2];
  logic [                        1:0] size      [2];
  logic [                COLUMNS-1:0] pred      [2];
  logic [               LANES*32-1:0] data      [2];
  logic                               kill;
  logic                               csr_valid;
  logic                               csr_va;
  logic [                       17:0] csr_data;
  logic [$clog2(2*COLUMNS*LINES)-1:0] track;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  mvd_vmem_formal #(
      .LANES(LANES),
      .LINES(LINES)
  ) u_harness (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_op       (op),
      .i_va       (va),
      .i_imm      (imm),
      .i_size     (size),
      .i_pred     (pred),
      .i_data     (data),
      .i_kill     (kill),
      .i_csr_valid(csr_valid),
      .i_csr_va   (csr_va),
      .i_csr_data (csr_data),
      .i_track    (track)
  );

  // A fresh tracked byte every 500 cycles, chosen in reset
  initial begin
    automatic int compared = 0;
    rst_n = 1'b0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      rst_n     = (cycle % 500) >= 2;
      track     = $bits(track)'($urandom());
      kill      = $urandom_range(49) == 0;
      csr_valid = $urandom_range(15) == 0;
      csr_va    = 1'($urandom_range(1));
      csr_data  = 18'($urandom());
      for (int s = 0; s < 2; s++) begin
        op[s]   = 2'($urandom_range(2));
        va[s]   = 1'($urandom_range(1));
        imm[s]  = 10'($urandom());
        size[s] = 2'($urandom());
        pred[s] = COLUMNS'($urandom());
        for (int w = 0; w < LANES; w++) data[s][w*32+:32] = $urandom();
      end
      for (int s = 0; s < 2; s++) begin
        if (u_harness.pipe_r[s][6].valid && u_harness.pipe_r[s][6].load && |u_harness.hit_r[s][6])
          compared++;
      end
    end
    if (compared == 0) $display("TEST FAILED: no load read the tracked byte");
    else $display("TEST PASSED: tb_vmem_formal, %0d loads of the tracked byte compared", compared);
    $finish;
  end

endmodule
