// -----------------------------------------------------------------------------
// sys_mem_model.sv
// Memory port model with random grants and fixed latency
// -----------------------------------------------------------------------------

module sys_mem_model #(
    parameter int LINES   = 2048,
    parameter int LINE_B  = 32,
    parameter int LATENCY = 2,
    parameter int LINE_W  = $clog2(LINES)
) (
    input  logic                i_clk,
    input  logic                i_valid,
    input  logic                i_write,
    input  logic [  LINE_W-1:0] i_line,
    input  logic [8*LINE_B-1:0] i_wdata,
    input  logic [  LINE_B-1:0] i_wbe,
    input  int                  i_grant_percent,
    output logic                o_grant,
    output logic                o_rvalid,
    output logic [8*LINE_B-1:0] o_rdata,
    output logic [  LINE_B-1:0] o_rerror
);

  logic [         7:0] mem        [    LINES] [LINE_B];
  logic                bad        [    LINES] [LINE_B];
  logic                free;
  logic [   LATENCY:1] pipe_valid;
  logic [8*LINE_B-1:0] pipe_data  [1:LATENCY];
  logic [  LINE_B-1:0] pipe_error [1:LATENCY];
  int                  reads;
  int                  writes;

  initial begin
    free       = 1'b1;
    pipe_valid = '0;
    reads      = 0;
    writes     = 0;
  end

  assign o_grant = i_valid && free;

  // Grants are drawn away from the clock edge, so the DUT sees a stable value
  always @(negedge i_clk) free = ($urandom_range(1, 100) <= i_grant_percent);

  always @(posedge i_clk) begin
    pipe_valid <= {pipe_valid[LATENCY-1:1], 1'b0};
    for (int k = 2; k <= LATENCY; k++) begin
      pipe_data[k]  <= pipe_data[k-1];
      pipe_error[k] <= pipe_error[k-1];
    end

    if (o_grant && i_write) begin
      writes++;
      for (int b = 0; b < LINE_B; b++) begin
        if (i_wbe[b]) begin
          mem[i_line][b] <= i_wdata[8*b+:8];
          bad[i_line][b] <= 1'b0;
        end
      end
    end

    if (o_grant && !i_write) begin
      reads++;
      pipe_valid[1] <= 1'b1;
      for (int b = 0; b < LINE_B; b++) begin
        pipe_data[1][8*b+:8] <= mem[i_line][b];
        pipe_error[1][b]     <= bad[i_line][b];
      end
    end
  end

  // A request left waiting must come back unchanged
  logic                waiting;
  logic [         1:0] waiting_kind;
  logic [  LINE_W-1:0] waiting_line;
  logic [8*LINE_B-1:0] waiting_wdata;
  logic [  LINE_B-1:0] waiting_wbe;
  int                  held_errors;

  initial begin
    waiting     = 1'b0;
    held_errors = 0;
  end

  always @(posedge i_clk) begin
    if (waiting && (!i_valid || {1'b1, i_write} != waiting_kind || i_line != waiting_line
                    || i_wdata != waiting_wdata || i_wbe != waiting_wbe)) begin
      held_errors++;
      $display("ERROR %m: a request changed while it waited for its grant");
    end
    waiting       <= i_valid && !o_grant;
    waiting_kind  <= {1'b1, i_write};
    waiting_line  <= i_line;
    waiting_wdata <= i_wdata;
    waiting_wbe   <= i_wbe;
  end

  assign o_rvalid = pipe_valid[LATENCY];
  assign o_rdata  = o_rvalid ? pipe_data[LATENCY] : 'x;
  assign o_rerror = o_rvalid ? pipe_error[LATENCY] : '0;

  // Backdoor access for the testbench, which sets every byte before the run
  function automatic void poke(int line, int b, logic [7:0] value, logic error);
    mem[line][b] = value;
    bad[line][b] = error;
  endfunction

endmodule
