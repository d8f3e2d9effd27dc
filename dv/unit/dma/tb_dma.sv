// -----------------------------------------------------------------------------
// tb_dma.sv
// Directed and random test of mvd_dma
// -----------------------------------------------------------------------------

module tb_dma;
  import mvd_pkg::*;

  localparam int TIMEOUT = 400_000;

  localparam logic [1:0] EP_AXI = 2'd0;
  localparam logic [1:0] EP_VMEM = 2'd1;
  localparam logic [1:0] EP_DMEM = 2'd2;

  localparam logic [9:0] R_SRC = 10'h000;
  localparam logic [9:0] R_DST = 10'h004;
  localparam logic [9:0] R_ACNT = 10'h008;
  localparam logic [9:0] R_BCNT = 10'h00C;
  localparam logic [9:0] R_CCNT = 10'h010;
  localparam logic [9:0] R_SRC_B = 10'h014;
  localparam logic [9:0] R_DST_B = 10'h018;
  localparam logic [9:0] R_SRC_C = 10'h01C;
  localparam logic [9:0] R_DST_C = 10'h020;
  localparam logic [9:0] R_CFG = 10'h024;
  localparam logic [9:0] R_CTRL = 10'h028;
  localparam logic [9:0] R_STATUS = 10'h02C;
  localparam logic [9:0] R_SUMMARY = 10'h200;

  typedef struct {
    int          ch;
    logic [31:0] src;
    logic [31:0] dst;
    logic [15:0] acnt;
    logic [15:0] bcnt;
    logic [15:0] ccnt;
    logic [31:0] src_b;
    logic [31:0] dst_b;
    logic [31:0] src_c;
    logic [31:0] dst_c;
    logic [1:0]  src_ep;
    logic [1:0]  dst_ep;
    logic        done_ie;
    logic        err_ie;
  } desc_t;

  logic                              clk;
  logic                              rst_n;
  int                                errors;
  int                                checks;
  longint                            cycle;

  csr_addr_t                         csr_rd_addr;
  logic         [        WORD_W-1:0] csr_rd_data;
  csr_wr_t                           csr_wr;
  apb_win_req_t                      apb_req;
  apb_win_rsp_t                      apb_rsp;
  logic                              done_event;
  logic                              error_event;
  logic         [               1:0] beats;
  longint                            beats_counted;
  longint                            handshakes;

  logic         [    AXI_M_ID_W-1:0] awid;
  logic         [    AXI_ADDR_W-1:0] awaddr;
  logic         [               7:0] awlen;
  logic         [               2:0] awsize;
  logic         [               1:0] awburst;
  logic                              awvalid;
  logic                              awready;
  logic         [  AXI_M_DATA_W-1:0] wdata;
  logic         [AXI_M_DATA_W/8-1:0] wstrb;
  logic                              wlast;
  logic                              wvalid;
  logic                              wready;
  logic         [    AXI_M_ID_W-1:0] bid;
  logic         [               1:0] bresp;
  logic                              bvalid;
  logic                              bready;
  logic         [    AXI_M_ID_W-1:0] arid;
  logic         [    AXI_ADDR_W-1:0] araddr;
  logic         [               7:0] arlen;
  logic         [               2:0] arsize;
  logic         [               1:0] arburst;
  logic                              arvalid;
  logic                              arready;
  logic         [    AXI_M_ID_W-1:0] rid;
  logic         [  AXI_M_DATA_W-1:0] rdata;
  logic         [               1:0] rresp;
  logic                              rlast;
  logic                              rvalid;
  logic                              rready;

  dmem_req_t                         dmem_req           [2];
  logic         [               1:0] dmem_grant;
  logic                              dmem_rvalid;
  logic         [   DMEM_LINE_W-1:0] dmem_rdata;
  vmem_req_t                         vmem_req;
  logic                              vmem_grant;
  logic                              vmem_rvalid;
  logic         [             511:0] vmem_rdata;
  logic         [              63:0] vmem_rerror;
  int                                vmem_grant_percent;
  int                                dmem_grant_percent;

  // Scoreboard: key is endpoint and beat address
  logic         [             255:0] expected           [longint];
  int                                done_events;
  int                                error_events;
  logic         [               7:0] done_seen;
  logic         [               7:0] error_seen;
  logic                              monitor_on;
  logic         [               7:0] cfg_done_ie;
  logic         [               7:0] cfg_err_ie;
  int                                held_ignored;

  // ===========================================================================
  // DUT and memories
  // ===========================================================================

  mvd_dma dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_csr_rd_addr(csr_rd_addr),
      .o_csr_rd_data(csr_rd_data),
      .i_csr_wr     (csr_wr),
      .i_apb_req    (apb_req),
      .o_apb_rsp    (apb_rsp),
      .o_done_event (done_event),
      .o_error_event(error_event),
      .o_beats      (beats),
      .o_m_awid     (awid),
      .o_m_awaddr   (awaddr),
      .o_m_awlen    (awlen),
      .o_m_awsize   (awsize),
      .o_m_awburst  (awburst),
      .o_m_awvalid  (awvalid),
      .i_m_awready  (awready),
      .o_m_wdata    (wdata),
      .o_m_wstrb    (wstrb),
      .o_m_wlast    (wlast),
      .o_m_wvalid   (wvalid),
      .i_m_wready   (wready),
      .i_m_bid      (bid),
      .i_m_bresp    (bresp),
      .i_m_bvalid   (bvalid),
      .o_m_bready   (bready),
      .o_m_arid     (arid),
      .o_m_araddr   (araddr),
      .o_m_arlen    (arlen),
      .o_m_arsize   (arsize),
      .o_m_arburst  (arburst),
      .o_m_arvalid  (arvalid),
      .i_m_arready  (arready),
      .i_m_rid      (rid),
      .i_m_rdata    (rdata),
      .i_m_rresp    (rresp),
      .i_m_rlast    (rlast),
      .i_m_rvalid   (rvalid),
      .o_m_rready   (rready),
      .o_dmem_req   (dmem_req),
      .i_dmem_grant (dmem_grant),
      .i_dmem_rvalid(dmem_rvalid),
      .i_dmem_rdata (dmem_rdata),
      .o_vmem_req   (vmem_req),
      .i_vmem_grant (vmem_grant),
      .i_vmem_rvalid(vmem_rvalid),
      .i_vmem_rdata (vmem_rdata),
      .i_vmem_rerror(vmem_rerror)
  );

  dma_axi_memory u_axi (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awid   (awid),
      .i_awaddr (awaddr),
      .i_awlen  (awlen),
      .i_awsize (awsize),
      .i_awburst(awburst),
      .i_awvalid(awvalid),
      .o_awready(awready),
      .i_wdata  (wdata),
      .i_wstrb  (wstrb),
      .i_wlast  (wlast),
      .i_wvalid (wvalid),
      .o_wready (wready),
      .o_bid    (bid),
      .o_bresp  (bresp),
      .o_bvalid (bvalid),
      .i_bready (bready),
      .i_arid   (arid),
      .i_araddr (araddr),
      .i_arlen  (arlen),
      .i_arsize (arsize),
      .i_arburst(arburst),
      .i_arvalid(arvalid),
      .o_arready(arready),
      .o_rid    (rid),
      .o_rdata  (rdata),
      .o_rresp  (rresp),
      .o_rlast  (rlast),
      .o_rvalid (rvalid),
      .i_rready (rready)
  );

  sys_mem_model #(
      .LINES  (4096),
      .LINE_B (64),
      .LATENCY(VMEM_RD_LATENCY)
  ) u_vmem (
      .i_clk          (clk),
      .i_valid        (vmem_req.valid),
      .i_write        (vmem_req.write),
      .i_line         (vmem_req.line),
      .i_wdata        (vmem_req.wdata),
      .i_wbe          (vmem_req.wbe),
      .i_grant_percent(vmem_grant_percent),
      .o_grant        (vmem_grant),
      .o_rvalid       (vmem_rvalid),
      .o_rdata        (vmem_rdata),
      .o_rerror       (vmem_rerror)
  );

  dma_dmem_model #(
      .LINES  (2048),
      .LINE_B (32),
      .LATENCY(DMEM_RD_LATENCY)
  ) u_dmem (
      .i_clk          (clk),
      .i_rd_valid     (dmem_req[0].valid),
      .i_rd_write     (dmem_req[0].write),
      .i_rd_line      (dmem_req[0].line),
      .o_rd_grant     (dmem_grant[0]),
      .i_wr_valid     (dmem_req[1].valid),
      .i_wr_write     (dmem_req[1].write),
      .i_wr_line      (dmem_req[1].line),
      .i_wr_data      (dmem_req[1].wdata),
      .i_wr_be        (dmem_req[1].wbe),
      .o_wr_grant     (dmem_grant[1]),
      .i_grant_percent(dmem_grant_percent),
      .o_rvalid       (dmem_rvalid),
      .o_rdata        (dmem_rdata)
  );

  // ===========================================================================
  // Clock, reset and reports
  // ===========================================================================

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > TIMEOUT) begin
      $display("ERROR: time-out at cycle %0d", cycle);
      $display("TEST FAILED: tb_dma, time-out");
      $finish;
    end
  end

  // Beat count output against the handshakes seen here
  always @(posedge clk) begin
    if (rst_n) begin
      beats_counted <= beats_counted + longint'(beats);
      handshakes    <= handshakes + longint'(rvalid && rready) + longint'(wvalid && wready);
    end
  end

  function automatic void report(string text);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic void check(logic condition, string text);
    checks++;
    if (!condition) report(text);
  endfunction

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // ===========================================================================
  // Event monitor
  // ===========================================================================

  // The summary register is read through the CSR port every cycle. A done
  // or error flag that rises must come with its event, and an event needs a
  // rising flag.
  always @(posedge clk) begin
    logic [7:0] done_now;
    logic [7:0] error_now;
    done_now  = csr_rd_data[15:8];
    error_now = csr_rd_data[23:16];
    if (!rst_n || !monitor_on) begin
      done_seen  <= done_now;
      error_seen <= error_now;
    end else begin
      if (done_event) done_events++;
      if (error_event) error_events++;
      if (done_event && (done_now & ~done_seen) == '0) begin
        report("done event without a rising DONE flag");
      end
      if (error_event && (error_now & ~error_seen) == '0) begin
        report("error event without a rising ERROR flag");
      end
      for (int ch = 0; ch < 8; ch++) begin
        if (done_now[ch] && !done_seen[ch] && cfg_done_ie[ch] && !done_event) begin
          report($sformatf("channel %0d DONE rose without the done event", ch));
        end
        if (error_now[ch] && !error_seen[ch] && cfg_err_ie[ch] && !error_event) begin
          report($sformatf("channel %0d ERROR rose without the error event", ch));
        end
      end
      done_seen  <= done_now;
      error_seen <= error_now;
    end
  end

  // ===========================================================================
  // Register access
  // ===========================================================================

  task automatic apb_access(input logic write, input logic [9:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [31:0] rdata, output logic slverr);
    @(negedge clk);
    apb_req.sel   = 1'b1;
    apb_req.write = write;
    apb_req.addr  = addr;
    apb_req.wdata = data;
    apb_req.strb  = strb;
    #1;
    rdata  = apb_rsp.rdata;
    slverr = apb_rsp.slverr;
    @(posedge clk);
    #1;
    apb_req = '0;
  endtask

  task automatic apb_write(logic [9:0] addr, logic [31:0] data);
    logic [31:0] rdata;
    logic        slverr;
    apb_access(1'b1, addr, data, 4'hF, rdata, slverr);
    check(!slverr, $sformatf("APB write of 0x%03h answered with an error", addr));
  endtask

  task automatic apb_read(logic [9:0] addr, output logic [31:0] data);
    logic slverr;
    apb_access(1'b0, addr, '0, 4'h0, data, slverr);
    check(!slverr, $sformatf("APB read of 0x%03h answered with an error", addr));
  endtask

  task automatic csr_write(logic [9:0] addr, logic [31:0] data);
    @(negedge clk);
    csr_wr.valid = 1'b1;
    csr_wr.addr  = CSR_DMA_BASE + csr_addr_t'(addr >> 2);
    csr_wr.data  = data;
    @(posedge clk);
    #1;
    csr_wr = '0;
  endtask

  task automatic csr_read(logic [9:0] addr, output logic [31:0] data);
    @(negedge clk);
    csr_rd_addr = CSR_DMA_BASE + csr_addr_t'(addr >> 2);
    #1;
    data        = csr_rd_data;
    csr_rd_addr = CSR_DMA_BASE + csr_addr_t'(R_SUMMARY >> 2);
  endtask

  // A csrw and a csrr of one register in one cycle
  task automatic csr_write_read(logic [9:0] addr, logic [31:0] data, output logic [31:0] rdata);
    @(negedge clk);
    csr_wr.valid = 1'b1;
    csr_wr.addr  = CSR_DMA_BASE + csr_addr_t'(addr >> 2);
    csr_wr.data  = data;
    csr_rd_addr  = CSR_DMA_BASE + csr_addr_t'(addr >> 2);
    #1;
    rdata = csr_rd_data;
    @(posedge clk);
    #1;
    csr_wr      = '0;
    csr_rd_addr = CSR_DMA_BASE + csr_addr_t'(R_SUMMARY >> 2);
  endtask

  function automatic logic [9:0] reg_of(int ch, logic [9:0] offset);
    return 10'(64 * ch) + offset;
  endfunction

  task automatic program_channel(desc_t d, logic use_csr);
    logic [ 9:0] base;
    logic [31:0] cfg;
    base              = reg_of(d.ch, 0);
    cfg               = {26'd0, d.err_ie, d.done_ie, d.dst_ep, d.src_ep};
    cfg_done_ie[d.ch] = d.done_ie;
    cfg_err_ie[d.ch]  = d.err_ie;
    if (use_csr) begin
      csr_write(base + R_SRC, d.src);
      csr_write(base + R_DST, d.dst);
      csr_write(base + R_ACNT, 32'(d.acnt));
      csr_write(base + R_BCNT, 32'(d.bcnt));
      csr_write(base + R_CCNT, 32'(d.ccnt));
      csr_write(base + R_SRC_B, d.src_b);
      csr_write(base + R_DST_B, d.dst_b);
      csr_write(base + R_SRC_C, d.src_c);
      csr_write(base + R_DST_C, d.dst_c);
      csr_write(base + R_CFG, cfg);
    end else begin
      apb_write(base + R_SRC, d.src);
      apb_write(base + R_DST, d.dst);
      apb_write(base + R_ACNT, 32'(d.acnt));
      apb_write(base + R_BCNT, 32'(d.bcnt));
      apb_write(base + R_CCNT, 32'(d.ccnt));
      apb_write(base + R_SRC_B, d.src_b);
      apb_write(base + R_DST_B, d.dst_b);
      apb_write(base + R_SRC_C, d.src_c);
      apb_write(base + R_DST_C, d.dst_c);
      apb_write(base + R_CFG, cfg);
    end
  endtask

  task automatic start(int ch, logic use_csr);
    if (use_csr) csr_write(reg_of(ch, R_CTRL), 32'h1);
    else apb_write(reg_of(ch, R_CTRL), 32'h1);
  endtask

  task automatic wait_idle(int ch, output logic [31:0] status);
    int polls;
    polls = 0;
    do begin
      repeat (20) @(posedge clk);
      apb_read(reg_of(ch, R_STATUS), status);
      polls++;
    end while (status[0] && polls < 20000);
    check(!status[0], $sformatf("channel %0d still busy", ch));
  endtask

  // ===========================================================================
  // Reference of the 3-D address sequence
  // ===========================================================================

  function automatic longint key_of(logic [1:0] ep, logic [31:0] addr);
    case (ep)
      EP_VMEM: return (longint'(1) << 40) | longint'(addr[17:5]);
      EP_DMEM: return (longint'(2) << 40) | longint'(addr[15:5]);
      default: return longint'(addr[31:5]);
    endcase
  endfunction

  function automatic logic [255:0] peek(logic [1:0] ep, logic [31:0] addr);
    logic [255:0] value;
    case (ep)
      EP_VMEM: begin
        for (int b = 0; b < 32; b++) value[8*b+:8] = u_vmem.mem[addr[17:6]][32*addr[5]+b];
      end
      EP_DMEM: begin
        for (int b = 0; b < 32; b++) value[8*b+:8] = u_dmem.mem[addr[15:5]][b];
      end
      default: value = u_axi.read_beat(addr);
    endcase
    return value;
  endfunction

  // Row r of frame f starts at base + f x frame stride + r x row stride
  function automatic void expect_transfer(desc_t d);
    for (int f = 0; f < int'(d.ccnt); f++) begin
      for (int r = 0; r < int'(d.bcnt); r++) begin
        logic [31:0] src_row;
        logic [31:0] dst_row;
        src_row = d.src + 32'(f) * d.src_c + 32'(r) * d.src_b;
        dst_row = d.dst + 32'(f) * d.dst_c + 32'(r) * d.dst_b;
        for (int a = 0; a < int'(d.acnt) / 32; a++) begin
          expected[key_of(d.dst_ep, dst_row+32'(32*a))] = peek(d.src_ep, src_row + 32'(32 * a));
        end
      end
    end
  endfunction

  function automatic void check_expected(string name);
    int mismatches;
    mismatches = 0;
    foreach (expected[key]) begin
      logic [ 1:0] ep;
      logic [31:0] addr;
      ep   = 2'(key >> 40);
      addr = {key[26:0], 5'd0};
      checks++;
      if (peek(ep, addr) != expected[key]) begin
        mismatches++;
        if (mismatches < 5) begin
          report($sformatf(
                 "%s: endpoint %0d beat 0x%08h holds %h, expected %h",
                 name,
                 ep,
                 addr,
                 peek(
                     ep, addr
                 ),
                 expected[key]
                 ));
        end
      end
    end
    if (mismatches != 0) report($sformatf("%s: %0d beats differ", name, mismatches));
    expected.delete();
  endfunction

  // ===========================================================================
  // Memory set-up
  // ===========================================================================

  task automatic fill_local();
    for (int line = 0; line < 4096; line++) begin
      for (int b = 0; b < 64; b++) u_vmem.poke(line, b, 8'($urandom), 1'b0);
    end
    for (int line = 0; line < 2048; line++) begin
      for (int b = 0; b < 32; b++) u_dmem.poke(line, b, 8'($urandom));
    end
  endtask

  task automatic set_timing(int ready, int valid, int latency, int grant);
    u_axi.ready_percent = ready;
    u_axi.valid_percent = valid;
    u_axi.max_latency   = latency;
    vmem_grant_percent  = grant;
    dmem_grant_percent  = grant;
  endtask

  function automatic desc_t make(int ch, logic [1:0] src_ep, logic [31:0] src, logic [1:0] dst_ep,
                                 logic [31:0] dst, int acnt, int bcnt, int ccnt);
    desc_t d;
    d.ch      = ch;
    d.src_ep  = src_ep;
    d.dst_ep  = dst_ep;
    d.src     = src;
    d.dst     = dst;
    d.acnt    = 16'(acnt);
    d.bcnt    = 16'(bcnt);
    d.ccnt    = 16'(ccnt);
    d.src_b   = 32'(acnt);
    d.dst_b   = 32'(acnt);
    d.src_c   = 32'(acnt * bcnt);
    d.dst_c   = 32'(acnt * bcnt);
    d.done_ie = 1'b1;
    d.err_ie  = 1'b1;
    return d;
  endfunction

  // Run a set of descriptors at once and check the result
  task automatic run(desc_t list[$], string name, logic use_csr);
    logic [31:0] status;
    foreach (list[n]) begin
      expect_transfer(list[n]);
      program_channel(list[n], use_csr);
    end
    foreach (list[n]) start(list[n].ch, use_csr);
    foreach (list[n]) begin
      wait_idle(list[n].ch, status);
      check(status[2:0] == 3'b010, $sformatf(
            "%s: channel %0d status 0x%0h, expected DONE", name, list[n].ch, status));
    end
    check_expected(name);
  endtask

  task automatic expect_error(int ch, logic [2:0] cause, string name);
    logic [31:0] status;
    wait_idle(ch, status);
    check(status[2:0] == 3'b100 && status[6:4] == cause, $sformatf(
          "%s: channel %0d status 0x%0h, expected ERROR cause %0d", name, ch, status, cause));
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  function automatic logic [31:0] base_of(logic [1:0] ep, int slot);
    case (ep)
      EP_VMEM: return 32'h0000_0000 + 32'(slot * 32'h4000);
      EP_DMEM: return 32'h0000_0000 + 32'(slot * 32'h1000);
      default: return 32'h1000_0000 + 32'(slot * 32'h0010_0000);
    endcase
  endfunction

  // Every pair of endpoints, 3-D, odd strides and a row across 4 KiB
  task automatic test_pairs();
    desc_t list [$];
    int    slot;
    slot = 0;
    for (int s = 0; s < 3; s++) begin
      for (int t = 0; t < 3; t++) begin
        desc_t d;
        d = make(slot % 8, 2'(s), base_of(2'(s), 2 * slot), 2'(t), base_of(2'(t), 2 * slot + 1), 96,
                 3, 2);
        d.src_b = 32'd160;
        d.dst_b = 32'd96 + 32'd64;
        d.src_c = 32'h220;
        d.dst_c = 32'h1E0;
        if (s == 0) d.src = d.src + 32'h0FC0;
        if (t == 0) d.dst = d.dst + 32'h0FA0;
        list.push_back(d);
        slot++;
        if (list.size() == 8 || slot == 9) begin
          run(list, "pairs", 1'b0);
          list.delete();
        end
      end
    end
  endtask

  // Random descriptors on all eight channels at once
  task automatic test_random(int rounds);
    for (int round = 0; round < rounds; round++) begin
      desc_t list[$];
      for (int ch = 0; ch < 8; ch++) begin
        desc_t       d;
        logic  [1:0] s;
        logic  [1:0] t;
        int          wide;
        s = 2'($urandom_range(0, 2));
        t = 2'($urandom_range(0, 2));

        // A DMEM block is 4 KiB, so transfers that touch the DMEM stay small
        wide = (s != EP_DMEM && t != EP_DMEM) ? 1 : 0;
        d = make(
            ch,
            s,
            base_of(
                s, 2 * ch
            ),
            t,
            base_of(
                t, 2 * ch + 1
            ),
            32 * $urandom_range(
                1, wide ? 20 : 8
            ),
            $urandom_range(
                1, wide ? 4 : 3
            ),
            $urandom_range(
                1, wide ? 3 : 2)
        );
        d.src_b = 32'(32 * $urandom_range(int'(d.acnt) / 32, int'(d.acnt) / 32 + 3));
        d.dst_b = 32'(32 * $urandom_range(int'(d.acnt) / 32, int'(d.acnt) / 32 + 3));
        d.src_c = d.src_b * 32'(d.bcnt) + 32'(32 * $urandom_range(0, 5));
        d.dst_c = d.dst_b * 32'(d.bcnt) + 32'(32 * $urandom_range(0, 5));
        d.src = d.src + 32'(32 * $urandom_range(0, wide ? 127 : 16));
        d.dst = d.dst + 32'(32 * $urandom_range(0, wide ? 127 : 16));
        list.push_back(d);
      end
      run(list, "random", 1'($urandom_range(0, 1)));
    end
  endtask

  // Negative strides walk down from the end of the block
  task automatic test_negative();
    desc_t list[$];
    desc_t d;
    d       = make(2, EP_AXI, 32'h2000_8000, EP_VMEM, 32'h0002_4000, 64, 4, 2);
    d.src_b = -32'sd128;
    d.src_c = -32'sd1024;
    d.dst_b = 32'd0;
    d.dst_c = 32'd64;
    list.push_back(d);
    d       = make(5, EP_DMEM, 32'h0000_F000, EP_AXI, 32'h2100_0000, 32, 5, 3);
    d.src_b = -32'sd32;
    d.dst_c = -32'sd4096;
    list.push_back(d);
    run(list, "negative strides", 1'b1);
  endtask

  // ACNT, BCNT and CCNT at their limits
  task automatic test_limits(logic long_counts);
    desc_t list[$];
    desc_t d;
    d = make(0, EP_AXI, 32'h3000_0000, EP_VMEM, 32'h0000_0000, 16'hFFE0, 1, 1);
    list.push_back(d);
    run(list, "ACNT limit", 1'b0);
    list.delete();
    d = make(1, EP_VMEM, 32'h0000_0000, EP_AXI, 32'h3100_0020, 16'hFFE0, 1, 1);
    list.push_back(d);
    run(list, "ACNT limit out", 1'b0);
    list.delete();
    if (long_counts) begin
      d       = make(3, EP_VMEM, 32'h0000_0040, EP_AXI, 32'h4000_0000, 32, 16'hFFFF, 1);
      d.src_b = 32'd32;
      d.dst_b = 32'd32;
      list.push_back(d);
      run(list, "BCNT limit", 1'b0);
      list.delete();
      d       = make(4, EP_AXI, 32'h5000_0000, EP_DMEM, 32'h0000_0000, 32, 1, 16'hFFFF);
      d.src_c = 32'd32;
      d.dst_c = 32'd96;
      list.push_back(d);
      run(list, "CCNT limit", 1'b0);
    end
  endtask

  // Every kind of invalid descriptor ends the channel with cause 4
  task automatic test_invalid();
    for (int kind = 0; kind < 12; kind++) begin
      desc_t d;
      d = make(kind % 8, EP_AXI, 32'h6000_0000, EP_VMEM, 32'h0001_0000, 64, 2, 2);
      case (kind)
        0:       d.acnt = 16'd0;
        1:       d.acnt = 16'd48;
        2:       d.bcnt = 16'd0;
        3:       d.ccnt = 16'd0;
        4:       d.src = d.src + 32'd4;
        5:       d.dst = d.dst + 32'd16;
        6:       d.src_b = 32'd72;
        7:       d.dst_b = 32'd8;
        8:       d.src_c = 32'd1;
        9:       d.dst_c = 32'd65;
        10:      d.src_ep = 2'd3;
        default: d.dst_ep = 2'd3;
      endcase
      program_channel(d, kind[0]);
      start(d.ch, kind[1]);
      expect_error(d.ch, DMA_CAUSE_INVALID, $sformatf("invalid descriptor %0d", kind));
    end
  endtask

  // AXI error responses and a VMEM parity error stop their channel only
  task automatic test_errors();
    logic  [255:0] slverr_row    [16];
    logic  [255:0] parity_row    [ 8];
    desc_t         good;
    desc_t         d;
    logic  [ 31:0] status;
    int            errors_before;
    errors_before     = error_events;
    u_axi.slverr_base = 32'h7000_0400;
    u_axi.slverr_end  = 32'h7000_0420;
    u_axi.decerr_base = 32'h7100_0200;
    u_axi.decerr_end  = 32'h7100_0220;

    good              = make(7, EP_AXI, 32'h7200_0000, EP_DMEM, 32'h0000_8000, 256, 4, 2);
    expect_transfer(good);
    program_channel(good, 1'b0);
    d = make(1, EP_AXI, 32'h7000_0000, EP_VMEM, 32'h0001_0000, 512, 4, 1);
    program_channel(d, 1'b0);
    d = make(2, EP_VMEM, 32'h0002_0000, EP_AXI, 32'h7100_0000, 512, 4, 1);
    program_channel(d, 1'b1);
    d        = make(3, EP_VMEM, 32'h0003_0000, EP_DMEM, 32'h0000_4000, 256, 2, 1);
    d.err_ie = 1'b0;
    program_channel(d, 1'b0);
    for (int b = 0; b < 64; b++) u_vmem.poke(12'h0C06, b, u_vmem.mem[12'h0C06][b], b == 37);

    // Destinations of the bursts whose reads fail, which must stay untouched
    for (int beat = 0; beat < 16; beat++) begin
      slverr_row[beat] = peek(EP_VMEM, 32'h0001_0400 + 32'(32 * beat));
    end
    for (int beat = 0; beat < 8; beat++) begin
      parity_row[beat] = peek(EP_DMEM, 32'h0000_4100 + 32'(32 * beat));
    end
    start(7, 1'b0);
    start(1, 1'b0);
    start(2, 1'b1);
    start(3, 1'b0);
    expect_error(1, DMA_CAUSE_SLVERR, "SLVERR");
    expect_error(2, DMA_CAUSE_DECERR, "DECERR");
    expect_error(3, DMA_CAUSE_PARITY, "parity");
    for (int beat = 0; beat < 16; beat++) begin
      check(peek(EP_VMEM, 32'h0001_0400 + 32'(32 * beat)) == slverr_row[beat],
            "a burst answered with SLVERR was written");
    end
    for (int beat = 0; beat < 8; beat++) begin
      check(peek(EP_DMEM, 32'h0000_4100 + 32'(32 * beat)) == parity_row[beat],
            "a burst with a parity error was written");
    end
    wait_idle(7, status);
    check(status[2:0] == 3'b010, "channel beside the errors did not finish");
    check_expected("beside errors");
    check(error_events == errors_before + 2, "error events are not one per enabled channel");

    // An error on the B response of the last burst ends the channel in the
    // cycle of its completion
    d = make(4, EP_VMEM, 32'h0003_8000, EP_AXI, 32'h7100_0200, 64, 1, 1);
    program_channel(d, 1'b0);
    start(4, 1'b1);
    expect_error(4, DMA_CAUSE_DECERR, "DECERR on the last B response");

    // A bad word read by the next transfer ends it too, and clearing ERROR
    // by writing 1 leaves cause 0
    u_axi.slverr_base = 32'hFFFF_FFFF;
    u_axi.slverr_end  = 32'hFFFF_FFFF;
    u_axi.decerr_base = 32'hFFFF_FFFF;
    u_axi.decerr_end  = 32'hFFFF_FFFF;
    for (int b = 0; b < 64; b++) u_vmem.poke(12'h0C06, b, u_vmem.mem[12'h0C06][b], 1'b0);
    apb_write(reg_of(1, R_STATUS), 32'h4);
    apb_read(reg_of(1, R_STATUS), status);
    check(status == 32'h0, "ERROR not cleared by writing 1");
  endtask

  // STOP ends a running channel with cause 5
  task automatic test_stop();
    desc_t d;
    d = make(6, EP_AXI, 32'h7800_0000, EP_VMEM, 32'h0001_0000, 1024, 64, 4);
    program_channel(d, 1'b0);
    start(6, 1'b0);
    repeat (200) @(posedge clk);
    apb_write(reg_of(6, R_CTRL), 32'h2);
    expect_error(6, DMA_CAUSE_STOPPED, "stop");
  endtask

  // Register rules: read back, SU and APB in one cycle, running channel
  task automatic test_registers();
    logic  [31:0] data;
    logic         slverr;
    desc_t        d;

    // Same register in one cycle: the csrw is kept
    @(negedge clk);
    csr_wr.valid  = 1'b1;
    csr_wr.addr   = CSR_DMA_BASE + csr_addr_t'(reg_of(3, R_SRC) >> 2);
    csr_wr.data   = 32'hAAAA_0000;
    apb_req.sel   = 1'b1;
    apb_req.write = 1'b1;
    apb_req.addr  = reg_of(3, R_SRC);
    apb_req.wdata = 32'h5555_0000;
    apb_req.strb  = 4'hF;
    @(posedge clk);
    #1;
    csr_wr  = '0;
    apb_req = '0;
    apb_read(reg_of(3, R_SRC), data);
    check(data == 32'hAAAA_0000, $sformatf("SU and APB write in one cycle kept 0x%08h", data));

    // Different registers in one cycle: both land
    @(negedge clk);
    csr_wr.valid  = 1'b1;
    csr_wr.addr   = CSR_DMA_BASE + csr_addr_t'(reg_of(3, R_DST) >> 2);
    csr_wr.data   = 32'h1234_5660;
    apb_req.sel   = 1'b1;
    apb_req.write = 1'b1;
    apb_req.addr  = reg_of(4, R_DST);
    apb_req.wdata = 32'h6543_2100;
    apb_req.strb  = 4'hF;
    @(posedge clk);
    #1;
    csr_wr  = '0;
    apb_req = '0;
    csr_read(reg_of(3, R_DST), data);
    check(data == 32'h1234_5660, "CSR write beside an APB write lost");
    csr_read(reg_of(4, R_DST), data);
    check(data == 32'h6543_2100, "APB write beside a CSR write lost");

    // Byte strobes
    apb_access(1'b1, reg_of(4, R_DST), 32'hFFFF_FFFF, 4'b0010, data, slverr);
    apb_read(reg_of(4, R_DST), data);
    check(data == 32'h6543_FF00, $sformatf("strobed write gave 0x%08h", data));

    // Undecoded offsets answer an error and read 0 through the CSR port
    apb_access(1'b0, reg_of(2, 10'h030), '0, 4'h0, data, slverr);
    check(slverr, "reserved channel word answered without an error");
    apb_access(1'b1, 10'h204, 32'h1, 4'hF, data, slverr);
    check(slverr, "undecoded window offset answered without an error");
    csr_read(10'h3FC, data);
    check(data == 32'h0, "undecoded CSR read is not zero");

    // A csrr in the commit cycle of a csrw to the same register sees it
    csr_write_read(reg_of(3, R_DST), 32'h1111_2220, data);
    check(data == 32'h1111_2220, $sformatf("same-cycle read of DST gave 0x%08h", data));
    csr_write_read(reg_of(3, R_ACNT), 32'hFFFF_0040, data);
    check(data == 32'h0000_0040, $sformatf("same-cycle read of ACNT gave 0x%08h", data));
    csr_write_read(reg_of(3, R_CFG), 32'hFFFF_FFFF, data);
    check(data == 32'h0000_003F, $sformatf("same-cycle read of CFG gave 0x%08h", data));
    csr_write_read(reg_of(3, R_CFG), 32'h0, data);
    check(data == 32'h0, $sformatf("same-cycle read of CFG gave 0x%08h", data));
    csr_write_read(reg_of(3, R_CTRL), 32'h2, data);
    check(data == 32'h0, $sformatf("same-cycle read of CTRL after a STOP gave 0x%08h", data));
    csr_write(reg_of(3, R_BCNT), 32'h0);
    csr_write_read(reg_of(3, R_CTRL), 32'h1, data);
    check(data == 32'h1, $sformatf("same-cycle read of CTRL after a START gave 0x%08h", data));
    wait_idle(3, data);
    check(data[2:0] == 3'b100 && data[6:4] == 3'd4, $sformatf(
          "START with BCNT 0 ended with STATUS 0x%08h", data));
    csr_write_read(reg_of(3, R_STATUS), 32'h0000_0004, data);
    check(data == 32'h0, $sformatf("same-cycle read of a cleared ERROR gave 0x%08h", data));

    // Writes to a running channel are ignored
    d = make(0, EP_AXI, 32'h7900_0000, EP_VMEM, 32'h0001_0000, 1024, 32, 1);
    program_channel(d, 1'b0);
    start(0, 1'b0);
    apb_write(reg_of(0, R_SRC), 32'h0000_0100);
    csr_write(reg_of(0, R_ACNT), 32'h0000_0040);
    apb_read(reg_of(0, R_SRC), data);
    check(data == 32'h7900_0000, "APB write to a running channel landed");
    apb_read(reg_of(0, R_ACNT), data);
    check(data == 32'h0000_0400, "CSR write to a running channel landed");
    apb_read(reg_of(0, R_CTRL), data);
    check(data[0], "CTRL does not read busy while running");
    csr_write_read(reg_of(0, R_BCNT), 32'h0000_0007, data);
    check(data == 32'h0000_0020, $sformatf("same-cycle read of a running BCNT gave 0x%08h", data));
    expect_transfer(d);
    wait_idle(0, data);
    check(data[2:0] == 3'b010, "channel written while running did not finish");
    csr_write_read(reg_of(0, R_STATUS), 32'h0000_0002, data);
    check(data[2:0] == 3'b000, $sformatf("same-cycle read of a cleared STATUS gave 0x%08h", data));
    check_expected("written while running");
  endtask

  // ===========================================================================
  // Cycle timing of single transfers
  // ===========================================================================

  // First cycle at or after timing_mark of each port event
  longint timing_mark;
  longint first_arvalid;
  longint first_r;
  longint first_awvalid;
  longint first_wvalid;
  longint first_b;
  longint first_dmem_read;
  longint first_dmem_write;
  longint first_done_event;
  longint first_error_event;

  task automatic clear_timing();
    timing_mark       = cycle;
    first_arvalid     = -1;
    first_r           = -1;
    first_awvalid     = -1;
    first_wvalid      = -1;
    first_b           = -1;
    first_dmem_read   = -1;
    first_dmem_write  = -1;
    first_done_event  = -1;
    first_error_event = -1;
  endtask

  function automatic void note(ref longint first, input logic seen);
    if (seen && first < 0 && cycle >= timing_mark) first = cycle;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      note(first_arvalid, arvalid);
      note(first_r, rvalid && rready);
      note(first_awvalid, awvalid);
      note(first_wvalid, wvalid);
      note(first_b, bvalid && bready);
      note(first_dmem_read, dmem_req[0].valid && dmem_grant[0]);
      note(first_dmem_write, dmem_req[1].valid && dmem_grant[1]);
      note(first_done_event, done_event);
      note(first_error_event, error_event);
    end
  end

  // SUMMARY, which the event monitor reads through the CSR port, is looked
  // at in every cycle from the current one until the channel's DONE or ERROR
  // reads 1. The first such cycle is returned once it has ended, with the
  // channel's STATUS.
  task automatic poll_every_cycle(int ch, output longint first_end, output logic [31:0] status);
    int          polls;
    logic [31:0] summary;
    polls = 0;
    do begin
      @(negedge clk);
      #1;
      summary   = csr_rd_data;
      first_end = cycle;
      polls++;
    end while (!summary[8+ch] && !summary[16+ch] && polls < 2000);
    @(posedge clk);
    #1;
    apb_read(reg_of(ch, R_STATUS), status);
  endtask

  function automatic void check_cycle(string what, longint seen, longint expected);
    check(seen == expected, $sformatf("%s in cycle %0d, expected %0d", what, seen, expected));
  endfunction

  // Cycles of the DMA datasheet's timing section, from a START that commits
  // in cycle c, with every AXI ready and every memory grant given
  task automatic test_timing();
    desc_t         d;
    longint        c;
    longint        end_cycle;
    logic   [31:0] status;
    set_timing(100, 100, 0, 100);

    // AXI to DMEM, one beat: ARVALID in c + 4, line write granted in r + 5,
    // DONE and the event in r + 7
    d = make(2, EP_AXI, 32'h7300_0000, EP_DMEM, 32'h0000_2000, 32, 1, 1);
    program_channel(d, 1'b1);
    @(negedge clk);
    clear_timing();
    c            = cycle;
    csr_wr.valid = 1'b1;
    csr_wr.addr  = CSR_DMA_BASE + csr_addr_t'(reg_of(2, R_CTRL) >> 2);
    csr_wr.data  = 32'h1;
    @(posedge clk);
    #1;
    csr_wr = '0;
    expect_transfer(d);
    poll_every_cycle(2, end_cycle, status);
    check(status[2:0] == 3'b010, $sformatf("AXI to DMEM ended with STATUS 0x%08h", status));
    check_cycle("AXI to DMEM: ARVALID", first_arvalid, c + 4);
    check_cycle("AXI to DMEM: line write grant", first_dmem_write, first_r + 5);
    check_cycle("AXI to DMEM: DONE", end_cycle, first_r + 7);
    check_cycle("AXI to DMEM: done event", first_done_event, first_r + 7);
    check_expected("timing AXI to DMEM");

    // DMEM to AXI, one beat: line read granted in g = c + 4, AWVALID in
    // g + 6, WVALID in g + 9, DONE and the event in b + 3
    d = make(2, EP_DMEM, 32'h0000_3000, EP_AXI, 32'h7400_0000, 32, 1, 1);
    program_channel(d, 1'b1);
    @(negedge clk);
    clear_timing();
    c            = cycle;
    csr_wr.valid = 1'b1;
    csr_wr.addr  = CSR_DMA_BASE + csr_addr_t'(reg_of(2, R_CTRL) >> 2);
    csr_wr.data  = 32'h1;
    @(posedge clk);
    #1;
    csr_wr = '0;
    expect_transfer(d);
    poll_every_cycle(2, end_cycle, status);
    check(status[2:0] == 3'b010, $sformatf("DMEM to AXI ended with STATUS 0x%08h", status));
    check_cycle("DMEM to AXI: line read grant", first_dmem_read, c + 4);
    check_cycle("DMEM to AXI: AWVALID", first_awvalid, first_dmem_read + 6);
    check_cycle("DMEM to AXI: WVALID", first_wvalid, first_dmem_read + 9);
    check_cycle("DMEM to AXI: DONE", end_cycle, first_b + 3);
    check_cycle("DMEM to AXI: done event", first_done_event, first_b + 3);
    check_expected("timing DMEM to AXI");

    // STOP in the check cycle ends the channel in c + 2, seen in c + 3
    d = make(2, EP_AXI, 32'h7300_0000, EP_DMEM, 32'h0000_2000, 32, 1, 1);
    program_channel(d, 1'b1);
    @(negedge clk);
    clear_timing();
    c            = cycle;
    csr_wr.valid = 1'b1;
    csr_wr.addr  = CSR_DMA_BASE + csr_addr_t'(reg_of(2, R_CTRL) >> 2);
    csr_wr.data  = 32'h1;
    @(negedge clk);
    csr_wr.data = 32'h2;
    @(posedge clk);
    #1;
    csr_wr = '0;
    poll_every_cycle(2, end_cycle, status);
    check(status[2:0] == 3'b100 && status[6:4] == 3'd5, $sformatf(
          "STOP in the check cycle ended with STATUS 0x%08h", status));
    check_cycle("STOP in the check cycle: ERROR", end_cycle, c + 3);
    check_cycle("STOP in the check cycle: error event", first_error_event, c + 3);
    check(first_arvalid < 0, "STOP in the check cycle: a burst was issued");
    csr_write(reg_of(2, R_STATUS), 32'h4);
  endtask

  // The in-flight limit is reached with slow responses and never passed
  task automatic test_inflight();
    desc_t list[$];
    set_timing(100, 100, 60, 100);
    u_axi.min_latency  = 40;
    u_axi.inflight_max = 0;
    for (int ch = 0; ch < 8; ch++) begin
      desc_t d;
      d = make(
          ch,
          ch < 4 ? EP_AXI : EP_VMEM,
          ch < 4 ? 32'h8000_0000 + 32'(ch * 32'h10000) : 32'(ch * 32'h4000),
          ch < 4 ? EP_VMEM : EP_AXI,
          ch < 4 ? 32'(ch * 32'h4000) : 32'h8100_0000 + 32'(ch * 32'h10000),
          1024,
          8,
          1
      );
      list.push_back(d);
    end
    run(list, "in flight", 1'b0);
    check(u_axi.inflight_max == DMA_INFLIGHT_MAX, $sformatf(
          "at most %0d bursts were in flight, expected %0d", u_axi.inflight_max, DMA_INFLIGHT_MAX));
    $display("bursts in flight at most: %0d", u_axi.inflight_max);
    u_axi.min_latency = 0;
  endtask

  // One beat a cycle in each direction with free banks and an AXI memory
  // that answers at once
  task automatic test_rate();
    desc_t list       [$];
    real   read_rate;
    real   write_rate;
    set_timing(100, 100, 0, 100);
    list.push_back(make(0, EP_AXI, 32'h9000_0000, EP_VMEM, 32'h0000_0000, 4096, 16, 1));
    list.push_back(make(1, EP_VMEM, 32'h0002_0000, EP_AXI, 32'h9100_0000, 4096, 16, 1));
    u_axi.clear_counts();
    run(list, "rate", 1'b0);
    read_rate = real'(u_axi.read_beats) / real'(u_axi.last_read_cycle - u_axi.first_read_cycle + 1);
    write_rate = real'(u_axi.write_beats) /
        real'(u_axi.last_write_cycle - u_axi.first_write_cycle + 1);
    $display("full rate: %0d read beats at %0.3f a cycle, %0d write beats at %0.3f a cycle",
             u_axi.read_beats, read_rate, u_axi.write_beats, write_rate);
    check(read_rate >= 0.98, "AXI to VMEM below one beat a cycle");
    check(write_rate >= 0.98, "VMEM to AXI below one beat a cycle");
  endtask

  // AXI to DMEM beside DMEM to AXI. Lines in different halves move one beat a
  // cycle each way, and lines in one half share its port.
  task automatic test_rate_dmem(logic same_half);
    desc_t list            [$];
    real   read_rate;
    real   write_rate;
    int    both_before;
    int    contests_before;
    string name;
    name = same_half ? "DMEM rate, one half" : "DMEM rate, two halves";
    set_timing(100, 100, 0, 100);
    list.push_back(make(
                   2, EP_AXI, 32'hB000_0000, EP_DMEM, same_half ? 32'h4000 : 32'h8000, 4096, 4, 1));
    list.push_back(make(3, EP_DMEM, 32'h0000_0000, EP_AXI, 32'hB100_0000, 4096, 4, 1));
    both_before     = u_dmem.both_grants;
    contests_before = u_dmem.contests;
    u_axi.clear_counts();
    run(list, name, 1'b0);
    read_rate = real'(u_axi.read_beats) / real'(u_axi.last_read_cycle - u_axi.first_read_cycle + 1);
    write_rate = real'(u_axi.write_beats) /
        real'(u_axi.last_write_cycle - u_axi.first_write_cycle + 1);
    $display("%s: %0d read beats at %0.3f a cycle, %0d write beats at %0.3f a cycle", name,
             u_axi.read_beats, read_rate, u_axi.write_beats, write_rate);
    $display("%s: %0d cycles with both DMEM ports granted, %0d contested grants", name,
             u_dmem.both_grants - both_before, u_dmem.contests - contests_before);
    if (same_half) begin
      longint first;
      longint last;
      real    total_rate;
      first = u_axi.first_read_cycle < u_axi.first_write_cycle ? u_axi.first_read_cycle :
          u_axi.first_write_cycle;
      last = u_axi.last_read_cycle > u_axi.last_write_cycle ? u_axi.last_read_cycle :
          u_axi.last_write_cycle;
      total_rate = real'(u_axi.read_beats + u_axi.write_beats) / real'(last - first + 1);
      $display("%s: %0.3f beats a cycle in total", name, total_rate);
      check(total_rate >= 0.9, "turns on one DMEM half left the half idle");
      check(write_rate >= 0.45, "the reader did not get its turns on the shared half");
    end else begin
      check(read_rate >= 0.98, "AXI to DMEM below one beat a cycle");
      check(write_rate >= 0.98, "DMEM to AXI below one beat a cycle");
    end
  endtask

  // A channel from AXI to AXI, share_ch, beside one-sided channels. The
  // monitor counts the bursts of every other channel of the AXI source class
  // between two of its own, and checks the bound of the credit hold.
  int                        share_ch;
  logic                      share_on;
  logic                      share_seen;
  int                        share_since   [DMA_CHANNELS];
  int                        share_most;
  int                        share_fit_run;
  int                        share_holds;
  longint                    share_end     [DMA_CHANNELS];
  longint                    share_last    [DMA_CHANNELS];
  logic   [DMA_CHANNELS-1:0] share_busy_r;

  initial share_on = 1'b0;

  always @(posedge clk) begin
    if (rst_n && share_on) begin
      // The holder is taken within 16 consecutive cycles in which it fits
      if (dut.hold_r && (dut.hold_ch_r & dut.eligible) != '0 &&
          (dut.hold_ch_r & dut.ch_grant) == '0) begin
        share_fit_run++;
        check(share_fit_run < 16, $sformatf(
              "cycle %0d: the credit holder fitted for %0d cycles and was not taken",
              cycle,
              share_fit_run
              ));
      end else begin
        share_fit_run = 0;
      end
      if (dut.hold_r && !$past(dut.hold_r)) share_holds++;

      if (dut.ch_grant[share_ch]) begin
        for (int ch = 0; ch < DMA_CHANNELS; ch++) begin
          if (share_seen && share_since[ch] > share_most) share_most = share_since[ch];
          share_since[ch] = 0;
        end
        share_seen = 1'b1;
      end
      for (int ch = 0; ch < DMA_CHANNELS; ch++) begin
        if (ch != share_ch && dut.ch_grant[ch] && dut.src_axi[ch]) share_since[ch]++;
        if (dut.ch_grant[ch]) share_last[ch] = cycle;
      end

      for (int ch = 0; ch < DMA_CHANNELS; ch++) begin
        if (share_busy_r[ch] && !dut.busy[ch]) share_end[ch] = cycle;
      end
      share_busy_r = dut.busy;
    end
  end

  task automatic test_credit_share();
    desc_t  list        [$];
    longint start_cycle;
    set_timing(100, 100, 40, 100);
    u_axi.min_latency = 20;
    list.push_back(make(0, EP_AXI, 32'hC000_0000, EP_AXI, 32'hC100_0000, 512, 16, 1));
    for (int ch = 1; ch < 4; ch++) begin
      list.push_back(make(
                     ch,
                     EP_AXI,
                     32'hC200_0000 + 32'(ch * 32'h10_0000),
                     EP_VMEM,
                     32'((ch - 1) * 32'h8000),
                     512,
                     64,
                     1
                     ));
    end
    for (int ch = 4; ch < DMA_CHANNELS; ch++) begin
      list.push_back(make(
                     ch,
                     EP_VMEM,
                     32'h2_0000 + 32'((ch - 4) * 32'h8000),
                     EP_AXI,
                     32'hC800_0000 + 32'(ch * 32'h10_0000),
                     512,
                     64,
                     1
                     ));
    end
    share_start(0);
    start_cycle = cycle;
    run(list, "credit share", 1'b0);
    share_on = 1'b0;
    $display("credit share: AXI to AXI ended after %0d cycles, one-sided channels after %0d to %0d",
             share_end[0] - start_cycle, share_end[1] - start_cycle, share_end[7] - start_cycle);
    $display("credit share: %0d holds, at most %0d bursts of one channel between two of AXI to AXI",
             share_holds, share_most);
    check(share_holds > 0, "the credits were never held");
    for (int ch = 1; ch < DMA_CHANNELS; ch++) begin
      check(share_end[0] < share_end[ch], $sformatf(
            "AXI to AXI ended after the one-sided channel %0d", ch));
    end
    check(share_most <= 2, $sformatf(
          "%0d bursts of one channel between two of the AXI to AXI channel", share_most));
    u_axi.min_latency = 0;
  endtask

  task automatic share_start(int ch);
    share_ch      = ch;
    share_seen    = 1'b0;
    share_most    = 0;
    share_fit_run = 0;
    share_holds   = 0;
    share_busy_r  = '0;
    foreach (share_since[other]) share_since[other] = 0;
    foreach (share_end[other]) share_end[other] = 0;
    foreach (share_last[other]) share_last[other] = 0;
    share_on = 1'b1;
  endtask

  // One-beat copies inside the DMEM on channel 0, AXI to VMEM on channel 1
  // and AXI to AXI on channel 7, with ARREADY high in one cycle in ten. The
  // two AXI readers fit only after an AR handshake, so each class keeps its
  // own pointer, and channel 7 alternates with channel 1.
  task automatic test_class_share();
    desc_t  list        [$];
    longint start_cycle;
    set_timing(10, 100, 4, 100);
    list.push_back(make(0, EP_DMEM, 32'h0000_0000, EP_DMEM, 32'h0000_8000, 32, 512, 1));
    list.push_back(make(1, EP_AXI, 32'hD000_0000, EP_VMEM, 32'h0001_0000, 512, 64, 1));
    list.push_back(make(7, EP_AXI, 32'hD100_0000, EP_AXI, 32'hD200_0000, 512, 16, 1));
    share_start(7);
    start_cycle = cycle;
    run(list, "class share", 1'b0);
    share_on = 1'b0;
    $display("class share: last bursts taken %0d cycles after the starts on channel 7, %0d on %s",
             share_last[7] - start_cycle, share_last[1] - start_cycle, "channel 1");
    $display("class share: at most %0d bursts of channel 1 between two of channel 7", share_most);
    check(share_last[7] < share_last[1],
          "the last burst of AXI to AXI was taken after AXI to VMEM");
    check(share_most <= 1, $sformatf("%0d bursts of channel 1 between two of channel 7", share_most
          ));
  endtask

  // Reset in the middle of traffic, then an access in the first cycle
  task automatic test_reset();
    desc_t        list        [$];
    int           held_before;
    logic  [31:0] data;
    logic         slverr;
    set_timing(70, 70, 8, 60);
    for (int ch = 0; ch < 8; ch++) begin
      desc_t d;
      d = make(
          ch,
          2'(ch % 3),
          base_of(
              2'(ch % 3), 2 * ch
          ),
          2'((ch + 1) % 3),
          base_of(
              2'((ch + 1) % 3), 2 * ch + 1
          ),
          512,
          8,
          2
      );
      program_channel(d, 1'b0);
    end
    for (int ch = 0; ch < 8; ch++) start(ch, 1'b0);
    repeat ($urandom_range(50, 400)) @(posedge clk);
    monitor_on  = 1'b0;
    held_before = u_vmem.held_errors + u_dmem.held_errors;
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    check(!rready && !bready && !arvalid && !awvalid && !wvalid, "manager port not quiet in reset");
    repeat (6) @(negedge clk);

    // A request cut by reset may change without its grant
    held_ignored += u_vmem.held_errors + u_dmem.held_errors - held_before;
    rst_n         = 1'b1;

    // First cycle after reset: an APB write and a read on the same cycle's
    // port, then a full transfer
    apb_req.sel   = 1'b1;
    apb_req.write = 1'b1;
    apb_req.addr  = reg_of(5, R_SRC);
    apb_req.wdata = 32'hA000_0000;
    apb_req.strb  = 4'hF;
    #1;
    check(!apb_rsp.slverr, "APB write in the first cycle after reset refused");
    @(posedge clk);
    #1;
    apb_req = '0;
    apb_read(reg_of(5, R_SRC), data);
    check(data == 32'hA000_0000, "APB write in the first cycle after reset lost");
    apb_read(R_SUMMARY, data);
    check(data == 32'h0, $sformatf("summary 0x%08h after reset, expected 0", data));
    apb_access(1'b0, reg_of(1, R_CFG), '0, 4'h0, data, slverr);
    check(data == 32'h0, "descriptor not cleared by reset");
    monitor_on = 1'b1;
    set_timing(80, 80, 4, 80);
    list.push_back(make(5, EP_AXI, 32'hA000_0000, EP_DMEM, 32'h0000_2000, 256, 2, 2));
    list.push_back(make(6, EP_VMEM, 32'h0001_8000, EP_AXI, 32'hA100_0000, 256, 2, 2));
    run(list, "after reset", 1'b0);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    logic long_counts;
    errors       = 0;
    checks       = 0;
    cycle        = 0;
    rst_n        = 1'b0;
    monitor_on   = 1'b1;
    held_ignored = 0;
    done_events  = 0;
    error_events = 0;
    cfg_done_ie  = '0;
    cfg_err_ie   = '0;
    csr_wr       = '0;
    apb_req      = '0;
    csr_rd_addr  = CSR_DMA_BASE + csr_addr_t'(R_SUMMARY >> 2);
    long_counts  = !$test$plusargs("short");
    set_timing(60, 60, 12, 50);
    fill_local();
    apply_reset(5);

    test_registers();
    test_pairs();
    test_negative();
    test_invalid();
    test_errors();
    test_stop();
    test_timing();
    set_timing(40, 50, 30, 30);
    test_random(6);
    set_timing(90, 90, 3, 90);
    test_random(4);
    test_inflight();
    test_credit_share();
    test_class_share();
    test_rate();
    test_rate_dmem(1'b0);
    test_rate_dmem(1'b1);
    set_timing(100, 100, 0, 100);
    test_limits(long_counts);
    test_reset();

    check(done_events > 0 && error_events > 0, "no done or error events seen");
    check(beats_counted == handshakes && handshakes > 0, $sformatf(
          "beat output counted %0d, the port moved %0d", beats_counted, handshakes));
    check(u_axi.protocol_errors == 0, "AXI protocol errors");
    check(u_dmem.both_grants > 0 && u_dmem.contests > 0,
          "the DMEM ports were never granted together or never met on one half");
    errors += u_axi.protocol_errors + u_vmem.held_errors + u_dmem.held_errors - held_ignored;
    $display("memory requests cut by reset: %0d", held_ignored);
    $display("cycles %0d, done events %0d, error events %0d", cycle, done_events, error_events);
    if (errors == 0) $display("TEST PASSED: tb_dma, %0d checks", checks);
    else $display("TEST FAILED: tb_dma, %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
