// -----------------------------------------------------------------------------
// dma_dmem_model.sv
// DMEM with a DMA read port and write port
// -----------------------------------------------------------------------------

// Each half is free in a cycle with the given chance, as if the core and the
// store buffer left it idle. A free half serves one DMA port, and a read and
// a write that meet on one half take turns.
module dma_dmem_model #(
    parameter int LINES   = 2048,
    parameter int LINE_B  = 32,
    parameter int LATENCY = 3,
    parameter int LINE_W  = $clog2(LINES)
) (
    input  logic                i_clk,
    input  logic                i_rd_valid,
    input  logic                i_rd_write,
    input  logic [  LINE_W-1:0] i_rd_line,
    output logic                o_rd_grant,
    input  logic                i_wr_valid,
    input  logic                i_wr_write,
    input  logic [  LINE_W-1:0] i_wr_line,
    input  logic [8*LINE_B-1:0] i_wr_data,
    input  logic [  LINE_B-1:0] i_wr_be,
    output logic                o_wr_grant,
    input  int                  i_grant_percent,
    output logic                o_rvalid,
    output logic [8*LINE_B-1:0] o_rdata
);

  logic [         7:0] mem             [    LINES] [LINE_B];
  logic [         1:0] free;
  logic                turn_write;
  logic                contest;
  logic [   LATENCY:1] pipe_valid;
  logic [8*LINE_B-1:0] pipe_data       [1:LATENCY];
  int                  reads;
  int                  writes;
  int                  both_grants;
  int                  contests;
  int                  held_errors;

  // Hold check state
  logic                rd_waiting;
  logic [  LINE_W-1:0] rd_waiting_line;
  logic                wr_waiting;
  logic [  LINE_W-1:0] wr_waiting_line;
  logic [8*LINE_B-1:0] wr_waiting_data;
  logic [  LINE_B-1:0] wr_waiting_be;

  initial begin
    free        = '1;
    turn_write  = 1'b0;
    pipe_valid  = '0;
    reads       = 0;
    writes      = 0;
    both_grants = 0;
    contests    = 0;
    held_errors = 0;
    rd_waiting  = 1'b0;
    wr_waiting  = 1'b0;
  end

  // ===========================================================================
  // Grants
  // ===========================================================================

  assign contest = i_rd_valid && i_wr_valid && i_rd_line[LINE_W-1] == i_wr_line[LINE_W-1];

  always_comb begin
    o_rd_grant = i_rd_valid && free[i_rd_line[LINE_W-1]] && !(contest && turn_write);
    o_wr_grant = i_wr_valid && free[i_wr_line[LINE_W-1]] && !(contest && !turn_write);
  end

  // Free halves are drawn away from the clock edge, so the DUT sees stable grants
  always @(negedge i_clk) begin
    for (int h = 0; h < 2; h++) free[h] = ($urandom_range(1, 100) <= i_grant_percent);
  end

  // ===========================================================================
  // Array and read pipeline
  // ===========================================================================

  always @(posedge i_clk) begin
    pipe_valid <= {pipe_valid[LATENCY-1:1], 1'b0};
    for (int k = 2; k <= LATENCY; k++) pipe_data[k] <= pipe_data[k-1];

    if (contest && (o_rd_grant || o_wr_grant)) begin
      contests++;
      turn_write <= o_rd_grant;
    end
    if (o_rd_grant && o_wr_grant) both_grants++;

    if (o_wr_grant) begin
      writes++;
      if (!i_wr_write) begin
        held_errors++;
        $display("ERROR %m: a request on the write port does not write");
      end
      for (int b = 0; b < LINE_B; b++) begin
        if (i_wr_be[b]) mem[i_wr_line][b] <= i_wr_data[8*b+:8];
      end
    end

    if (o_rd_grant) begin
      reads++;
      if (i_rd_write) begin
        held_errors++;
        $display("ERROR %m: a request on the read port writes");
      end
      pipe_valid[1] <= 1'b1;
      for (int b = 0; b < LINE_B; b++) pipe_data[1][8*b+:8] <= mem[i_rd_line][b];
    end
  end

  assign o_rvalid = pipe_valid[LATENCY];
  assign o_rdata  = o_rvalid ? pipe_data[LATENCY] : 'x;

  // ===========================================================================
  // Hold check
  // ===========================================================================

  // A request left waiting must come back unchanged
  always @(posedge i_clk) begin
    if (rd_waiting && (!i_rd_valid || i_rd_line != rd_waiting_line)) begin
      held_errors++;
      $display("ERROR %m: a read request changed while it waited for its grant");
    end
    if (wr_waiting && (!i_wr_valid || i_wr_line != wr_waiting_line ||
                       i_wr_data != wr_waiting_data || i_wr_be != wr_waiting_be)) begin
      held_errors++;
      $display("ERROR %m: a write request changed while it waited for its grant");
    end
    rd_waiting      <= i_rd_valid && !o_rd_grant;
    rd_waiting_line <= i_rd_line;
    wr_waiting      <= i_wr_valid && !o_wr_grant;
    wr_waiting_line <= i_wr_line;
    wr_waiting_data <= i_wr_data;
    wr_waiting_be   <= i_wr_be;
  end

  // Back door for the testbench, which sets every byte before the run
  function automatic void poke(int line, int b, logic [7:0] value);
    mem[line][b] = value;
  endfunction

endmodule
