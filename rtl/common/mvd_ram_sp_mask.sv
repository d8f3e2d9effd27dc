// -----------------------------------------------------------------------------
// mvd_ram_sp_mask.sv
// Single-port RAM with bit write mask over fakeregfile macros
// -----------------------------------------------------------------------------

// Read data appears on o_rdata in the cycle after a read and holds through
// idle cycles and writes. Each access uses either the read or the write port
// of the register file macros, never both, and a write changes only the bits
// set in i_wmask.
module mvd_ram_sp_mask
  import mvd_ram_pkg::*;
#(
    parameter  int DEPTH       = 1024,
    parameter  int WIDTH       = 576,
    parameter  bit FORCE_FLOPS = 1'b0,
    localparam int ADDR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wmask,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // ---------------------------------------------------------------------------
  // Tiling
  // ---------------------------------------------------------------------------

  localparam bit REGFILE = 1'b1;
  localparam bit USE_FLOPS = FORCE_FLOPS || (DEPTH * WIDTH <= FLOP_LIMIT_BITS);
  localparam int MACRO = best_macro(REGFILE, DEPTH, WIDTH);
  localparam int M_DEPTH = macro_field(REGFILE, MACRO, FIELD_DEPTH);
  localparam int M_WIDTH = macro_field(REGFILE, MACRO, FIELD_WIDTH);
  localparam int M_ADDR_W = $clog2(M_DEPTH);
  localparam int ROWS = (DEPTH + M_DEPTH - 1) / M_DEPTH;
  localparam int COLS = (WIDTH + M_WIDTH - 1) / M_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int LOW_W = (ADDR_W < M_ADDR_W) ? ADDR_W : M_ADDR_W;

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  // Flop array
  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem_r   [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) mem_r[i_addr] <= (mem_r[i_addr] & ~i_wmask) | (i_wdata & i_wmask);
      if (i_en && !i_we) rdata_r <= mem_r[i_addr];
    end

    assign o_rdata = rdata_r;
  end else begin : g_macros
    // Macro tiling
    logic [COLS*M_WIDTH-1:0] wdata_pad;
    logic [COLS*M_WIDTH-1:0] wmask_pad;
    logic [COLS*M_WIDTH-1:0] rdata_row    [ROWS];
    logic [    M_ADDR_W-1:0] macro_addr;
    logic [        ROWS-1:0] row_we;
    logic [        ROWS-1:0] row_re;
    logic [COLS*M_WIDTH-1:0] unused_rdata;

    // Zero-extend data, mask and address to the macro grid
    always_comb begin
      wdata_pad             = '0;
      wdata_pad[WIDTH-1:0]  = i_wdata;
      wmask_pad             = '0;
      wmask_pad[WIDTH-1:0]  = i_wmask;
      macro_addr            = '0;
      macro_addr[LOW_W-1:0] = i_addr[LOW_W-1:0];
    end

    if (ROWS == 1) begin : g_one_row
      assign row_we       = i_en && i_we;
      assign row_re       = i_en && !i_we;
      assign o_rdata      = rdata_row[0][WIDTH-1:0];
      assign unused_rdata = rdata_row[0];
    end else begin : g_rows
      logic [       ROW_W-1:0] row;
      logic [        ROWS-1:0] row_read_r;
      logic [COLS*M_WIDTH-1:0] rdata_sel;

      assign row = i_addr[ADDR_W-1:M_ADDR_W];

      for (genvar r = 0; r < ROWS; r++) begin : g_enable
        assign row_we[r] = i_en && i_we && (row == ROW_W'(r));
        assign row_re[r] = i_en && !i_we && (row == ROW_W'(r));
      end

      // The read mux takes a one-hot row select from a register, so the
      // macro data pass one AND-OR level. The select steers data only and is
      // loaded on every read, so it needs no reset.
      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) row_read_r <= row_re;
      end

      always_comb begin
        rdata_sel = '0;
        for (int r = 0; r < ROWS; r++) begin
          rdata_sel = rdata_sel | ({(COLS * M_WIDTH) {row_read_r[r]}} & rdata_row[r]);
        end
      end

      assign o_rdata      = rdata_sel[WIDTH-1:0];
      assign unused_rdata = rdata_sel;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        mvd_ram_1r1w_tile #(
            .DEPTH(M_DEPTH),
            .WIDTH(M_WIDTH)
        ) u_tile (
            .i_clk  (i_clk),
            .i_we   (row_we[r]),
            .i_waddr(macro_addr),
            .i_wdata(wdata_pad[c*M_WIDTH+:M_WIDTH]),
            .i_wmask(wmask_pad[c*M_WIDTH+:M_WIDTH]),
            .i_re   (row_re[r]),
            .i_raddr(macro_addr),
            .o_rdata(rdata_row[r][c*M_WIDTH+:M_WIDTH])
        );
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // The wrapper has no reset, so the enable check starts once the enable has
  // been known for a cycle.
  a_en_known :
  assert property (@(posedge i_clk) !$isunknown($past(i_en)) |-> !$isunknown(i_en));

  a_access_known :
  assert property (@(posedge i_clk) i_en |-> !$isunknown({i_we, i_addr}));

  a_mask_known :
  assert property (@(posedge i_clk) i_en && i_we |-> !$isunknown(i_wmask));

  if (DEPTH < 2 ** ADDR_W) begin : g_range
    a_addr_range :
    assert property (@(posedge i_clk) i_en |-> i_addr < ADDR_W'(DEPTH));
  end

endmodule
