// -----------------------------------------------------------------------------
// tb_counters.sv
// Random test of the debug counters
// -----------------------------------------------------------------------------

module tb_counters;
  import mvd_pkg::*;

  localparam int EVENTS = 4 + HOLD_CAUSES;
  localparam int WORDS = 16;

  logic                           clk;
  logic                           rst_n;
  logic                           su_issue;
  logic                           seq_issue;
  logic         [HOLD_CAUSES-1:0] hold;
  logic         [            3:0] late_count;
  logic         [            1:0] dma_beats;
  csr_addr_t                      csr_rd_addr;
  logic         [           31:0] csr_rd_data;
  csr_wr_t                        csr_wr;
  apb_win_req_t                   apb_req;
  apb_win_rsp_t                   apb_rsp;

  mvd_counters dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_su_issue   (su_issue),
      .i_seq_issue  (seq_issue),
      .i_hold       (hold),
      .i_late_count (late_count),
      .i_dma_beats  (dma_beats),
      .i_csr_rd_addr(csr_rd_addr),
      .o_csr_rd_data(csr_rd_data),
      .i_csr_wr     (csr_wr),
      .i_apb_req    (apb_req),
      .o_apb_rsp    (apb_rsp)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Reference, from the register map
  // ===========================================================================

  logic          ref_run;
  logic   [63:0] ref_cycle;
  logic   [31:0] ref_count   [EVENTS];
  int            ref_pending [EVENTS];
  longint        cycle;
  int            errors;
  int            checks;
  int            n_conflicts;
  int            n_clears;
  int            n_stopped;
  int            n_carries;

  function automatic void expect_eq(string what, logic [63:0] actual, logic [63:0] expected);
    checks++;
    if (actual !== expected) begin
      errors++;
      if (errors < 30)
        $display("ERROR cycle %0d: %s: %h, expected %h", cycle, what, actual, expected);
    end
  endfunction

  function automatic logic [31:0] ref_word(int word);
    if (word == 0) return 32'(ref_run);
    if (word == 2) return ref_cycle[31:0];
    if (word == 3) return ref_cycle[63:32];
    if (word >= 4 && word < 4 + EVENTS) return ref_count[word-4];
    return '0;
  endfunction

  function automatic logic word_mapped(int word);
    return word == 0 || (word >= 2 && word < 4 + EVENTS);
  endfunction

  task automatic ref_reset();
    ref_run   = 1'b1;
    ref_cycle = '0;
    for (int e = 0; e < EVENTS; e++) begin
      ref_count[e]   = '0;
      ref_pending[e] = 0;
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  int unsigned cycles;

  initial begin
    int   events_now[EVENTS];
    int   word;
    logic core_ctrl;
    logic apb_ctrl;

    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    {errors, checks, n_conflicts, n_clears, n_stopped, n_carries} = '0;
    cycle                                                         = 0;
    rst_n                                                         = 1'b0;
    {su_issue, seq_issue, hold, late_count, dma_beats}            = '0;
    csr_wr                                                        = '0;
    apb_req                                                       = '0;
    csr_rd_addr                                                   = '0;
    ref_reset();
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;

    for (int k = 0; k < int'(cycles); k++) begin
      // Reset in the middle of the run
      if (k == int'(cycles) / 2) begin
        rst_n = 1'b0;
        @(posedge clk);
        #1;
        rst_n = 1'b1;
        ref_reset();
      end

      // Bring the cycle count close to the carry into its upper half
      if (k == int'(cycles) / 4) begin
        dut.cycle_r = 64'h0000_0001_FFFF_FFF0;
        ref_cycle   = 64'h0000_0001_FFFF_FFF0;
      end

      su_issue   = $urandom_range(0, 1);
      seq_issue  = $urandom_range(0, 1);
      hold       = HOLD_CAUSES'($urandom);
      late_count = 4'($urandom_range(0, 9));
      dma_beats  = 2'($urandom_range(0, 2));

      csr_wr     = '0;
      if ($urandom_range(0, 40) == 0) begin
        csr_wr.valid = 1'b1;
        csr_wr.addr  = CSR_CNT_BASE + 12'($urandom_range(0, 1));
        csr_wr.data  = 32'($urandom_range(0, 3));
      end
      apb_req = '0;
      if ($urandom_range(0, 3) == 0) begin
        apb_req.sel   = 1'b1;
        apb_req.write = $urandom_range(0, 12) == 0;
        apb_req.addr  = 10'(4 * $urandom_range(0, WORDS - 1));
        apb_req.wdata = 32'($urandom_range(0, 3));
        apb_req.strb  = apb_req.write ? 4'($urandom_range(0, 15)) : 4'h0;
        if (csr_wr.valid && $urandom_range(0, 1) == 0) begin
          apb_req.write = 1'b1;
          apb_req.addr  = '0;
          apb_req.strb  = 4'h1;
        end
      end
      csr_rd_addr = $urandom_range(0, 3) == 0 ? 12'($urandom) :
          CSR_CNT_BASE + 12'($urandom_range(0, WORDS - 1));

      // Checks of this cycle
      #2;
      // A csrw of CTRL in this cycle is seen by a read of CTRL
      if (csr_wr.valid && csr_wr.addr == CSR_CNT_BASE && csr_rd_addr == CSR_CNT_BASE) begin
        expect_eq($sformatf("CSR read %h", csr_rd_addr), csr_rd_data, {31'd0, csr_wr.data[0]});
      end else begin
        expect_eq($sformatf("CSR read %h", csr_rd_addr), csr_rd_data,
                  csr_rd_addr[11:4] == 8'h30 ? ref_word(int'(csr_rd_addr[3:0])) : 32'd0);
      end
      if (apb_req.sel) begin
        word = int'(apb_req.addr[9:2]);
        expect_eq($sformatf("pslverr of word %0d", word), apb_rsp.slverr, !word_mapped(word));
        if (!apb_req.write && word_mapped(word)) begin
          expect_eq($sformatf("APB read of word %0d", word), apb_rsp.rdata, ref_word(word));
        end
      end

      @(posedge clk);

      // Counts use the events of the previous cycle
      events_now[0] = su_issue;
      events_now[1] = seq_issue;
      for (int c = 0; c < HOLD_CAUSES; c++) events_now[2+c] = hold[c];
      events_now[2+HOLD_CAUSES] = late_count;
      events_now[3+HOLD_CAUSES] = dma_beats;

      core_ctrl = csr_wr.valid && csr_wr.addr == CSR_CNT_BASE;
      apb_ctrl = apb_req.sel && apb_req.write && apb_req.addr == '0 && apb_req.strb[0];
      if (core_ctrl && apb_ctrl) n_conflicts++;
      if ((core_ctrl && csr_wr.data[1]) || (!core_ctrl && apb_ctrl && apb_req.wdata[1])) begin
        n_clears++;
        ref_cycle = '0;
        for (int e = 0; e < EVENTS; e++) ref_count[e] = '0;
      end else if (ref_run) begin
        if (ref_cycle[31:0] == 32'hFFFF_FFFF) n_carries++;
        ref_cycle++;
        for (int e = 0; e < EVENTS; e++) ref_count[e] += 32'(ref_pending[e]);
      end
      if (!ref_run) n_stopped++;
      if (core_ctrl) ref_run = csr_wr.data[0];
      else if (apb_ctrl) ref_run = apb_req.wdata[0];
      for (int e = 0; e < EVENTS; e++) ref_pending[e] = events_now[e];
      cycle++;
      #1;
    end

    $display("conflicts %0d, clears %0d, stopped cycles %0d", n_conflicts, n_clears, n_stopped);
    expect_eq("conflicts reached", n_conflicts >= 5, 1);
    expect_eq("clears reached", n_clears >= 5, 1);
    expect_eq("stopped cycles reached", n_stopped >= 100, 1);
    expect_eq("carries reached", n_carries >= 1, 1);
    if (errors == 0) $display("TEST PASSED: tb_counters, %0d checks", checks);
    else $display("TEST FAILED: tb_counters, %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
