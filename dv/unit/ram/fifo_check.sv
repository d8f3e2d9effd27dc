// -----------------------------------------------------------------------------
// fifo_check.sv
// Ordering, flow control and throughput check of one mvd_fifo
// -----------------------------------------------------------------------------

module fifo_check #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 16,
    parameter int OPS   = 4000
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors,
    output int   o_checks
);

  logic             rst_n;
  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;

  mvd_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .o_ready(in_ready),
      .i_data (in_data),
      .o_valid(out_valid),
      .i_ready(out_ready),
      .o_data (out_data)
  );

  // ---------------------------------------------------------------------------
  // Reference
  // ---------------------------------------------------------------------------

  logic [WIDTH-1:0] queue     [$];
  int               transfers;

  task automatic report(string what);
    o_errors++;
    if (o_errors <= 5) begin
      $error("fifo depth %0d: %s (time %0t)", DEPTH, what, $time);
    end
  endtask

  // Sample both sides just before the edge, update the reference, then drive
  // the next cycle's offer. A refused offer is held unchanged.
  task automatic cycle(int valid_percent, int ready_percent);
    bit push;
    bit pop;
    @(negedge i_clk);
    push = in_valid && in_ready;
    pop  = out_valid && out_ready;

    o_checks++;
    if (in_ready !== (queue.size() < DEPTH)) begin
      report($sformatf("o_ready %b with %0d entries", in_ready, queue.size()));
    end
    o_checks++;
    if (out_valid !== (queue.size() > 0)) begin
      report($sformatf("o_valid %b with %0d entries", out_valid, queue.size()));
    end
    if (out_valid && queue.size() > 0) begin
      o_checks++;
      if (out_data !== queue[0]) report($sformatf("head %h, expected %h", out_data, queue[0]));
    end

    @(posedge i_clk);
    if (pop && queue.size() > 0) begin
      void'(queue.pop_front());
      transfers++;
    end
    if (push) queue.push_back(in_data);

    #1;
    if (!in_valid || push) begin
      in_valid = ($urandom_range(1, 100) <= valid_percent);
      in_data  = WIDTH'($urandom());
    end
    out_ready = ($urandom_range(1, 100) <= ready_percent);
  endtask

  task automatic reset_fifo();
    rst_n     = 1'b0;
    in_valid  = 1'b0;
    out_ready = 1'b0;
    repeat (2) @(negedge i_clk);
    queue.delete();
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  initial begin
    o_done    = 1'b0;
    o_errors  = 0;
    o_checks  = 0;
    transfers = 0;
    in_data   = '0;

    reset_fifo();

    // Random traffic at three fill pressures
    for (int op = 0; op < OPS; op++) cycle(60, 60);
    for (int op = 0; op < OPS / 2; op++) cycle(90, 30);
    for (int op = 0; op < OPS / 2; op++) cycle(30, 90);

    // Reset while holding entries
    for (int op = 0; op < 2 * DEPTH; op++) cycle(100, 0);
    reset_fifo();
    cycle(0, 0);

    // Streaming: a full-rate source and sink move one entry a cycle, except
    // a FIFO of one entry, which moves one every two cycles
    transfers = 0;
    for (int op = 0; op < 200; op++) cycle(100, 100);
    o_checks++;
    if (DEPTH > 1 && transfers < 195) report($sformatf("%0d transfers in 200 cycles", transfers));
    if (DEPTH == 1 && transfers < 99) report($sformatf("%0d transfers in 200 cycles", transfers));

    // Drain
    for (int op = 0; op < DEPTH + 2; op++) cycle(0, 100);
    o_checks++;
    if (queue.size() != 0) report($sformatf("%0d entries left after draining", queue.size()));

    o_done = 1'b1;
  end

endmodule
