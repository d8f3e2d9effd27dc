// -----------------------------------------------------------------------------
// tb_axi_sub.sv
// Random and directed test of mvd_axi_sub
// -----------------------------------------------------------------------------

module tb_axi_sub;
  import mvd_pkg::*;

  localparam int MAX_CYCLES = 400_000;
  localparam int EPOCHS = 12;
  localparam int BURSTS_PER_EPOCH = 60;

  localparam logic [31:0] IMEM_END = 32'h0001_0000;
  localparam logic [31:0] DMEM_END = 32'h0002_0000;
  localparam logic [31:0] VMEM_END = 32'h0008_0000;
  localparam logic [31:0] TMEM_END = 32'h0008_1000;

  typedef enum int {
    REG_NONE,
    REG_IMEM,
    REG_DMEM,
    REG_VMEM,
    REG_TMEM
  } region_e;

  typedef struct {
    logic [3:0]  id;
    logic [31:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
  } burst_t;

  typedef struct {
    logic [63:0] data;
    logic [7:0]  strb;
    logic        last;
  } wbeat_t;

  typedef struct {
    logic [3:0]  id;
    logic [1:0]  resp;
    logic [63:0] data;
    logic [7:0]  lanes;
    logic        last;
    logic [31:0] addr;
  } rbeat_t;

  typedef struct {
    logic [3:0] id;
    logic [1:0] resp;
  } bresp_t;

  logic                         clk;
  logic                         rst_n;
  int                           errors;
  int                           checks;
  longint                       cycle;

  logic      [  AXI_S_ID_W-1:0] awid;
  logic      [  AXI_ADDR_W-1:0] awaddr;
  logic      [             7:0] awlen;
  logic      [             2:0] awsize;
  logic      [             1:0] awburst;
  logic                         awvalid;
  logic                         awready;
  logic      [AXI_S_DATA_W-1:0] wdata;
  logic      [             7:0] wstrb;
  logic                         wlast;
  logic                         wvalid;
  logic                         wready;
  logic      [  AXI_S_ID_W-1:0] bid;
  logic      [             1:0] bresp;
  logic                         bvalid;
  logic                         bready;
  logic      [  AXI_S_ID_W-1:0] arid;
  logic      [  AXI_ADDR_W-1:0] araddr;
  logic      [             7:0] arlen;
  logic      [             2:0] arsize;
  logic      [             1:0] arburst;
  logic                         arvalid;
  logic                         arready;
  logic      [  AXI_S_ID_W-1:0] rid;
  logic      [AXI_S_DATA_W-1:0] rdata;
  logic      [             1:0] rresp;
  logic                         rlast;
  logic                         rvalid;
  logic                         rready;

  imem_req_t                    imem_req;
  dmem_req_t                    dmem_req;
  vmem_req_t                    vmem_req;
  tmem_req_t                    tmem_req;
  logic                         imem_grant;
  logic                         dmem_grant;
  logic                         vmem_grant;
  logic                         tmem_grant;
  logic                         imem_rvalid;
  logic                         dmem_rvalid;
  logic                         vmem_rvalid;
  logic                         tmem_rvalid;
  logic      [    PACKET_W-1:0] imem_rdata;
  logic      [ DMEM_LINE_W-1:0] dmem_rdata;
  logic      [           511:0] vmem_rdata;
  logic      [            63:0] vmem_rerror;
  logic      [  TEMPLATE_W-1:0] tmem_rdata;
  logic                         tmem_present;
  int                           grant_percent;
  int                           rready_percent;
  int                           bready_percent;
  int                           valid_percent;

  // ===========================================================================
  // DUT and memories
  // ===========================================================================

  mvd_axi_sub dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_s_awid      (awid),
      .i_s_awaddr    (awaddr),
      .i_s_awlen     (awlen),
      .i_s_awsize    (awsize),
      .i_s_awburst   (awburst),
      .i_s_awvalid   (awvalid),
      .o_s_awready   (awready),
      .i_s_wdata     (wdata),
      .i_s_wstrb     (wstrb),
      .i_s_wlast     (wlast),
      .i_s_wvalid    (wvalid),
      .o_s_wready    (wready),
      .o_s_bid       (bid),
      .o_s_bresp     (bresp),
      .o_s_bvalid    (bvalid),
      .i_s_bready    (bready),
      .i_s_arid      (arid),
      .i_s_araddr    (araddr),
      .i_s_arlen     (arlen),
      .i_s_arsize    (arsize),
      .i_s_arburst   (arburst),
      .i_s_arvalid   (arvalid),
      .o_s_arready   (arready),
      .o_s_rid       (rid),
      .o_s_rdata     (rdata),
      .o_s_rresp     (rresp),
      .o_s_rlast     (rlast),
      .o_s_rvalid    (rvalid),
      .i_s_rready    (rready),
      .o_imem_req    (imem_req),
      .i_imem_grant  (imem_grant),
      .i_imem_rvalid (imem_rvalid),
      .i_imem_rdata  (imem_rdata),
      .o_dmem_req    (dmem_req),
      .i_dmem_grant  (dmem_grant),
      .i_dmem_rvalid (dmem_rvalid),
      .i_dmem_rdata  (dmem_rdata),
      .o_vmem_req    (vmem_req),
      .i_vmem_grant  (vmem_grant),
      .i_vmem_rvalid (vmem_rvalid),
      .i_vmem_rdata  (vmem_rdata),
      .i_vmem_rerror (vmem_rerror),
      .i_tmem_present(tmem_present),
      .o_tmem_req    (tmem_req),
      .i_tmem_grant  (tmem_grant),
      .i_tmem_rvalid (tmem_rvalid),
      .i_tmem_rdata  (tmem_rdata)
  );

  logic [31:0] imem_rerror_unused;
  logic [31:0] dmem_rerror_unused;
  logic [47:0] tmem_rerror_unused;

  sys_mem_model #(
      .LINES  (IMEM_PACKETS),
      .LINE_B (32),
      .LATENCY(IMEM_RD_LATENCY)
  ) u_imem (
      .i_clk          (clk),
      .i_valid        (imem_req.valid),
      .i_write        (imem_req.write),
      .i_line         (imem_req.packet),
      .i_wdata        (imem_req.wdata),
      .i_wbe          (imem_req.wbe),
      .i_grant_percent(grant_percent),
      .o_grant        (imem_grant),
      .o_rvalid       (imem_rvalid),
      .o_rdata        (imem_rdata),
      .o_rerror       (imem_rerror_unused)
  );

  sys_mem_model #(
      .LINES  (2048),
      .LINE_B (32),
      .LATENCY(DMEM_RD_LATENCY)
  ) u_dmem (
      .i_clk          (clk),
      .i_valid        (dmem_req.valid),
      .i_write        (dmem_req.write),
      .i_line         (dmem_req.line),
      .i_wdata        (dmem_req.wdata),
      .i_wbe          (dmem_req.wbe),
      .i_grant_percent(grant_percent),
      .o_grant        (dmem_grant),
      .o_rvalid       (dmem_rvalid),
      .o_rdata        (dmem_rdata),
      .o_rerror       (dmem_rerror_unused)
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
      .i_grant_percent(grant_percent),
      .o_grant        (vmem_grant),
      .o_rvalid       (vmem_rvalid),
      .o_rdata        (vmem_rdata),
      .o_rerror       (vmem_rerror)
  );

  sys_mem_model #(
      .LINES  (TEMPLATE_COUNT),
      .LINE_B (TEMPLATE_W / 8),
      .LATENCY(TMEM_RD_LATENCY)
  ) u_tmem (
      .i_clk          (clk),
      .i_valid        (tmem_req.valid),
      .i_write        (tmem_req.write),
      .i_line         (tmem_req.index),
      .i_wdata        (tmem_req.wdata),
      .i_wbe          (tmem_req.wbe),
      .i_grant_percent(grant_percent),
      .o_grant        (tmem_grant),
      .o_rvalid       (tmem_rvalid),
      .o_rdata        (tmem_rdata),
      .o_rerror       (tmem_rerror_unused)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    cycle = 0;
    wait (cycle >= MAX_CYCLES);
    $display("TEST FAILED: tb_axi_sub, cycle watchdog at %0d cycles", cycle);
    $finish;
  end

  function automatic void report(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // ===========================================================================
  // Reference memory
  // ===========================================================================

  logic [7:0] ref_mem[logic [31:0]];
  bit         ref_bad[logic [31:0]];

  function automatic logic [7:0] init_byte(logic [31:0] addr);
    logic [31:0] h = addr * 32'h9E37_79B1;
    return h[23:16] ^ h[7:0];
  endfunction

  function automatic region_e region_of(logic [32:0] addr);
    if (addr < 33'(IMEM_END)) return REG_IMEM;
    if (addr >= 33'(AXI_DMEM_BASE) && addr < 33'(DMEM_END)) return REG_DMEM;
    if (addr >= 33'(AXI_VMEM_BASE) && addr < 33'(VMEM_END)) return REG_VMEM;
    if (addr >= 33'(AXI_TMEM_BASE) && addr < 33'(TMEM_END)) return REG_TMEM;
    return REG_NONE;
  endfunction

  function automatic logic [7:0] ref_read(logic [31:0] addr);
    if (region_of({1'b0, addr}) == REG_TMEM && addr[5:0] >= 6'd48) return 8'h00;
    if (ref_mem.exists(addr)) return ref_mem[addr];
    return init_byte(addr);
  endfunction

  function automatic bit ref_is_bad(logic [31:0] addr);
    return ref_bad.exists(addr) && ref_bad[addr];
  endfunction

  function automatic void ref_write(logic [31:0] addr, logic [7:0] value);
    if (region_of({1'b0, addr}) == REG_TMEM && addr[5:0] >= 6'd48) return;
    ref_mem[addr] = value;
    ref_bad[addr] = 1'b0;
  endfunction

  // Fill the memory models with the reference's initial contents, and mark a
  // few VMEM bytes as holding bad parity
  task automatic init_memories();
    for (int p = 0; p < IMEM_PACKETS; p++) begin
      for (int b = 0; b < 32; b++) u_imem.poke(p, b, init_byte(32'(p * 32 + b)), 1'b0);
    end
    for (int l = 0; l < 2048; l++) begin
      for (int b = 0; b < 32; b++)
      u_dmem.poke(l, b, init_byte(AXI_DMEM_BASE + 32'(l * 32 + b)), 1'b0);
    end
    for (int l = 0; l < 4096; l++) begin
      for (int b = 0; b < 64; b++) begin
        logic [31:0] addr = AXI_VMEM_BASE + 32'(l * 64 + b);
        bit          bad = ($urandom_range(0, 399) == 0);
        u_vmem.poke(l, b, init_byte(addr), bad);
        if (bad) ref_bad[addr] = 1'b1;
      end
    end
    for (int t = 0; t < TEMPLATE_COUNT; t++) begin
      for (int b = 0; b < TEMPLATE_W / 8; b++) begin
        u_tmem.poke(t, b, init_byte(AXI_TMEM_BASE + 32'(t * 64 + b)), 1'b0);
      end
    end
  endtask

  // ===========================================================================
  // Expected behaviour of a burst
  // ===========================================================================

  // Bytes of a WRAP burst's container
  function automatic int wrap_span(burst_t bu);
    return (int'(bu.len) + 1) << bu.size;
  endfunction

  function automatic bit kind_legal(burst_t bu);
    int bytes = 1 << ((bu.size > 3) ? 3 : bu.size);
    unique case (bu.burst)
      2'b00:   return bu.len <= 8'd15;
      2'b01:   return 1'b1;
      2'b10: begin
        return (bu.len == 8'd1 || bu.len == 8'd3 || bu.len == 8'd7 || bu.len == 8'd15) &&
            (bu.addr % bytes) == 0;
      end
      default: return 1'b0;
    endcase
  endfunction

  // FIXED and WRAP bursts stay in their first beat's region, so only INCR
  // is checked at its last byte
  function automatic logic [1:0] expected_resp(burst_t bu);
    logic [32:0] first = {1'b0, bu.addr};
    logic [32:0] aligned;
    logic [32:0] last;
    int          bytes = 1 << ((bu.size > 3) ? 3 : bu.size);
    aligned = first & ~33'(bytes - 1);
    last    = aligned + 33'((int'(bu.len) + 1) * bytes) - 33'd1;
    if (bu.burst != 2'b01) last = first;
    if (region_of(first) == REG_NONE || region_of(first) != region_of(last)) return AXI_RESP_DECERR;
    if (!kind_legal(bu) || bu.size > 3) return AXI_RESP_SLVERR;
    if (region_of(first) == REG_TMEM && !tmem_present) return AXI_RESP_SLVERR;
    return AXI_RESP_OKAY;
  endfunction

  // AXI4 beat addresses: FIXED repeats the first, INCR steps to aligned
  // containers, WRAP steps and wraps inside its container
  function automatic logic [31:0] beat_addr(burst_t bu, int beat);
    int          bytes = 1 << bu.size;
    int          span;
    logic [31:0] base;
    if (beat == 0 || bu.burst == 2'b00) return bu.addr;
    if (bu.burst == 2'b10) begin
      span = wrap_span(bu);
      base = bu.addr - (bu.addr % span);
      return base + 32'((int'(bu.addr - base) + beat * bytes) % span);
    end
    return (bu.addr & ~32'(bytes - 1)) + 32'(beat * bytes);
  endfunction

  function automatic logic [7:0] active_lanes(logic [31:0] addr, logic [2:0] size);
    int         bytes = 1 << size;
    int         low = int'(addr[2:0]);
    int         high = (low & ~(bytes - 1)) + bytes - 1;
    logic [7:0] lanes = '0;
    for (int lane = low; lane <= high; lane++) lanes[lane] = 1'b1;
    return lanes;
  endfunction

  // ===========================================================================
  // Manager queues and drivers
  // ===========================================================================

  burst_t aw_queue         [$];
  wbeat_t w_queue          [$];
  burst_t ar_queue         [$];
  bresp_t b_expected       [$];
  rbeat_t r_expected       [$];
  int     beats_read;
  int     beats_written;
  int     kinds_written    [3];
  int     kinds_read       [3];
  int     narrow_unaligned;

  // Queue a write burst and apply it to the reference at once. Reads of the
  // same bytes are kept out of the same epoch.
  task automatic queue_write(burst_t bu, bit full_strobes);
    logic [1:0] resp = expected_resp(bu);
    if (resp == AXI_RESP_OKAY) kinds_written[bu.burst]++;
    if (resp == AXI_RESP_OKAY && bu.size < 3 && bu.addr % (1 << bu.size) != 0) narrow_unaligned++;
    aw_queue.push_back(bu);
    for (int beat = 0; beat <= int'(bu.len); beat++) begin
      wbeat_t        wb;
      logic   [31:0] addr = beat_addr(bu, beat);
      logic   [ 7:0] lanes = active_lanes(addr, (bu.size > 3) ? 3'd3 : bu.size);
      wb.data = {$urandom(), $urandom()};
      wb.strb = full_strobes ? 8'hFF : 8'($urandom());
      if ($urandom_range(0, 3) != 0) wb.strb &= lanes;
      wb.last = (beat == int'(bu.len));
      w_queue.push_back(wb);
      if (resp == AXI_RESP_OKAY) begin
        for (int lane = 0; lane < 8; lane++) begin
          if (lanes[lane] && wb.strb[lane]) ref_write({addr[31:3], 3'(lane)}, wb.data[8*lane+:8]);
        end
      end
    end
    b_expected.push_back('{id: bu.id, resp: resp});
  endtask

  task automatic queue_read(burst_t bu);
    logic [1:0] resp = expected_resp(bu);
    if (resp == AXI_RESP_OKAY) kinds_read[bu.burst]++;
    ar_queue.push_back(bu);
    for (int beat = 0; beat <= int'(bu.len); beat++) begin
      rbeat_t        rb;
      logic   [31:0] addr = beat_addr(bu, beat);
      rb.id    = bu.id;
      rb.addr  = addr;
      rb.resp  = resp;
      rb.lanes = active_lanes(addr, (bu.size > 3) ? 3'd3 : bu.size);
      rb.data  = '0;
      rb.last  = (beat == int'(bu.len));
      if (resp == AXI_RESP_OKAY) begin
        for (int lane = 0; lane < 8; lane++) begin
          if (rb.lanes[lane]) begin
            logic [31:0] byte_addr = {addr[31:3], 3'(lane)};
            rb.data[8*lane+:8] = ref_read(byte_addr);
            if (ref_is_bad(byte_addr)) rb.resp = AXI_RESP_SLVERR;
          end
        end
      end
      r_expected.push_back(rb);
    end
  endtask

  // Drivers change outputs one time unit after the clock edge and look at
  // the handshake on the edge
  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      arvalid <= 1'b0;
    end else begin
      if (awvalid && awready) begin
        void'(aw_queue.pop_front());
        awvalid <= 1'b0;
      end
      if (wvalid && wready) begin
        void'(w_queue.pop_front());
        wvalid <= 1'b0;
        beats_written++;
      end
      if (arvalid && arready) begin
        void'(ar_queue.pop_front());
        arvalid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    #1;
    if (rst_n) begin
      if (!awvalid && aw_queue.size() > 0 && $urandom_range(1, 100) <= valid_percent) begin
        awid    <= aw_queue[0].id;
        awaddr  <= aw_queue[0].addr;
        awlen   <= aw_queue[0].len;
        awsize  <= aw_queue[0].size;
        awburst <= aw_queue[0].burst;
        awvalid <= 1'b1;
      end
      if (!wvalid && w_queue.size() > 0 && $urandom_range(1, 100) <= valid_percent) begin
        wdata  <= w_queue[0].data;
        wstrb  <= w_queue[0].strb;
        wlast  <= w_queue[0].last;
        wvalid <= 1'b1;
      end
      if (!arvalid && ar_queue.size() > 0 && $urandom_range(1, 100) <= valid_percent) begin
        arid    <= ar_queue[0].id;
        araddr  <= ar_queue[0].addr;
        arlen   <= ar_queue[0].len;
        arsize  <= ar_queue[0].size;
        arburst <= ar_queue[0].burst;
        arvalid <= 1'b1;
      end
    end
    rready <= ($urandom_range(1, 100) <= rready_percent);
    bready <= ($urandom_range(1, 100) <= bready_percent);
  end

  // ===========================================================================
  // Response checkers
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n && rvalid && rready) begin
      beats_read++;
      checks++;
      if (r_expected.size() == 0) begin
        report("read beat without a request");
      end else begin
        rbeat_t        exp;
        logic   [63:0] mask;
        exp = r_expected.pop_front();
        for (int lane = 0; lane < 8; lane++) mask[8*lane+:8] = {8{exp.lanes[lane]}};
        if (rid !== exp.id || rresp !== exp.resp || rlast !== exp.last
            || (rdata & mask) !== (exp.data & mask)) begin
          report($sformatf(
                 "R id %h resp %0d last %b data %h, expected %h %0d %b %h (lanes %b, address %h)",
                 rid,
                 rresp,
                 rlast,
                 rdata & mask,
                 exp.id,
                 exp.resp,
                 exp.last,
                 exp.data & mask,
                 exp.lanes,
                 exp.addr
                 ));
        end
      end
    end
    if (rst_n && bvalid && bready) begin
      checks++;
      if (b_expected.size() == 0) begin
        report("write response without a request");
      end else begin
        bresp_t exp;
        exp = b_expected.pop_front();
        if (bid !== exp.id || bresp !== exp.resp) begin
          report($sformatf("B id %h resp %0d, expected %h %0d", bid, bresp, exp.id, exp.resp));
        end
      end
    end
  end

  // The IMEM macros take whole packets only
  always @(posedge clk) begin
    if (rst_n && imem_req.valid && imem_req.write && imem_req.wbe != '1) begin
      report($sformatf("partial IMEM write, wbe %h", imem_req.wbe));
    end
  end

  // ===========================================================================
  // Burst generation
  // ===========================================================================

  function automatic burst_t random_burst(region_e region, bit upper_half);
    burst_t        bu;
    logic   [31:0] base;
    logic   [31:0] half_size;
    logic   [31:0] start;
    logic   [31:0] room;
    int            bytes;
    int            max_len;
    unique case (region)
      REG_IMEM: begin
        base      = 32'h0;
        half_size = 32'h8000;
      end
      REG_DMEM: begin
        base      = AXI_DMEM_BASE;
        half_size = 32'h8000;
      end
      REG_VMEM: begin
        base      = AXI_VMEM_BASE;
        half_size = 32'h2_0000;
      end
      default: begin
        base      = AXI_TMEM_BASE;
        half_size = 32'h800;
      end
    endcase
    if (upper_half) base += half_size;
    bu.id    = 4'($urandom());
    bu.size  = 3'($urandom_range(0, 3));
    bu.burst = 2'b01;
    if ($urandom_range(0, 4) == 0) bu.burst = 2'b00;
    else if ($urandom_range(0, 3) == 0) bu.burst = 2'b10;
    bytes = 1 << bu.size;
    // Mostly short bursts near a few hot spots, so reads hit written bytes
    start = base + (32'($urandom_range(0, 255)) << 3) + 32'($urandom_range(0, 7));
    if ($urandom_range(0, 3) == 0) start = base + (32'($urandom()) % (half_size - 32'd64));
    if ($urandom_range(0, 1) == 0) start &= ~32'(bytes - 1);
    room    = base + half_size - (start & ~32'(bytes - 1));
    max_len = int'(room) / bytes - 1;
    if (max_len > 255) max_len = 255;
    bu.len = 8'($urandom_range(0, ($urandom_range(0, 7) == 0) ? 63 : 7));
    if (int'(bu.len) > max_len) bu.len = 8'(max_len);
    bu.addr = start;
    // FIXED holds up to 16 beats on one container, WRAP 2, 4, 8 or 16 beats
    // from a size-aligned address
    if (bu.burst == 2'b00) bu.len = 8'($urandom_range(0, 15));
    if (bu.burst == 2'b10) begin
      bu.len  = 8'((2 << $urandom_range(0, 3)) - 1);
      bu.addr = start & ~32'(bytes - 1);
    end
    return bu;
  endfunction

  // A burst that must fail: unmapped, leaving its region, or an unsupported
  // type or size inside the given half
  function automatic burst_t error_burst(region_e region, bit upper_half);
    burst_t bu = random_burst(region, upper_half);
    int     pick = $urandom_range(0, 6);
    unique case (pick)
      0:       bu.addr = 32'h0002_0000 + 32'($urandom_range(0, 32'h1_FFF8));
      1:       bu.addr = 32'h0009_0000 + 32'($urandom());
      2: begin
        bu.addr  = IMEM_END - 32'd16;
        bu.size  = 3'd3;
        bu.len   = 8'd3;
        bu.burst = 2'b01;
      end
      3: begin
        bu.addr  = VMEM_END - 32'd8;
        bu.size  = 3'd2;
        bu.len   = 8'd4;
        bu.burst = 2'b01;
      end
      4: begin
        unique case ($urandom_range(
            0, 3
        ))
          0: bu.burst = 2'b11;
          1: begin
            bu.burst = 2'b00;
            bu.len   = 8'($urandom_range(16, 255));
          end
          2: begin
            bu.burst = 2'b10;
            bu.len   = 8'($urandom_range(0, 2) * 2);
          end
          default: begin
            bu.burst = 2'b10;
            bu.size  = 3'($urandom_range(1, 3));
            bu.len   = 8'd3;
            bu.addr  = (bu.addr & ~32'h7) | 32'd1;
          end
        endcase
      end
      5: begin
        bu.addr  = TMEM_END - 32'd8;
        bu.size  = 3'd3;
        bu.len   = 8'd1;
        bu.burst = 2'b01;
      end
      default: bu.size = 3'($urandom_range(4, 7));
    endcase
    return bu;
  endfunction

  function automatic region_e random_region();
    unique case ($urandom_range(
        0, 9
    ))
      0, 1, 2: return REG_IMEM;
      3, 4, 5: return REG_DMEM;
      6, 7, 8: return REG_VMEM;
      default: return REG_TMEM;
    endcase
  endfunction

  task automatic wait_idle();
    int guard = 0;
    while (aw_queue.size() || w_queue.size() || ar_queue.size() || b_expected.size()
           || r_expected.size() || awvalid || wvalid || arvalid) begin
      @(posedge clk);
      guard++;
      if (guard > 50_000) begin
        report("traffic did not drain");
        return;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    repeat (3) begin
      @(posedge clk);
      #2;
      checks++;
      if (awready || wready || arready) report("a ready is asserted during reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // ===========================================================================
  // Throughput
  // ===========================================================================

  task automatic measure(string name, int beats, int limit);
    longint start = cycle;
    int     done = beats_read + beats_written;
    wait_idle();
    checks++;
    // wait_idle adds four cycles of its own
    if (cycle - start - 4 > limit) begin
      report($sformatf(
             "%s: %0d beats took %0d cycles, limit %0d", name, beats, cycle - start - 4, limit));
    end else begin
      $display("%s: %0d beats in %0d cycles", name, beats_read + beats_written - done,
               cycle - start - 4);
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    errors           = 0;
    checks           = 0;
    beats_read       = 0;
    narrow_unaligned = 0;
    for (int kind = 0; kind < 3; kind++) begin
      kinds_written[kind] = 0;
      kinds_read[kind]    = 0;
    end
    beats_written  = 0;
    awvalid        = 1'b0;
    wvalid         = 1'b0;
    arvalid        = 1'b0;
    rready         = 1'b0;
    bready         = 1'b0;
    tmem_present   = 1'b1;
    grant_percent  = 100;
    rready_percent = 100;
    bready_percent = 100;
    valid_percent  = 100;
    init_memories();
    apply_reset();

    // First cycle after reset: a single write and read are taken at once
    #1;
    awid    = 4'h3;
    awaddr  = AXI_DMEM_BASE + 32'h40;
    awlen   = 8'd0;
    awsize  = 3'd3;
    awburst = 2'b01;
    awvalid = 1'b1;
    wdata   = 64'h0123_4567_89AB_CDEF;
    wstrb   = 8'hFF;
    wlast   = 1'b1;
    wvalid  = 1'b1;
    aw_queue.push_back('{id: 4'h3, addr: awaddr, len: 8'd0, size: 3'd3, burst: 2'b01});
    w_queue.push_back('{data: wdata, strb: 8'hFF, last: 1'b1});
    for (int lane = 0; lane < 8; lane++) ref_write(awaddr + 32'(lane), wdata[8*lane+:8]);
    b_expected.push_back('{id: 4'h3, resp: AXI_RESP_OKAY});
    #1;
    checks++;
    if (!awready || !wready) report("write not taken in the first cycle after reset");
    wait_idle();
    queue_read('{id: 4'h5, addr: AXI_DMEM_BASE + 32'h40, len: 8'd0, size: 3'd3, burst: 2'b01});
    wait_idle();

    // Bursts across a 4 KiB boundary inside a region are legal
    queue_write(
        '{id: 4'h6, addr: AXI_DMEM_BASE + 32'h0FF0, len: 8'd7, size: 3'd3, burst: 2'b01},
        1'b1);
    queue_write(
        '{id: 4'h7, addr: AXI_VMEM_BASE + 32'h1_FFFA, len: 8'd9, size: 3'd1, burst: 2'b01},
        1'b1);
    wait_idle();
    queue_read('{id: 4'h8, addr: AXI_DMEM_BASE + 32'h0FF0, len: 8'd7, size: 3'd3, burst: 2'b01
               });
    queue_read('{id: 4'h9, addr: AXI_VMEM_BASE + 32'h1_FFFA, len: 8'd9, size: 3'd1,
               burst: 2'b01});
    wait_idle();

    // Burst kinds on every memory: a WRAP line fill from the middle of a
    // 64-byte line, FIXED beats on one word, and narrow unaligned INCR
    for (int m = 0; m < 4; m++) begin
      automatic
      logic [31:0]
      base = (m == 0) ? 32'h100 : (m == 1) ? AXI_DMEM_BASE + 32'h100 :
          (m == 2) ? AXI_VMEM_BASE + 32'h100 : AXI_TMEM_BASE + 32'h100;
      queue_write('{id: 4'h1, addr: base, len: 8'd15, size: 3'd3, burst: 2'b01}, 1'b1);
      wait_idle();
      queue_read('{id: 4'h2, addr: base + 32'h28, len: 8'd7, size: 3'd3, burst: 2'b10});
      queue_read('{id: 4'h3, addr: base + 32'h44, len: 8'd3, size: 3'd2, burst: 2'b10});
      queue_read('{id: 4'h4, addr: base + 32'h13, len: 8'd5, size: 3'd0, burst: 2'b00});
      wait_idle();
      queue_write('{id: 4'h5, addr: base + 32'h30, len: 8'd7, size: 3'd3, burst: 2'b10}, 1'b0);
      queue_write('{id: 4'h6, addr: base + 32'h5A, len: 8'd15, size: 3'd1, burst: 2'b10},
                  1'b0);
      queue_write('{id: 4'h7, addr: base + 32'h0B, len: 8'd9, size: 3'd2, burst: 2'b00}, 1'b0);
      queue_write('{id: 4'h8, addr: base + 32'h65, len: 8'd12, size: 3'd1, burst: 2'b01},
                  1'b0);
      wait_idle();
      queue_read('{id: 4'h9, addr: base, len: 8'd15, size: 3'd3, burst: 2'b01});
      queue_read('{id: 4'hA, addr: base + 32'h2B, len: 8'd20, size: 3'd0, burst: 2'b01});
      wait_idle();
    end

    // Random epochs: writes and reads go to opposite halves of each region
    for (int epoch = 0; epoch < EPOCHS; epoch++) begin
      automatic bit write_upper = epoch[0];
      unique case (epoch % 4)
        0:       grant_percent = 100;
        1:       grant_percent = 60;
        2:       grant_percent = 25;
        default: grant_percent = 85;
      endcase
      rready_percent = (epoch % 3 == 1) ? 40 : 90;
      bready_percent = (epoch % 3 == 2) ? 30 : 95;
      valid_percent  = (epoch % 5 == 3) ? 50 : 95;
      tmem_present   = (epoch % 6 != 5);
      for (int n = 0; n < BURSTS_PER_EPOCH; n++) begin
        automatic region_e region = random_region();
        if ($urandom_range(0, 9) == 0) queue_write(error_burst(region, write_upper), 1'b0);
        else queue_write(random_burst(region, write_upper), $urandom_range(0, 1) == 0);
        region = random_region();
        if ($urandom_range(0, 9) == 0) queue_read(error_burst(region, !write_upper));
        else queue_read(random_burst(region, !write_upper));
      end
      wait_idle();
    end

    // Read back every hot spot written in the epochs
    grant_percent  = 100;
    rready_percent = 100;
    tmem_present   = 1'b1;
    for (int half = 0; half < 2; half++) begin
      queue_read('{id: 4'h1, addr: 32'(half) * 32'h8000, len: 8'd255, size: 3'd3, burst: 2'b01
                 });
      queue_read('{id: 4'h2, addr: AXI_DMEM_BASE + 32'(half) * 32'h8000, len: 8'd255,
                 size: 3'd3, burst: 2'b01});
      queue_read('{id: 4'h3, addr: AXI_VMEM_BASE + 32'(half) * 32'h2_0000, len: 8'd255,
                 size: 3'd3, burst: 2'b01});
      queue_read('{id: 4'h4, addr: AXI_TMEM_BASE + 32'(half) * 32'h800, len: 8'd255, size: 3'd3,
                 burst: 2'b01});
    end
    wait_idle();

    // Throughput with every grant and ready given
    valid_percent  = 100;
    bready_percent = 100;
    queue_read('{id: 4'h6, addr: AXI_DMEM_BASE + 32'h100, len: 8'd255, size: 3'd3, burst: 2'b01
               });
    measure("DMEM read burst", 256, 256 + 12);
    queue_write(
        '{id: 4'h7, addr: AXI_VMEM_BASE + 32'h1000, len: 8'd255, size: 3'd3, burst: 2'b01},
        1'b1);
    measure("VMEM write burst", 256, 256 + 12);
    queue_write('{id: 4'h8, addr: 32'h400, len: 8'd255, size: 3'd3, burst: 2'b01}, 1'b1);
    measure("IMEM write burst", 256, 256 + 12);
    for (int n = 0; n < 64; n++) begin
      queue_read('{id: 4'(n), addr: AXI_VMEM_BASE + 32'(n * 8), len: 8'd0, size: 3'd3,
                 burst: 2'b01});
    end
    measure("VMEM single reads", 64, 64 + 12);
    for (int n = 0; n < 64; n++) begin
      queue_write(
          '{id: 4'(n), addr: AXI_DMEM_BASE + 32'(n * 8), len: 8'd0, size: 3'd3, burst: 2'b01},
          1'b1);
    end
    measure("DMEM single writes", 64, 64 + 12);
    queue_read('{id: 4'h9, addr: 32'h400, len: 8'd255, size: 3'd3, burst: 2'b01});
    queue_write(
        '{id: 4'hA, addr: AXI_DMEM_BASE + 32'h4000, len: 8'd255, size: 3'd3, burst: 2'b01},
        1'b1);
    measure("IMEM read beside DMEM write", 512, 256 + 12);

    // Both directions make progress on one contended memory
    begin
      automatic int read_before = beats_read;
      automatic int written_before = beats_written;
      queue_read('{id: 4'hB, addr: AXI_DMEM_BASE + 32'h2000, len: 8'd255, size: 3'd3,
                 burst: 2'b01});
      queue_write(
          '{id: 4'hB, addr: AXI_DMEM_BASE + 32'hA000, len: 8'd255, size: 3'd3, burst: 2'b01},
          1'b1);
      repeat (200) @(posedge clk);
      checks++;
      if (beats_read - read_before < 60 || beats_written - written_before < 60) begin
        report($sformatf(
               "contended DMEM: %0d reads and %0d writes in 200 cycles",
               beats_read - read_before,
               beats_written - written_before
               ));
      end
      measure("DMEM read and write contended", 512, 512 + 12);
    end

    // Reset with traffic in flight, then a clean write and read back
    rready_percent = 0;
    bready_percent = 0;
    for (int n = 0; n < 4; n++) begin
      queue_read('{id: 4'(n), addr: AXI_VMEM_BASE, len: 8'd7, size: 3'd3, burst: 2'b01});
      queue_write(
          '{id: 4'(n), addr: AXI_DMEM_BASE + 32'h800, len: 8'd3, size: 3'd3, burst: 2'b01},
          1'b1);
    end
    repeat (40) @(posedge clk);
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    b_expected.delete();
    r_expected.delete();
    apply_reset();
    #1;
    checks++;
    if (bvalid || rvalid) report("a response survived reset");
    rready_percent = 100;
    bready_percent = 100;
    queue_write(
        '{id: 4'hC, addr: AXI_DMEM_BASE + 32'h800, len: 8'd3, size: 3'd3, burst: 2'b01}, 1'b1);
    wait_idle();
    queue_read('{id: 4'hD, addr: AXI_DMEM_BASE + 32'h800, len: 8'd3, size: 3'd3, burst: 2'b01
               });
    wait_idle();

    // Every burst kind was answered OKAY both ways, and narrow unaligned
    // writes were made
    for (int kind = 0; kind < 3; kind++) begin
      checks++;
      if (kinds_written[kind] < 20 || kinds_read[kind] < 20) begin
        report($sformatf(
               "burst kind %0d: %0d writes and %0d reads with OKAY",
               kind,
               kinds_written[kind],
               kinds_read[kind]
               ));
      end
    end
    checks++;
    if (narrow_unaligned < 20) report($sformatf("%0d narrow unaligned writes", narrow_unaligned));
    $display("OKAY bursts written FIXED %0d INCR %0d WRAP %0d, read FIXED %0d INCR %0d WRAP %0d",
             kinds_written[0], kinds_written[1], kinds_written[2], kinds_read[0], kinds_read[1],
             kinds_read[2]);

    checks++;
    if (u_imem.writes == 0 || u_imem.reads == 0 || u_vmem.writes == 0 || u_tmem.reads == 0) begin
      report("a memory port was never exercised");
    end

    errors += u_imem.held_errors + u_dmem.held_errors + u_vmem.held_errors + u_tmem.held_errors;

    if (errors == 0) $display("TEST PASSED: tb_axi_sub, %0d checks", checks);
    else $display("TEST FAILED: tb_axi_sub, %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
