// -----------------------------------------------------------------------------
// mvd_srf.sv
// Scalar registers and predicates with bypass
// -----------------------------------------------------------------------------

// Bypass sources are ordered youngest first, and the commit writes follow
// them as the oldest sources. Within one age the order is the write priority
// of the programming model, so a reader sees the value that commit will keep.
module mvd_srf
  import mvd_pkg::*;
#(
    parameter  int NUM_RD   = 13,
    parameter  int NUM_BYP  = 14,
    parameter  int NUM_WR   = 8,
    parameter  int NUM_PBYP = 6,
    parameter  int NUM_PWR  = 2,
    localparam int NUM_SRC  = NUM_BYP + NUM_WR,
    localparam int NUM_PSRC = NUM_PBYP + NUM_PWR
) (
    input logic i_clk,
    input logic i_rst_n,

    // Commit writes, highest priority first
    input logic                  i_wr_valid[NUM_WR],
    input logic [SREG_IDX_W-1:0] i_wr_idx  [NUM_WR],
    input logic [    WORD_W-1:0] i_wr_data [NUM_WR],

    // Results in flight, youngest first
    input logic                  i_byp_valid[NUM_BYP],
    input logic [SREG_IDX_W-1:0] i_byp_idx  [NUM_BYP],
    input logic [    WORD_W-1:0] i_byp_data [NUM_BYP],

    input  logic [SREG_IDX_W-1:0] i_rd_idx [NUM_RD],
    output logic [    WORD_W-1:0] o_rd_data[NUM_RD],

    // Predicate writes and results in flight
    input logic                  i_pwr_valid [ NUM_PWR],
    input logic [PRED_IDX_W-1:0] i_pwr_idx   [ NUM_PWR],
    input logic                  i_pwr_value [ NUM_PWR],
    input logic                  i_pbyp_valid[NUM_PBYP],
    input logic [PRED_IDX_W-1:0] i_pbyp_idx  [NUM_PBYP],
    input logic                  i_pbyp_value[NUM_PBYP],

    output logic [PRED_COUNT-1:0] o_pred,

    output trace_srf_t  o_trace_srf [ NUM_WR],
    output trace_pred_t o_trace_pred[NUM_PWR]
);

  logic [    WORD_W-1:0] regs_r    [SREG_COUNT];
  logic [PRED_COUNT-1:1] pred_r;
  logic [PRED_COUNT-1:1] pred_nxt;

  logic                  src_valid [   NUM_SRC];
  logic [SREG_IDX_W-1:0] src_idx   [   NUM_SRC];
  logic [    WORD_W-1:0] src_data  [   NUM_SRC];
  logic                  psrc_valid[  NUM_PSRC];
  logic [PRED_IDX_W-1:0] psrc_idx  [  NUM_PSRC];
  logic                  psrc_value[  NUM_PSRC];

  // ---------------------------------------------------------------------------
  // Source list
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int s = 0; s < NUM_BYP; s++) begin
      src_valid[s] = i_byp_valid[s];
      src_idx[s]   = i_byp_idx[s];
      src_data[s]  = i_byp_data[s];
    end
    for (int w = 0; w < NUM_WR; w++) begin
      src_valid[NUM_BYP+w] = i_wr_valid[w];
      src_idx[NUM_BYP+w]   = i_wr_idx[w];
      src_data[NUM_BYP+w]  = i_wr_data[w];
    end

    for (int s = 0; s < NUM_PBYP; s++) begin
      psrc_valid[s] = i_pbyp_valid[s];
      psrc_idx[s]   = i_pbyp_idx[s];
      psrc_value[s] = i_pbyp_value[s];
    end
    for (int w = 0; w < NUM_PWR; w++) begin
      psrc_valid[NUM_PBYP+w] = i_pwr_valid[w];
      psrc_idx[NUM_PBYP+w]   = i_pwr_idx[w];
      psrc_value[NUM_PBYP+w] = i_pwr_value[w];
    end
  end

  // ---------------------------------------------------------------------------
  // Register read with bypass
  // ---------------------------------------------------------------------------

  // The first matching source is picked by a one-hot select and an AND-OR
  // mux, which keeps the bypass a few gates deep for 22 sources. The zero
  // register and the register file are folded into the same select, so that
  // a late result passes one AND-OR and no further mux.
  for (genvar port = 0; port < NUM_RD; port++) begin : g_read
    logic               nonzero;
    logic [NUM_SRC-1:0] hit;
    logic [NUM_SRC-1:0] first;
    logic               reg_sel;
    logic [ WORD_W-1:0] rd_data;

    always_comb begin
      nonzero = (i_rd_idx[port] != '0);
      for (int s = 0; s < NUM_SRC; s++) begin
        hit[s] = src_valid[s] && (src_idx[s] == i_rd_idx[port]);
      end
      first   = hit & (~hit + 1'b1) & {NUM_SRC{nonzero}};
      reg_sel = nonzero && (hit == '0);
      rd_data = {WORD_W{reg_sel}} & regs_r[i_rd_idx[port]];
      for (int s = 0; s < NUM_SRC; s++) begin
        rd_data = rd_data | ({WORD_W{first[s]}} & src_data[s]);
      end
      o_rd_data[port] = rd_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Register write
  // ---------------------------------------------------------------------------

  // Ports are applied from the lowest priority up, so the last assignment to a
  // register is the one that the programming model keeps.
  always_ff @(posedge i_clk) begin
    for (int w = NUM_WR - 1; w >= 0; w--) begin
      if (i_wr_valid[w] && (i_wr_idx[w] != '0)) regs_r[i_wr_idx[w]] <= i_wr_data[w];
    end
  end

  // ---------------------------------------------------------------------------
  // Predicates
  // ---------------------------------------------------------------------------

  always_comb begin
    pred_nxt = pred_r;
    for (int w = NUM_PWR - 1; w >= 0; w--) begin
      if (i_pwr_valid[w] && (i_pwr_idx[w] != '0)) pred_nxt[i_pwr_idx[w]] = i_pwr_value[w];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pred_r <= '0;
    else pred_r <= pred_nxt;
  end

  always_comb begin
    o_pred[0] = 1'b1;
    for (int p = 1; p < PRED_COUNT; p++) begin
      o_pred[p] = pred_r[p];
      for (int s = NUM_PSRC - 1; s >= 0; s--) begin
        if (psrc_valid[s] && (psrc_idx[s] == PRED_IDX_W'(p))) o_pred[p] = psrc_value[s];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Trace
  // ---------------------------------------------------------------------------

  // A write that loses to a higher-priority port in the same cycle is not
  // traced, so the trace carries the value that the register keeps.
  always_comb begin
    for (int w = 0; w < NUM_WR; w++) begin
      o_trace_srf[w].valid = i_wr_valid[w] && (i_wr_idx[w] != '0);
      o_trace_srf[w].idx   = i_wr_idx[w];
      o_trace_srf[w].data  = i_wr_data[w];
      for (int q = 0; q < w; q++) begin
        if (i_wr_valid[q] && (i_wr_idx[q] == i_wr_idx[w])) o_trace_srf[w].valid = 1'b0;
      end
    end

    for (int w = 0; w < NUM_PWR; w++) begin
      o_trace_pred[w].valid = i_pwr_valid[w] && (i_pwr_idx[w] != '0);
      o_trace_pred[w].idx   = i_pwr_idx[w];
      o_trace_pred[w].value = i_pwr_value[w];
      for (int q = 0; q < w; q++) begin
        if (i_pwr_valid[q] && (i_pwr_idx[q] == i_pwr_idx[w])) o_trace_pred[w].valid = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  for (genvar w = 0; w < NUM_WR; w++) begin : g_wr_known
    a_wr_valid_known :
    assert property (!$isunknown(i_wr_valid[w]));

    a_wr_idx_known :
    assert property (i_wr_valid[w] |-> !$isunknown(i_wr_idx[w]));
  end

  for (genvar w = 0; w < NUM_PWR; w++) begin : g_pwr_known
    a_pwr_valid_known :
    assert property (!$isunknown(i_pwr_valid[w]));

    a_pwr_known :
    assert property (i_pwr_valid[w] |-> !$isunknown({i_pwr_idx[w], i_pwr_value[w]}));
  end

  a_pred_reset_value :
  assert property ($rose(i_rst_n) |-> pred_r == '0);

  a_p0_reads_one :
  assert property (o_pred[0]);

endmodule
