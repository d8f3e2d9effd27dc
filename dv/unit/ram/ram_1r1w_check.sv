// -----------------------------------------------------------------------------
// ram_1r1w_check.sv
// Random read/write check of one mvd_ram_1r1w configuration
// -----------------------------------------------------------------------------

module ram_1r1w_check #(
    parameter int DEPTH       = 128,
    parameter int WIDTH       = 64,
    parameter bit FORCE_FLOPS = 1'b0,
    parameter bit EXP_FLOPS   = 1'b1,
    parameter int EXP_M_DEPTH = 0,
    parameter int EXP_M_WIDTH = 0,
    parameter int EXP_ROWS    = 0,
    parameter int EXP_COLS    = 0,
    parameter int OPS         = 3000
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors,
    output int   o_checks
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;

  mvd_ram_1r1w #(
      .DEPTH      (DEPTH),
      .WIDTH      (WIDTH),
      .FORCE_FLOPS(FORCE_FLOPS)
  ) dut (
      .i_clk  (i_clk),
      .i_we   (we),
      .i_waddr(waddr),
      .i_wdata(wdata),
      .i_re   (re),
      .i_raddr(raddr),
      .o_rdata(rdata)
  );

  // ---------------------------------------------------------------------------
  // Reference
  // ---------------------------------------------------------------------------

  logic [WIDTH-1:0] shadow       [DEPTH];
  logic [WIDTH-1:0] expected;
  bit               expect_valid;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  task automatic report(string what);
    o_errors++;
    if (o_errors <= 5) begin
      $error("ram_1r1w %0dx%0d: %s (time %0t)", DEPTH, WIDTH, what, $time);
    end
  endtask

  // Compare the word read on the previous edge, or the held word when there
  // was no read, then offer the next pair of operations. A read of the word
  // written on the same edge is undefined and never offered.
  task automatic step(bit next_we, logic [ADDR_W-1:0] next_waddr, bit next_re,
                      logic [ADDR_W-1:0] next_raddr);
    @(negedge i_clk);
    if (expect_valid) begin
      o_checks++;
      if (rdata !== expected) begin
        report($sformatf("read %h, expected %h", rdata, expected));
      end
    end

    we    = next_we;
    waddr = next_waddr;
    wdata = random_word();
    re    = next_re;
    raddr = next_raddr;

    if (next_re) begin
      expected     = shadow[next_raddr];
      expect_valid = 1'b1;
    end
    if (next_we) shadow[next_waddr] = wdata;
  endtask

  // ---------------------------------------------------------------------------
  // Structure
  // ---------------------------------------------------------------------------

  task automatic check_structure();
    o_checks++;
    if (dut.USE_FLOPS != EXP_FLOPS) report("flop or macro choice differs");
    if (!EXP_FLOPS) begin
      o_checks++;
      if (dut.M_DEPTH != EXP_M_DEPTH || dut.M_WIDTH != EXP_M_WIDTH) begin
        report($sformatf(
               "macro %0dx%0d, expected %0dx%0d", dut.M_DEPTH, dut.M_WIDTH, EXP_M_DEPTH, EXP_M_WIDTH
               ));
      end
      o_checks++;
      if (dut.ROWS != EXP_ROWS || dut.COLS != EXP_COLS) begin
        report($sformatf("tiling %0dx%0d, expected %0dx%0d", dut.ROWS, dut.COLS, EXP_ROWS, EXP_COLS
               ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  initial begin
    o_done       = 1'b0;
    o_errors     = 0;
    o_checks     = 0;
    expect_valid = 1'b0;
    we           = 1'b0;
    waddr        = '0;
    wdata        = '0;
    re           = 1'b0;
    raddr        = '0;

    check_structure();

    // A word never written reads as unknown in a four-state simulator
    if ($test$plusargs("four_state")) begin
      step(1'b0, '0, 1'b1, '0);
      expect_valid = 1'b0;
      @(negedge i_clk);
      o_checks++;
      if (!$isunknown(rdata)) report($sformatf("unwritten word read as %h", rdata));
    end

    // Fill, with each word read back two cycles behind its write
    for (int word = 0; word < DEPTH + 2; word++) begin
      step(word < DEPTH, ADDR_W'(word), word >= 2, ADDR_W'(word - 2));
    end

    // Random reads and writes on both ports at once
    for (int op = 0; op < OPS; op++) begin
      bit                next_we;
      bit                next_re;
      logic [ADDR_W-1:0] next_waddr;
      logic [ADDR_W-1:0] next_raddr;
      next_we    = ($urandom_range(0, 2) != 0);
      next_re    = ($urandom_range(0, 2) != 0);
      next_waddr = ADDR_W'($urandom_range(0, DEPTH - 1));
      next_raddr = ADDR_W'($urandom_range(0, DEPTH - 1));
      if (next_we && next_re && next_waddr == next_raddr) next_we = 1'b0;
      step(next_we, next_waddr, next_re, next_raddr);
    end

    step(1'b0, '0, 1'b0, '0);
    o_done = 1'b1;
  end

endmodule
