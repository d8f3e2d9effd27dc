// -----------------------------------------------------------------------------
// mvd_counters.sv
// Debug event counters with their register window
// -----------------------------------------------------------------------------

module mvd_counters
  import mvd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Events of the current cycle
    input logic                   i_su_issue,
    input logic                   i_seq_issue,
    input logic [HOLD_CAUSES-1:0] i_hold,
    input logic [            3:0] i_late_count,
    input logic [            1:0] i_dma_beats,

    // CSR bus
    input  csr_addr_t              i_csr_rd_addr,
    output logic      [WORD_W-1:0] o_csr_rd_data,
    input  csr_wr_t                i_csr_wr,

    // APB window
    input  apb_win_req_t i_apb_req,
    output apb_win_rsp_t o_apb_rsp
);

  localparam int WORDS = 16;
  localparam int WORD_INDEX_W = 4;
  localparam int CYCLE_W = 64;
  localparam int COUNT_W = 32;

  // Counters after the cycle counter, in window order
  localparam int EVENTS = 4 + HOLD_CAUSES;
  localparam int EV_ISSUE_SU = 0;
  localparam int EV_ISSUE_SEQ = 1;
  localparam int EV_HOLD = 2;
  localparam int EV_LATE = EV_HOLD + HOLD_CAUSES;
  localparam int EV_DMA = EV_LATE + 1;

  localparam int W_CTRL = int'(APB_CNT_CTRL) / 4 - int'(APB_CNT_BASE) / 4;
  localparam int W_CYCLE_LO = int'(APB_CNT_CYCLE_LO) / 4 - int'(APB_CNT_BASE) / 4;
  localparam int W_CYCLE_HI = int'(APB_CNT_CYCLE_HI) / 4 - int'(APB_CNT_BASE) / 4;
  localparam int W_FIRST_EVENT = int'(APB_CNT_ISSUE_SU) / 4 - int'(APB_CNT_BASE) / 4;

  localparam int CSR_PAGE_W = CSR_ADDR_W - WORD_INDEX_W;
  localparam logic [CSR_PAGE_W-1:0] CSR_PAGE = CSR_CNT_BASE[CSR_ADDR_W-1:WORD_INDEX_W];

  // ===========================================================================
  // Event registers
  // ===========================================================================

  // The events are registered before they are counted, so that no path of
  // another unit ends in an adder here. A count is one cycle behind its event.
  logic [3:0] event_count_r[EVENTS];
  logic [3:0] event_count  [EVENTS];

  always_comb begin
    event_count[EV_ISSUE_SU]  = 4'(i_su_issue);
    event_count[EV_ISSUE_SEQ] = 4'(i_seq_issue);
    for (int c = 0; c < HOLD_CAUSES; c++) event_count[EV_HOLD+c] = 4'(i_hold[c]);
    event_count[EV_LATE] = i_late_count;
    event_count[EV_DMA]  = 4'(i_dma_beats);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < EVENTS; e++) event_count_r[e] <= '0;
    end else begin
      for (int e = 0; e < EVENTS; e++) event_count_r[e] <= event_count[e];
    end
  end

  // ===========================================================================
  // Control writes
  // ===========================================================================

  logic core_ctrl;
  logic apb_ctrl;
  logic run_r;
  logic run_nxt;
  logic clear;

  assign core_ctrl = i_csr_wr.valid && i_csr_wr.addr == CSR_CNT_BASE + csr_addr_t'(W_CTRL);
  assign apb_ctrl = i_apb_req.sel && i_apb_req.write && i_apb_req.strb[0] &&
      i_apb_req.addr == APB_WIN_ADDR_W'(4 * W_CTRL);

  // The core's write wins over a bus write in the same cycle
  always_comb begin
    run_nxt = run_r;
    clear   = 1'b0;
    if (core_ctrl) begin
      run_nxt = i_csr_wr.data[CNT_CTRL_RUN];
      clear   = i_csr_wr.data[CNT_CTRL_CLEAR];
    end else if (apb_ctrl) begin
      run_nxt = i_apb_req.wdata[CNT_CTRL_RUN];
      clear   = i_apb_req.wdata[CNT_CTRL_CLEAR];
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic [CYCLE_W-1:0] cycle_r;
  logic               low_full;

  // The upper half counts on the carry of the lower, so that no stage holds
  // more than one 32-bit add
  assign low_full = &cycle_r[COUNT_W-1:0];
  logic [COUNT_W-1:0] count_r[EVENTS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r   <= 1'b1;
      cycle_r <= '0;
      for (int e = 0; e < EVENTS; e++) count_r[e] <= '0;
    end else begin
      run_r <= run_nxt;
      if (clear) begin
        cycle_r <= '0;
        for (int e = 0; e < EVENTS; e++) count_r[e] <= '0;
      end else if (run_r) begin
        cycle_r[COUNT_W-1:0]       <= cycle_r[COUNT_W-1:0] + COUNT_W'(1);
        cycle_r[CYCLE_W-1:COUNT_W] <= cycle_r[CYCLE_W-1:COUNT_W] + COUNT_W'(low_full);
        for (int e = 0; e < EVENTS; e++) count_r[e] <= count_r[e] + COUNT_W'(event_count_r[e]);
      end
    end
  end

  // ===========================================================================
  // Reads
  // ===========================================================================

  logic [WORD_W-1:0] view   [WORDS];
  logic [ WORDS-1:0] mapped;

  always_comb begin
    for (int w = 0; w < WORDS; w++) view[w] = '0;
    mapped                     = '0;
    view[W_CTRL][CNT_CTRL_RUN] = run_r;
    view[W_CYCLE_LO]           = cycle_r[WORD_W-1:0];
    view[W_CYCLE_HI]           = cycle_r[CYCLE_W-1:WORD_W];
    mapped[W_CTRL]             = 1'b1;
    mapped[W_CYCLE_LO]         = 1'b1;
    mapped[W_CYCLE_HI]         = 1'b1;
    for (int e = 0; e < EVENTS; e++) begin
      view[W_FIRST_EVENT+e]   = count_r[e];
      mapped[W_FIRST_EVENT+e] = 1'b1;
    end
  end

  logic [WORD_INDEX_W-1:0] apb_word;
  logic                    apb_mapped;

  assign apb_word = i_apb_req.addr[WORD_INDEX_W+1:2];
  assign apb_mapped = i_apb_req.addr[APB_WIN_ADDR_W-1:WORD_INDEX_W+2] == '0 && mapped[apb_word];

  assign o_apb_rsp.rdata = view[apb_word];
  assign o_apb_rsp.slverr = i_apb_req.sel && !apb_mapped;

  // A csrr of CTRL in the commit cycle of a csrw to it sees the written RUN,
  // as the core CSRs do
  logic              csr_ctrl_fwd;
  logic [WORD_W-1:0] ctrl_written;

  assign csr_ctrl_fwd = core_ctrl && i_csr_rd_addr == CSR_CNT_BASE + csr_addr_t'(W_CTRL);

  always_comb begin
    ctrl_written               = '0;
    ctrl_written[CNT_CTRL_RUN] = i_csr_wr.data[CNT_CTRL_RUN];
  end

  assign o_csr_rd_data = csr_ctrl_fwd ? ctrl_written :
      (i_csr_rd_addr[CSR_ADDR_W-1-:CSR_PAGE_W] == CSR_PAGE) ?
      view[i_csr_rd_addr[WORD_INDEX_W-1:0]] : '0;

  logic unused_inputs;
  assign unused_inputs = ^{i_apb_req.strb[3:1], i_apb_req.wdata[31:2], i_csr_wr.data[31:2]};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_events_known :
  assert property (!$isunknown({i_su_issue, i_seq_issue, i_hold, i_late_count, i_dma_beats}));

  a_late_bound :
  assert property (i_late_count <= 4'(TRIG_ENTRIES + 1));

  a_dma_beat_bound :
  assert property (i_dma_beats <= 2'd2);

endmodule
