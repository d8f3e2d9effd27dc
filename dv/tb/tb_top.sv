// -----------------------------------------------------------------------------
// tb_top.sv : system testbench around mvd_top
// -----------------------------------------------------------------------------

`timescale 1ns / 1ps

// The 4-lane build defines TB_LANES
`ifndef TB_LANES
`define TB_LANES 16
`endif

module tb_top;
  import mvd_pkg::*;

  localparam int LANES = `TB_LANES;
  localparam int CLOCK_HALF = 1;
  localparam int RESET_CYCLES = 8;
  localparam int DRAIN_CYCLES = 16;
  localparam int MAX_DELAY = 3;
  localparam bit DMA_BUILT = 1'b1;

  // ===========================================================================
  // Clock, reset and cycle count
  // ===========================================================================

  logic clk = 1'b0;
  always #(CLOCK_HALF) clk = ~clk;

  // Reset changes are requested between edges, so that the bus drivers and the
  // DUT see the same reset for the cycle being driven.
  logic reset_request = 1'b1;
  logic rst_n = 1'b0;
  always @(posedge clk) rst_n <= !reset_request;

  // What the bus hosts drove in the first cycle after the last reset
  logic rst_n_prev = 1'b0;
  logic awvalid_at_exit = 1'b0;
  logic psel_at_exit = 1'b0;
  always @(posedge clk) begin
    rst_n_prev <= rst_n;
    if (rst_n && !rst_n_prev) begin
      awvalid_at_exit <= s_awvalid;
      psel_at_exit    <= psel;
    end
  end

  // Counts reset entries, so that a transaction can tell it was cut short
  int     reset_epoch = 0;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int          error_count = 0;

  // ===========================================================================
  // DUT ports
  // ===========================================================================

  logic [63:0] sys_time;
  logic [31:0] irq;
  logic        halted;
  logic        irq_out;

  logic psel, penable, pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic pready, pslverr;

  logic [ 3:0] s_awid;
  logic [31:0] s_awaddr;
  logic [ 7:0] s_awlen;
  logic [ 2:0] s_awsize;
  logic [ 1:0] s_awburst;
  logic s_awvalid, s_awready;
  logic [63:0] s_wdata;
  logic [ 7:0] s_wstrb;
  logic s_wlast, s_wvalid, s_wready;
  logic [3:0] s_bid;
  logic [1:0] s_bresp;
  logic s_bvalid, s_bready;
  logic [ 3:0] s_arid;
  logic [31:0] s_araddr;
  logic [ 7:0] s_arlen;
  logic [ 2:0] s_arsize;
  logic [ 1:0] s_arburst;
  logic s_arvalid, s_arready;
  logic [ 3:0] s_rid;
  logic [63:0] s_rdata;
  logic [ 1:0] s_rresp;
  logic s_rlast, s_rvalid, s_rready;

  // Set with a burst that breaks an AXI rule on purpose, for the checker only
  logic s_aw_rule_break, s_ar_rule_break;

  // Set once a program injects parity, or by a bus test around a read of VMEM
  // bytes never written, whose parity is undefined. A VMEM read may then get
  // SLVERR.
  bit parity_injected = 1'b0;
  bit parity_undefined = 1'b0;

  logic [ 3:0] m_awid;
  logic [31:0] m_awaddr;
  logic [ 7:0] m_awlen;
  logic [ 2:0] m_awsize;
  logic [ 1:0] m_awburst;
  logic m_awvalid, m_awready;
  logic [255:0] m_wdata;
  logic [ 31:0] m_wstrb;
  logic m_wlast, m_wvalid, m_wready;
  logic [3:0] m_bid;
  logic [1:0] m_bresp;
  logic m_bvalid, m_bready;
  logic [ 3:0] m_arid;
  logic [31:0] m_araddr;
  logic [ 7:0] m_arlen;
  logic [ 2:0] m_arsize;
  logic [ 1:0] m_arburst;
  logic m_arvalid, m_arready;
  logic [  3:0] m_rid;
  logic [255:0] m_rdata;
  logic [  1:0] m_rresp;
  logic m_rlast, m_rvalid, m_rready;

  logic [ATB_DATA_W-1:0] atdata;
  logic [ATB_BYTES_W-1:0] atbytes;
  logic [ATB_ID_W-1:0] atid;
  logic atvalid, atready;
  logic afvalid, afready;

  mvd_top #(
      .LANES(LANES)
  ) dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_sys_time (sys_time),
      .i_irq      (irq),
      .o_halted   (halted),
      .o_irq      (irq_out),
      .i_psel     (psel),
      .i_penable  (penable),
      .i_pwrite   (pwrite),
      .i_paddr    (paddr),
      .i_pwdata   (pwdata),
      .i_pstrb    (pstrb),
      .i_pprot    (pprot),
      .o_prdata   (prdata),
      .o_pready   (pready),
      .o_pslverr  (pslverr),
      .i_s_awid   (s_awid),
      .i_s_awaddr (s_awaddr),
      .i_s_awlen  (s_awlen),
      .i_s_awsize (s_awsize),
      .i_s_awburst(s_awburst),
      .i_s_awvalid(s_awvalid),
      .o_s_awready(s_awready),
      .i_s_wdata  (s_wdata),
      .i_s_wstrb  (s_wstrb),
      .i_s_wlast  (s_wlast),
      .i_s_wvalid (s_wvalid),
      .o_s_wready (s_wready),
      .o_s_bid    (s_bid),
      .o_s_bresp  (s_bresp),
      .o_s_bvalid (s_bvalid),
      .i_s_bready (s_bready),
      .i_s_arid   (s_arid),
      .i_s_araddr (s_araddr),
      .i_s_arlen  (s_arlen),
      .i_s_arsize (s_arsize),
      .i_s_arburst(s_arburst),
      .i_s_arvalid(s_arvalid),
      .o_s_arready(s_arready),
      .o_s_rid    (s_rid),
      .o_s_rdata  (s_rdata),
      .o_s_rresp  (s_rresp),
      .o_s_rlast  (s_rlast),
      .o_s_rvalid (s_rvalid),
      .i_s_rready (s_rready),
      .o_m_awid   (m_awid),
      .o_m_awaddr (m_awaddr),
      .o_m_awlen  (m_awlen),
      .o_m_awsize (m_awsize),
      .o_m_awburst(m_awburst),
      .o_m_awvalid(m_awvalid),
      .i_m_awready(m_awready),
      .o_m_wdata  (m_wdata),
      .o_m_wstrb  (m_wstrb),
      .o_m_wlast  (m_wlast),
      .o_m_wvalid (m_wvalid),
      .i_m_wready (m_wready),
      .i_m_bid    (m_bid),
      .i_m_bresp  (m_bresp),
      .i_m_bvalid (m_bvalid),
      .o_m_bready (m_bready),
      .o_m_arid   (m_arid),
      .o_m_araddr (m_araddr),
      .o_m_arlen  (m_arlen),
      .o_m_arsize (m_arsize),
      .o_m_arburst(m_arburst),
      .o_m_arvalid(m_arvalid),
      .i_m_arready(m_arready),
      .i_m_rid    (m_rid),
      .i_m_rdata  (m_rdata),
      .i_m_rresp  (m_rresp),
      .i_m_rlast  (m_rlast),
      .i_m_rvalid (m_rvalid),
      .o_m_rready (m_rready),
      .o_atdata   (atdata),
      .o_atbytes  (atbytes),
      .o_atid     (atid),
      .o_atvalid  (atvalid),
      .i_atready  (atready),
      .i_afvalid  (afvalid),
      .o_afready  (afready)
  );

  // ===========================================================================
  // Protocol checkers and manager-side memory
  // ===========================================================================

  tb_axi_sub_checker #(
      .DATA_W(64),
      .ID_W  (4)
  ) u_axi_sub_checker (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awid   (s_awid),
      .i_awaddr (s_awaddr),
      .i_awlen  (s_awlen),
      .i_awsize (s_awsize),
      .i_awburst(s_awburst),
      .i_awvalid(s_awvalid),
      .i_awready(s_awready),
      .i_aw_rule_break (s_aw_rule_break),
      .i_wdata  (s_wdata),
      .i_wstrb  (s_wstrb),
      .i_wlast  (s_wlast),
      .i_wvalid (s_wvalid),
      .i_wready (s_wready),
      .i_bid    (s_bid),
      .i_bresp  (s_bresp),
      .i_bvalid (s_bvalid),
      .i_bready (s_bready),
      .i_arid   (s_arid),
      .i_araddr (s_araddr),
      .i_arlen  (s_arlen),
      .i_arsize (s_arsize),
      .i_arburst(s_arburst),
      .i_arvalid(s_arvalid),
      .i_arready(s_arready),
      .i_ar_rule_break (s_ar_rule_break),
      .i_rid    (s_rid),
      .i_rdata  (s_rdata),
      .i_rresp  (s_rresp),
      .i_rlast  (s_rlast),
      .i_rvalid (s_rvalid),
      .i_rready (s_rready),
      .i_parity_allowed(parity_injected || parity_undefined)
  );

  tb_apb_checker u_apb_checker (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_psel   (psel),
      .i_penable(penable),
      .i_pwrite (pwrite),
      .i_paddr  (paddr),
      .i_pwdata (pwdata),
      .i_pstrb  (pstrb),
      .i_pprot  (pprot),
      .i_prdata (prdata),
      .i_pready (pready),
      .i_pslverr(pslverr)
  );

  tb_axi_memory #(
      .DATA_W(256),
      .ID_W  (4)
  ) u_axi_memory (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_reseed          (run_known && cycle == run_cycle - 1),
      .i_awid            (m_awid),
      .i_awaddr          (m_awaddr),
      .i_awlen           (m_awlen),
      .i_awsize          (m_awsize),
      .i_awburst         (m_awburst),
      .i_awvalid         (m_awvalid),
      .o_awready         (m_awready),
      .i_wdata           (m_wdata),
      .i_wstrb           (m_wstrb),
      .i_wlast           (m_wlast),
      .i_wvalid          (m_wvalid),
      .o_wready          (m_wready),
      .o_bid             (m_bid),
      .o_bresp           (m_bresp),
      .o_bvalid          (m_bvalid),
      .i_bready          (m_bready),
      .i_arid            (m_arid),
      .i_araddr          (m_araddr),
      .i_arlen           (m_arlen),
      .i_arsize          (m_arsize),
      .i_arburst         (m_arburst),
      .i_arvalid         (m_arvalid),
      .o_arready         (m_arready),
      .o_rid             (m_rid),
      .o_rdata           (m_rdata),
      .o_rresp           (m_rresp),
      .o_rlast           (m_rlast),
      .o_rvalid          (m_rvalid),
      .i_rready          (m_rready)
  );

  tb_atb_sink u_atb_sink (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_cycle  (cycle),
      .i_atdata (atdata),
      .i_atbytes(atbytes),
      .i_atid   (atid),
      .i_atvalid(atvalid),
      .o_atready(atready),
      .o_afvalid(afvalid),
      .i_afready(afready)
  );

  // ===========================================================================
  // Random delays
  // ===========================================================================

  // A local xorshift keeps the delay pattern of a seed the same in every simulator
  int unsigned random_state = 32'h1234_5678;

  function automatic int unsigned random_next();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int random_delay();
    int unsigned draw;
    draw = random_next();
    if (draw[1:0] != 2'd0) return 0;
    return int'(draw[9:8]) % (MAX_DELAY + 1);
  endfunction

  // ===========================================================================
  // AXI subordinate host: channel drivers
  // ===========================================================================

  typedef struct packed {
    logic [3:0]  id;
    logic [31:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    logic [7:0]  delay;
    logic        rule_break;
  } axi_request_t;

  typedef struct packed {
    logic [63:0] data;
    logic [7:0]  strb;
    logic        last;
    logic [7:0]  delay;
  } axi_wbeat_t;

  typedef struct packed {
    logic [3:0] id;
    logic [1:0] resp;
  } axi_bresp_t;

  typedef struct packed {
    logic [3:0]  id;
    logic [63:0] data;
    logic [1:0]  resp;
    logic        last;
  } axi_rbeat_t;

  typedef logic [7:0] strb_queue_t[$];

  localparam logic [2:0] AXI_SIZE_8 = 3'd3;
  localparam logic [1:0] AXI_BURST_FIXED = 2'b00;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_BURST_WRAP = 2'b10;

  axi_request_t aw_queue[$];
  axi_request_t ar_queue[$];
  axi_wbeat_t   w_queue [$];
  axi_bresp_t   b_queue [$];
  axi_rbeat_t   r_queue [$];

  int aw_wait, w_wait, ar_wait;

  always @(posedge clk) begin
    if (reset_request) begin
      s_awvalid <= 1'b0;
      aw_wait = 0;
    end else begin
      if (s_awvalid && s_awready) void'(aw_queue.pop_front());
      if (s_awvalid && !s_awready) begin
        s_awvalid <= 1'b1;
      end else if (aw_queue.size() != 0 && aw_wait >= int'(aw_queue[0].delay)) begin
        s_awvalid <= 1'b1;
        s_awid    <= aw_queue[0].id;
        s_awaddr  <= aw_queue[0].addr;
        s_awlen   <= aw_queue[0].len;
        s_awsize  <= aw_queue[0].size;
        s_awburst <= aw_queue[0].burst;
        s_aw_rule_break <= aw_queue[0].rule_break;
        aw_wait = 0;
      end else begin
        s_awvalid <= 1'b0;
        if (aw_queue.size() != 0) aw_wait++;
      end
    end
  end

  always @(posedge clk) begin
    if (reset_request) begin
      s_wvalid <= 1'b0;
      w_wait = 0;
    end else begin
      if (s_wvalid && s_wready) void'(w_queue.pop_front());
      if (s_wvalid && !s_wready) begin
        s_wvalid <= 1'b1;
      end else if (w_queue.size() != 0 && w_wait >= int'(w_queue[0].delay)) begin
        s_wvalid <= 1'b1;
        s_wdata  <= w_queue[0].data;
        s_wstrb  <= w_queue[0].strb;
        s_wlast  <= w_queue[0].last;
        w_wait = 0;
      end else begin
        s_wvalid <= 1'b0;
        if (w_queue.size() != 0) w_wait++;
      end
    end
  end

  always @(posedge clk) begin
    if (reset_request) begin
      s_arvalid <= 1'b0;
      ar_wait = 0;
    end else begin
      if (s_arvalid && s_arready) void'(ar_queue.pop_front());
      if (s_arvalid && !s_arready) begin
        s_arvalid <= 1'b1;
      end else if (ar_queue.size() != 0 && ar_wait >= int'(ar_queue[0].delay)) begin
        s_arvalid <= 1'b1;
        s_arid    <= ar_queue[0].id;
        s_araddr  <= ar_queue[0].addr;
        s_arlen   <= ar_queue[0].len;
        s_arsize  <= ar_queue[0].size;
        s_arburst <= ar_queue[0].burst;
        s_ar_rule_break <= ar_queue[0].rule_break;
        ar_wait = 0;
      end else begin
        s_arvalid <= 1'b0;
        if (ar_queue.size() != 0) ar_wait++;
      end
    end
  end

  always @(posedge clk) begin
    if (reset_request) begin
      s_bready <= 1'b0;
      s_rready <= 1'b0;
    end else begin
      if (rst_n && s_bvalid && s_bready) b_queue.push_back('{id: s_bid, resp: s_bresp});
      if (rst_n && s_rvalid && s_rready)
        r_queue.push_back('{id: s_rid, data: s_rdata, resp: s_rresp, last: s_rlast});
      s_bready <= random_delay() == 0;
      s_rready <= random_delay() == 0;
    end
  end

  task automatic bus_flush();
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    b_queue.delete();
    r_queue.delete();
  endtask

  // ===========================================================================
  // AXI subordinate host: transactions
  // ===========================================================================

  // Returns the worst response of the burst, or 2'bxx if a reset cut it short
  task automatic axi_write(input logic [3:0] id, input logic [31:0] addr,
                           input logic [63:0] data[$], input logic [7:0] strb[$],
                           input bit no_delay, output logic [1:0] resp);
    axi_write_burst(id, addr, AXI_SIZE_8, AXI_BURST_INCR, data, strb, no_delay, resp);
  endtask

  task automatic axi_write_burst(input logic [3:0] id, input logic [31:0] addr,
                                 input logic [2:0] size, input logic [1:0] burst,
                                 input logic [63:0] data[$], input logic [7:0] strb[$],
                                 input bit no_delay, output logic [1:0] resp);
    axi_write_request(id, addr, size, burst, data, strb, no_delay, 1'b0, resp);
  endtask

  // The same with the rule-break mark, which tells the checker that the burst
  // breaks an AXI rule on purpose
  task automatic axi_write_request(input logic [3:0] id, input logic [31:0] addr,
                                   input logic [2:0] size, input logic [1:0] burst,
                                   input logic [63:0] data[$], input logic [7:0] strb[$],
                                   input bit no_delay, input bit rule_break,
                                   output logic [1:0] resp);
    axi_request_t request;
    int           epoch;
    epoch = reset_epoch;
    request = '{
        id: id,
        addr: addr,
        len: 8'(data.size() - 1),
        size: size,
        burst: burst,
        delay: no_delay ? 8'd0 : 8'(random_delay()),
        rule_break: rule_break
    };
    aw_queue.push_back(request);
    for (int beat = 0; beat < data.size(); beat++)
      w_queue.push_back('{data: data[beat], strb: strb[beat], last: beat == data.size() - 1,
                        delay: no_delay ? 8'd0 : 8'(random_delay())});

    resp = 2'bxx;
    forever begin
      @(posedge clk);
      if (reset_epoch != epoch) return;
      foreach (b_queue[index]) begin
        if (b_queue[index].id == id) begin
          resp = b_queue[index].resp;
          b_queue.delete(index);
          return;
        end
      end
    end
  endtask

  task automatic axi_read(input logic [3:0] id, input logic [31:0] addr, input int beats,
                          input bit no_delay, output logic [63:0] data[$], output logic [1:0] resp);
    axi_read_burst(id, addr, AXI_SIZE_8, AXI_BURST_INCR, beats, no_delay, data, resp);
  endtask

  task automatic axi_read_burst(input logic [3:0] id, input logic [31:0] addr,
                                input logic [2:0] size, input logic [1:0] burst, input int beats,
                                input bit no_delay, output logic [63:0] data[$],
                                output logic [1:0] resp);
    logic [1:0] beat_resp[$];
    axi_read_request(id, addr, size, burst, beats, no_delay, 1'b0, data, beat_resp);
    resp = 2'b00;
    foreach (beat_resp[beat]) begin
      if (beat_resp[beat] === 2'bxx || beat_resp[beat] > resp) resp = beat_resp[beat];
    end
  endtask

  // Returns the response of every beat, and 2'bxx as the last one if a reset
  // cut the burst short
  task automatic axi_read_request(input logic [3:0] id, input logic [31:0] addr,
                                  input logic [2:0] size, input logic [1:0] burst,
                                  input int beats, input bit no_delay, input bit rule_break,
                                  output logic [63:0] data[$], output logic [1:0] resp[$]);
    axi_request_t request;
    int           received;
    int           epoch;
    epoch = reset_epoch;
    request = '{
        id: id,
        addr: addr,
        len: 8'(beats - 1),
        size: size,
        burst: burst,
        delay: no_delay ? 8'd0 : 8'(random_delay()),
        rule_break: rule_break
    };
    ar_queue.push_back(request);
    data.delete();
    resp.delete();
    received = 0;
    while (received < beats) begin
      @(posedge clk);
      if (reset_epoch != epoch) begin
        resp.push_back(2'bxx);
        return;
      end
      for (int index = 0; index < r_queue.size() && received < beats; index++) begin
        if (r_queue[index].id == id) begin
          data.push_back(r_queue[index].data);
          resp.push_back(r_queue[index].resp);
          if (r_queue[index].last != (received == beats - 1)) begin
            $error("AXI read 0x%08h: RLAST %0b on beat %0d of %0d", addr, r_queue[index].last,
                   received, beats);
            error_count++;
          end
          r_queue.delete(index);
          index--;
          received++;
        end
      end
    end
  endtask

  // ===========================================================================
  // APB host
  // ===========================================================================

  logic   run_known = 1'b0;
  longint run_cycle = 0;

  // Returns error = 1'bx when a reset cuts the access short
  task automatic apb_access(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                            input bit mark_run, output logic [31:0] rdata, output logic error);
    rdata = 'x;
    error = 1'bx;
    @(posedge clk);
    if (reset_request) return;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= wdata;
    pstrb   <= write ? 4'hF : 4'h0;
    pprot   <= 3'b000;

    // The run cycle E is the access phase, which is the next cycle
    if (mark_run) begin
      run_cycle = cycle + 2;
      run_known = 1'b1;
    end

    @(posedge clk);
    if (reset_request) begin
      psel <= 1'b0;
      return;
    end
    penable <= 1'b1;
    do begin
      @(posedge clk);
      if (reset_request) begin
        psel    <= 1'b0;
        penable <= 1'b0;
        return;
      end
      if (mark_run && !pready && cycle == run_cycle) begin
        $error("APB: RUN write held in its access phase, so cycle E is ambiguous");
        error_count++;
      end
    end while (!pready);
    rdata = prdata;
    error = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  // APB view after the halt, logged at the halt cycle
  longint halt_cycle;

  task automatic log_apb_status();
    logic [31:0] status;
    logic [31:0] cause;
    logic [31:0] pc;
    logic [31:0] tval;
    logic [31:0] start_pc;
    apb_read(APB_STATUS, status);
    apb_read(APB_TRAP_CAUSE, cause);
    apb_read(APB_TRAP_PC, pc);
    apb_read(APB_TRAP_TVAL, tval);
    apb_read(APB_START_PC, start_pc);
    $fwrite(log_file, "%08d S %02h %02h %03h %08h %03h\n", halt_cycle, status[7:0], cause[7:0],
            pc[10:0], tval, start_pc[10:0]);
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    logic        error;
    apb_access(1'b1, addr, wdata, 1'b0, rdata, error);
    if (error !== 1'b0) begin
      $error("APB write 0x%03h: PSLVERR or cut short", addr);
      error_count++;
    end
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] rdata);
    logic error;
    apb_access(1'b0, addr, 32'h0, 1'b0, rdata, error);
    if (error !== 1'b0) begin
      $error("APB read 0x%03h: PSLVERR or cut short", addr);
      error_count++;
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  typedef struct {
    longint      cycle;
    bit          is_time;
    int          line;
    bit          level;
    logic [63:0] value;
    longint      step;
    bit          read;
    logic [3:0]  strobe;
  } stim_event_t;

  stim_event_t        stim_events       [$];
  stim_event_t        apb_events        [$];
  // Trace port events, by cycle from E, handed to the sink once E is known
  stim_event_t        atb_events        [$];
  // Access cycle of the last stimulus write of RUN or STEP, after which the
  // next halt ends the test
  longint             last_start = 0;
  logic        [63:0] time_base = 64'd0;
  longint             time_step = 1;
  longint             time_start = 0;

  // Drives the values of the cycle that starts at this edge
  always @(posedge clk) begin
    longint next_rel;
    if (!run_known || cycle + 1 < run_cycle) begin
      irq      <= '0;
      sys_time <= '0;
    end else begin
      next_rel = cycle + 1 - run_cycle;
      while (stim_events.size() != 0 && stim_events[0].cycle <= next_rel) begin
        if (stim_events[0].is_time) begin
          time_base  = stim_events[0].value;
          time_step  = stim_events[0].step;
          time_start = stim_events[0].cycle;
        end else begin
          irq[stim_events[0].line] <= stim_events[0].level;
        end
        void'(stim_events.pop_front());
      end
      sys_time <= time_base + 64'(time_step * (next_rel - time_start));
    end
  end

  // ===========================================================================
  // DMA registers and background traffic
  // ===========================================================================

  localparam int BACKGROUND_FIRST = 4;
  localparam int POLL_INTERVAL = 16;
  localparam logic [11:0] DMA_WINDOW = 12'h400;
  localparam logic [11:0] REG_SUMMARY = 12'h600;
  localparam logic [11:0] REG_SRC = 12'h00;
  localparam logic [11:0] REG_DST = 12'h04;
  localparam logic [11:0] REG_ACNT = 12'h08;
  localparam logic [11:0] REG_BCNT = 12'h0C;
  localparam logic [11:0] REG_CCNT = 12'h10;
  localparam logic [11:0] REG_SRC_BSTRIDE = 12'h14;
  localparam logic [11:0] REG_DST_BSTRIDE = 12'h18;
  localparam logic [11:0] REG_SRC_CSTRIDE = 12'h1C;
  localparam logic [11:0] REG_DST_CSTRIDE = 12'h20;
  localparam logic [11:0] REG_CFG = 12'h24;
  localparam logic [11:0] REG_CTRL = 12'h28;
  localparam logic [11:0] REG_STATUS = 12'h2C;
  localparam logic [31:0] STATUS_DONE_VALUE = 32'h2;
  localparam int DMA_IDLE_LIMIT = 2_000_000;

  // Background regions, each 4 KiB in the VMEM and 2 KiB in the DMEM. The
  // channels read one half of each memory and write the other.
  localparam logic [31:0] BG_VMEM_SOURCE = AXI_VMEM_BASE + 32'h0001_8000;
  localparam logic [31:0] BG_VMEM_TARGET = AXI_VMEM_BASE + 32'h0003_8000;
  localparam logic [31:0] BG_DMEM_SOURCE = AXI_DMEM_BASE + 32'h0000_5000;
  localparam logic [31:0] BG_DMEM_TARGET = AXI_DMEM_BASE + 32'h0000_D000;
  localparam logic [31:0] BG_AXI_TO_VMEM = 32'h8E00_0000;
  localparam logic [31:0] BG_VMEM_TO_AXI = 32'h8E01_0000;
  localparam logic [31:0] BG_AXI_TO_DMEM = 32'h8E02_0000;
  localparam logic [31:0] BG_DMEM_TO_AXI = 32'h8E03_0000;
  localparam int BG_FRAMES = 8;

  typedef struct {
    logic [31:0] source;
    logic [31:0] target;
    logic [31:0] local_source;
    logic [31:0] local_target;
    int          bytes;
    logic [31:0] config_word;
  } background_channel_t;

  // Channels 4 to 7: AXI to VMEM, VMEM to AXI, AXI to DMEM, DMEM to AXI
  background_channel_t background[4] = '{
      '{BG_AXI_TO_VMEM, BG_VMEM_TARGET - AXI_VMEM_BASE, 32'h0, BG_VMEM_TARGET, 4096, 32'h4},
      '{BG_VMEM_SOURCE - AXI_VMEM_BASE, BG_VMEM_TO_AXI, BG_VMEM_SOURCE, 32'h0, 4096, 32'h1},
      '{BG_AXI_TO_DMEM, BG_DMEM_TARGET - AXI_DMEM_BASE, 32'h0, BG_DMEM_TARGET, 2048, 32'h8},
      '{BG_DMEM_SOURCE - AXI_DMEM_BASE, BG_DMEM_TO_AXI, BG_DMEM_SOURCE, 32'h0, 2048, 32'h2}
  };

  bit  background_on = 1'b0;
  int  background_seed = 1;

  function automatic logic [11:0] dma_register(int channel, logic [11:0] offset);
    return DMA_WINDOW + 12'(channel * 'h40) + offset;
  endfunction

  // Independent pattern of each background source
  function automatic logic [63:0] background_word(int channel, int offset);
    logic [63:0] word;
    for (int index = 0; index < 8; index++)
    word[8*index+:8] = 8'((offset + index) * 37 + channel * 101 + background_seed * 13
                          + ((offset + index) >> 8) * 7);
    return word;
  endfunction

  task automatic local_fill(input logic [31:0] address, input int bytes, input int channel,
                            input bit inverted);
    logic [63:0] data[$];
    logic [ 1:0] resp;
    for (int offset = 0; offset < bytes; offset += 256) begin
      data.delete();
      for (int word = 0; word < 32; word++)
      data.push_back(inverted ? ~background_word(channel, offset + 8 * word)
                              : background_word(channel, offset + 8 * word));
      axi_write(4'(channel), address + 32'(offset), data, full_strobes(32), 1'b0, resp);
      if (resp !== 2'b00) begin
        $error("background fill at 0x%08h answered %b", address + 32'(offset), resp);
        error_count++;
      end
    end
  endtask

  task automatic dma_program(input int channel, input logic [31:0] source,
                             input logic [31:0] target, input int acnt, input int bcnt,
                             input int ccnt, input logic [31:0] config_word);
    apb_write(dma_register(channel, REG_SRC), source);
    apb_write(dma_register(channel, REG_DST), target);
    apb_write(dma_register(channel, REG_ACNT), 32'(acnt));
    apb_write(dma_register(channel, REG_BCNT), 32'(bcnt));
    apb_write(dma_register(channel, REG_CCNT), 32'(ccnt));
    apb_write(dma_register(channel, REG_SRC_BSTRIDE), 32'h0);
    apb_write(dma_register(channel, REG_DST_BSTRIDE), 32'h0);
    apb_write(dma_register(channel, REG_SRC_CSTRIDE), 32'h0);
    apb_write(dma_register(channel, REG_DST_CSTRIDE), 32'h0);
    apb_write(dma_register(channel, REG_CFG), config_word);
    apb_write(dma_register(channel, REG_CTRL), 32'h1);
  endtask

  task automatic background_start();
    for (int index = 0; index < 4; index++) begin
      int channel;
      channel = BACKGROUND_FIRST + index;

      // Sources hold the pattern and targets its inverse
      for (int offset = 0; offset < background[index].bytes; offset += 8) begin
        if (background[index].local_source == 0)
          u_axi_memory.write_word(background[index].source + 32'(offset),
                                  background_word(channel, offset));
        else u_axi_memory.write_word(background[index].target + 32'(offset),
                                     ~background_word(channel, offset));
      end
      if (background[index].local_source != 0)
        local_fill(background[index].local_source, background[index].bytes, channel, 1'b0);
      else local_fill(background[index].local_target, background[index].bytes, channel, 1'b1);

      dma_program(channel, background[index].source, background[index].target,
                  background[index].bytes, 1, BG_FRAMES, background[index].config_word);
    end
  endtask

  // Every START of a background channel, by its APB access cycle, written for
  // the reference model with +bg_starts=F
  longint bg_start_cycles[$];
  int     bg_start_channels[$];

  always @(posedge clk) begin
    if (rst_n && psel && penable && pready && pwrite && pwdata[0] && paddr >= DMA_WINDOW
        && paddr < DMA_WINDOW + 12'(DMA_CHANNELS * 'h40) && paddr[5:0] == REG_CTRL[5:0]
        && int'((paddr - DMA_WINDOW) >> 6) >= BACKGROUND_FIRST) begin
      bg_start_cycles.push_back(cycle);
      bg_start_channels.push_back(int'((paddr - DMA_WINDOW) >> 6));
    end
  end

  task automatic write_bg_starts();
    string path;
    int    file;
    if (!$value$plusargs("bg_starts=%s", path)) return;
    file = $fopen(path, "w");
    if (file == 0) begin
      $error("cannot write %s", path);
      error_count++;
      return;
    end
    foreach (bg_start_cycles[index])
    $fwrite(file, "%0d %0d\n", bg_start_cycles[index] - run_cycle, bg_start_channels[index]);
    $fclose(file);
  endtask

  task automatic dma_wait_idle();
    logic [31:0] summary;
    int          polls;
    polls = 0;
    forever begin
      apb_read(REG_SUMMARY, summary);
      if (summary[7:0] == 8'h00) break;
      polls++;
      if (polls * 4 > DMA_IDLE_LIMIT) begin
        $error("DMA still busy (SUMMARY 0x%08h) long after the halt", summary);
        error_count++;
        break;
      end
      repeat (POLL_INTERVAL) @(posedge clk);
    end
  endtask

  // Status of the channels the program owns, logged at the halt cycle
  task automatic log_dma_status();
    logic [31:0] status;
    for (int channel = 0; channel < (background_on ? BACKGROUND_FIRST : DMA_CHANNELS); channel++)
    begin
      apb_read(dma_register(channel, REG_STATUS), status);
      $fwrite(log_file, "%08d G %01h %02h\n", halt_cycle, channel, status[7:0]);
    end
  endtask

  // Every background target must hold its source pattern
  task automatic background_check();
    logic [31:0] status;
    logic [63:0] data   [$];
    logic [ 1:0] resp;
    int          wrong;
    for (int index = 0; index < 4; index++) begin
      int channel;
      channel = BACKGROUND_FIRST + index;
      apb_read(dma_register(channel, REG_STATUS), status);
      if (status[7:0] !== STATUS_DONE_VALUE[7:0]) begin
        $error("background channel %0d ended with STATUS 0x%02h", channel, status[7:0]);
        error_count++;
      end
      wrong = 0;
      if (background[index].local_target == 0) begin
        for (int offset = 0; offset < background[index].bytes; offset += 8)
        if (u_axi_memory.read_word(background[index].target + 32'(offset))
            !== background_word(channel, offset))
          wrong++;
      end else begin
        for (int offset = 0; offset < background[index].bytes; offset += 256) begin
          axi_read(4'(channel), background[index].local_target + 32'(offset), 32, 1'b0, data,
                   resp);
          // Parity injection also inverts the parity of background writes
          if (resp !== 2'b00 && !(resp === 2'b10 && parity_injected)) begin
            $error("background read-back at 0x%08h answered %b",
                   background[index].local_target + 32'(offset), resp);
            error_count++;
          end
          foreach (data[word])
          if (data[word] !== background_word(channel, offset + 8 * word)) wrong++;
        end
      end
      if (wrong != 0) begin
        $error("background channel %0d: %0d words of its target differ from the source",
               channel, wrong);
        error_count++;
      end
    end
    $display("background: %0d re-arms during the run, %0d read and %0d write beats on the %s",
             rearm_count, run_read_beats, run_write_beats,
             $sformatf("manager port in %0d cycles", halt_cycle));
  endtask

  // Manager-port beats between the run cycle and the halt
  int run_read_beats = 0;
  int run_write_beats = 0;
  always @(posedge clk) begin
    if (run_known && cycle >= run_cycle && !halted_seen) begin
      if (m_rvalid && m_rready) run_read_beats++;
      if (m_wvalid && m_wready) run_write_beats++;
    end
  end

  // ===========================================================================
  // Run-time APB: stimulus writes and background re-arming
  // ===========================================================================

  // Between RUN and the halt this block owns the APB port. Stimulus writes
  // have their access phase in their exact cycle, and the background poller
  // uses the bus only where it cannot meet one of them.
  typedef enum logic [1:0] {
    BUS_IDLE,
    BUS_SETUP,
    BUS_ACCESS
  } runtime_state_t;

  bit             runtime_bus = 1'b0;
  bit             runtime_stop = 1'b0;
  runtime_state_t runtime_state = BUS_IDLE;
  bit             runtime_stim = 1'b0;
  bit             runtime_write = 1'b0;
  logic    [11:0] runtime_addr;
  longint         poll_due = 0;
  int             rearm_channel = -1;
  int             rearm_count = 0;

  function automatic bit stim_near(longint next_setup);
    return apb_events.size() != 0 && run_cycle + apb_events[0].cycle - 1 <= next_setup + 2;
  endfunction

  // Drives the setup phase of the next transfer, if one is due in the next cycle
  task automatic runtime_start(output bit started);
    started = 1'b1;
    if (apb_events.size() != 0 && cycle + 1 == run_cycle + apb_events[0].cycle - 1) begin
      psel         <= 1'b1;
      penable      <= 1'b0;
      pwrite       <= !apb_events[0].read;
      paddr        <= 12'(apb_events[0].line);
      pwdata       <= apb_events[0].value[31:0];
      pstrb        <= apb_events[0].read ? 4'h0 : apb_events[0].strobe;
      pprot        <= 3'b000;
      runtime_stim <= 1'b1;
    end else if (background_on && !runtime_stop && cycle >= poll_due && !stim_near(cycle + 1))
    begin
      psel          <= 1'b1;
      penable       <= 1'b0;
      pwrite        <= rearm_channel >= 0;
      paddr         <= rearm_channel >= 0 ? dma_register(rearm_channel, REG_CTRL) : REG_SUMMARY;
      pwdata        <= 32'h1;
      pstrb         <= rearm_channel >= 0 ? 4'hF : 4'h0;
      pprot         <= 3'b000;
      runtime_stim  <= 1'b0;
      runtime_write <= rearm_channel >= 0;
    end else begin
      started = 1'b0;
    end
  endtask

  always @(posedge clk) begin
    bit started;
    if (!runtime_bus || !rst_n) begin
      runtime_state <= BUS_IDLE;
    end else begin
      case (runtime_state)
        BUS_IDLE: begin
          runtime_start(started);
          if (started) runtime_state <= BUS_SETUP;
        end
        BUS_SETUP: begin
          penable       <= 1'b1;
          runtime_state <= BUS_ACCESS;
        end
        default: begin
          if (!pready || pslverr) begin
            $error("run-time APB %s 0x%03h: PREADY %b PSLVERR %b", pwrite ? "write" : "read",
                   paddr, pready, pslverr);
            error_count++;
          end
          if (runtime_stim) begin
            if (apb_events[0].read) begin
              if (rel_cycle() != apb_events[0].cycle) begin
                $error("stimulus APB read of cycle %0d performed in cycle %0d",
                       apb_events[0].cycle, rel_cycle());
                error_count++;
              end
              $fwrite(log_file, "%08d B %03h %08h\n", apb_events[0].cycle, paddr, prdata);
            end
            void'(apb_events.pop_front());
          end else if (runtime_write) begin
            rearm_count++;
            rearm_channel = -1;
            poll_due      = cycle + 1;
          end else begin
            // Re-arm the lowest background channel that has finished
            for (int channel = DMA_CHANNELS - 1; channel >= BACKGROUND_FIRST; channel--)
              if (!prdata[channel]) rearm_channel = channel;
            poll_due = rearm_channel >= 0 ? cycle + 1 : cycle + POLL_INTERVAL;
          end

          // A stimulus write may follow in the very next cycle
          runtime_start(started);
          if (started) begin
            runtime_state <= BUS_SETUP;
          end else begin
            psel          <= 1'b0;
            penable       <= 1'b0;
            runtime_state <= BUS_IDLE;
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Trace set-up and port events
  // ===========================================================================

  localparam int ATB_EVENT_READY = 0;
  localparam int ATB_EVENT_FLUSH = 1;
  localparam int ATB_EVENT_FIRST = 2;

  // Every program is traced unless it runs with +trace=0. The program's own
  // set-up writes come after these, so a program can change any field.
  localparam logic [31:0] TRACE_SYNC_DEFAULT = 32'd256;
  localparam logic [31:0] TRACE_CTRL_DEFAULT = 32'hF;
  localparam logic [ATB_ID_W-1:0] TRACE_ATID_DEFAULT = 7'h15;

  // TRC_ATID as the encoder holds it, and its value a cycle earlier, from
  // which a transfer that first appears in this cycle was loaded
  localparam logic [ATB_ID_W-1:0] TRACE_ATID_RESET = 7'h01;

  logic [ATB_ID_W-1:0] atid_register = TRACE_ATID_RESET;
  logic [ATB_ID_W-1:0] atid_loaded = TRACE_ATID_RESET;
  logic                trace_enabled = 1'b0;
  logic                atvalid_prev = 1'b0;
  logic                atready_prev = 1'b0;
  int                  atid_errors = 0;

  task automatic trace_setup();
    int          trace_on;
    logic [31:0] period;
    trace_on = 1;
    period   = TRACE_SYNC_DEFAULT;
    void'($value$plusargs("trace=%d", trace_on));
    void'($value$plusargs("trace_sync=%d", period));
    if (trace_on == 0) return;
    apb_write(APB_TRC_ATID, 32'(TRACE_ATID_DEFAULT));
    apb_write(APB_TRC_SYNC, period);
    apb_write(APB_TRC_CTRL, TRACE_CTRL_DEFAULT);
  endtask

  // A flush can complete while a SYNC that follows its OVERFLOW is still in
  // the FIFO, so the run ends only once STATUS.EMPTY is set
  localparam int TRACE_EMPTY_POLLS = 1000;
  localparam int TRACE_STATUS_EMPTY = 16;

  task automatic trace_wait_empty();
    logic [31:0] status;
    for (int poll = 0; poll < TRACE_EMPTY_POLLS; poll++) begin
      apb_read(APB_TRC_STATUS, status);
      if (status[TRACE_STATUS_EMPTY]) return;
    end
    $error("TRC_STATUS 0x%08h: trace not empty after %0d reads", status, TRACE_EMPTY_POLLS);
    error_count++;
  endtask

  task automatic trace_events_start();
    foreach (atb_events[index]) begin
      if (atb_events[index].line == ATB_EVENT_FLUSH)
        u_atb_sink.schedule_flush(run_cycle + atb_events[index].cycle);
      else u_atb_sink.schedule_ready(run_cycle + atb_events[index].cycle, atb_events[index].level);
    end
  endtask

  // Every new transfer carries TRC_ATID of the cycle before it, and the
  // capture notes each write of the trace registers
  always @(posedge clk) begin
    if (!rst_n) begin
      atid_register <= TRACE_ATID_RESET;
      atid_loaded   <= TRACE_ATID_RESET;
      trace_enabled <= 1'b0;
      atvalid_prev  <= 1'b0;
      atready_prev  <= 1'b0;
    end else begin
      // TRC_ATID takes a write only between traces
      if (psel && penable && pready && pwrite && paddr == APB_TRC_CTRL && pstrb[0])
        trace_enabled <= pwdata[0];
      if (psel && penable && pready && pwrite && paddr == APB_TRC_ATID && pstrb[0]
          && !trace_enabled)
        atid_register <= pwdata[ATB_ID_W-1:0];
      if (psel && penable && pready && pwrite && paddr inside {APB_TRC_CTRL, APB_TRC_SYNC,
                                                               APB_TRC_ATID})
        u_atb_sink.capture_lines.push_back($sformatf("%0d W %03h %08h", cycle, paddr, pwdata));
      if (atvalid && (!atvalid_prev || atready_prev) && atid !== atid_loaded) begin
        atid_errors++;
        if (atid_errors <= UNKNOWN_REPORTS)
          $error("ATB ID 0x%02h in cycle %0d, TRC_ATID held 0x%02h when it was loaded", atid,
                 cycle, atid_loaded);
      end
      atid_loaded  <= atid_register;
      atvalid_prev <= atvalid;
      atready_prev <= atready;
    end
  end

  // ===========================================================================
  // Commit log
  // ===========================================================================

  int   log_file = 0;
  logic halted_seen = 1'b0;
  logic halted_prev = 1'b1;

  function automatic longint rel_cycle();
    return cycle - run_cycle;
  endfunction

  // Maps the time of an assertion message to a cycle of this log
  always @(posedge clk)
    if (run_known && cycle == run_cycle)
      $display("commit log: cycle 0 ends at the clock edge of time %0t", $time);

  // 20 digits for each lane that the build has, lane LANES - 1 first
  function automatic string accumulator_text(input logic [LANES_MAX*2*ACC_PART_W-1:0] data);
    string text;
    text = "";
    for (int lane = LANES - 1; lane >= 0; lane--)
      text = {text, $sformatf("%020h", data[2*ACC_PART_W*lane+:2*ACC_PART_W])};
    return text;
  endfunction

  function automatic void trace_before_run(string kind);
    if (!run_known || cycle < run_cycle) begin
      $error("trace %s event before the run cycle", kind);
      error_count++;
    end
  endfunction

  always @(posedge clk) begin
    if (log_file != 0 && rst_n) begin
      for (int stream = 0; stream < 2; stream++) begin
        if (dut.trace_issue[stream].valid) begin
          trace_before_run("I");
          $fwrite(log_file, "%08d I %01h %03h\n", rel_cycle(), stream, dut.trace_issue[stream].pc);
        end
      end

      for (int port = 0; port < TRACE_SRF_PORTS; port++) begin
        if (dut.trace_srf[port].valid) begin
          trace_before_run("R");
          $fwrite(log_file, "%08d R %02h %08h\n", rel_cycle(), dut.trace_srf[port].idx,
                  dut.trace_srf[port].data);
        end
      end

      for (int port = 0; port < 2; port++) begin
        if (dut.trace_pred[port].valid) begin
          trace_before_run("P");
          $fwrite(log_file, "%08d P %01h %01h\n", rel_cycle(), dut.trace_pred[port].idx,
                  dut.trace_pred[port].value);
        end
      end

      if (dut.trace_dmem.valid) begin
        trace_before_run("D");
        $fwrite(log_file, "%08d D %04h %01h %08h\n", rel_cycle(), dut.trace_dmem.addr,
                dut.trace_dmem.size, dut.trace_dmem.data);
      end

      for (int port = 0; port < TRACE_VRF_PORTS; port++) begin
        if (dut.trace_vrf[port].valid) begin
          trace_before_run("V");
          $fwrite(log_file, "%08d V %02h %016h %0128h\n", rel_cycle(), dut.trace_vrf[port].idx,
                  dut.trace_vrf[port].mask, dut.trace_vrf[port].data);
        end
      end

      for (int port = 0; port < 2; port++) begin
        if (dut.trace_vpred[port].valid) begin
          trace_before_run("Q");
          $fwrite(log_file, "%08d Q %01h %016h %016h\n", rel_cycle(), dut.trace_vpred[port].idx,
                  dut.trace_vpred[port].mask, dut.trace_vpred[port].value);
        end
      end

      for (int port = 0; port < 2; port++) begin
        if (dut.trace_acc[port].valid) begin
          trace_before_run("A");
          $fwrite(log_file, "%08d A %01h %s\n", rel_cycle(), dut.trace_acc[port].idx,
                  accumulator_text(dut.trace_acc[port].data));
        end
      end

      for (int port = 0; port < 2; port++) begin
        if (dut.trace_vmem[port].valid) begin
          trace_before_run("M");
          $fwrite(log_file, "%08d M %05h %016h %0128h\n", rel_cycle(), dut.trace_vmem[port].addr,
                  dut.trace_vmem[port].mask, dut.trace_vmem[port].data);
        end
      end

      for (int port = 0; port < TRACE_CSR_PORTS; port++) begin
        if (dut.trace_csr[port].valid) begin
          trace_before_run("C");
          $fwrite(log_file, "%08d C %03h %08h\n", rel_cycle(), dut.trace_csr[port].addr,
                  dut.trace_csr[port].data);
        end
      end

      // Interrupt entry: cause 0x20 plus the line, EPC and ESEQ
      if (dut.trace_trap.valid) begin
        trace_before_run("T");
        $fwrite(log_file, "%08d T %02h %03h %08h\n", rel_cycle(),
                dut.trace_trap.irq ? 8'h20 + 8'(dut.trace_trap.line) : 8'(dut.trace_trap.cause),
                dut.trace_trap.pc, dut.trace_trap.tval);
      end

      if (run_known && cycle >= run_cycle && halted && !halted_prev) begin
        $fwrite(log_file, "%08d H\n", rel_cycle());
        if (rel_cycle() > last_start && !halted_seen) begin
          halt_cycle  = rel_cycle();
          halted_seen = 1'b1;
        end
      end
    end
    halted_prev <= rst_n ? halted : 1'b1;
  end

  // ===========================================================================
  // MMRF, template and second scale writes
  // ===========================================================================

  always @(posedge clk) begin
    if (log_file != 0 && rst_n) begin
      if (dut.trace_mmrf.valid) begin
        trace_before_run("X");
        $fwrite(log_file, "%08d X %01h %01h %01h %0128h\n", rel_cycle(), dut.trace_mmrf.col,
                dut.trace_mmrf.matrix, dut.trace_mmrf.index, dut.trace_mmrf.data);
      end
      // SC1 of a vbfp.red1 that shares its packet with a vbfp.red0
      if (dut.trace_csr_sc_v1.valid) begin
        trace_before_run("C");
        $fwrite(log_file, "%08d C %03h %08h\n", rel_cycle(), dut.trace_csr_sc_v1.addr,
                dut.trace_csr_sc_v1.data);
      end
      for (int port = 0; port < 2; port++) begin
        if (dut.trace_tmem[port].valid) begin
          trace_before_run("W");
          $fwrite(log_file, "%08d W %02h %096h\n", rel_cycle(), dut.trace_tmem[port].index,
                  dut.trace_tmem[port].data);
        end
      end
    end
  end

  // ===========================================================================
  // Interrupt request to the SoC
  // ===========================================================================

  // Every change of o_irq from the run cycle on, logged only with +irq_out=1
  bit   irq_out_log = 1'b0;
  logic irq_out_logged = 1'b0;

  initial void'($value$plusargs("irq_out=%d", irq_out_log));

  always @(posedge clk) begin
    if (irq_out_log && log_file != 0 && rst_n && run_known && cycle >= run_cycle &&
        irq_out !== irq_out_logged) begin
      $fwrite(log_file, "%08d O %01h\n", rel_cycle(), irq_out);
      irq_out_logged <= irq_out;
    end
  end

  // ===========================================================================
  // AXI template accesses during the run
  // ===========================================================================

  // Every access must have its response within the window, which the model
  // keeps free of core accesses to the same templates
  localparam int AXI_STIM_WINDOW = 64;

  typedef struct {
    longint      cycle;
    bit          write;
    logic [31:0] address;
    int          beats;
    logic [63:0] words[$];
  } axi_stim_t;

  axi_stim_t axi_stim[$];
  int        axi_stim_busy = 0;

  function automatic bit axi_stim_parse(input string line);
    string     tokens[$];
    string     token;
    axi_stim_t item;
    logic [63:0] word;
    token = "";
    for (int position = 0; position <= line.len(); position++) begin
      if (position == line.len() || line[position] inside {" ", "\t", "\n", "\r"}) begin
        if (token.len() != 0) tokens.push_back(token);
        token = "";
      end else begin
        token = {token, string'(line[position])};
      end
    end
    if (tokens.size() < 4) return 1'b0;
    item.cycle = tokens[0].atoi();
    item.write = tokens[1] == "axiw";
    if ($sscanf(tokens[2], "%h", item.address) != 1 || item.address[2:0] != 3'd0) return 1'b0;
    if (item.write) begin
      for (int index = 3; index < tokens.size(); index++) begin
        if ($sscanf(tokens[index], "%h", word) != 1) return 1'b0;
        item.words.push_back(word);
      end
      item.beats = tokens.size() - 3;
    end else begin
      if (tokens.size() != 4) return 1'b0;
      item.beats = tokens[3].atoi();
    end
    if (item.beats < 1 || item.beats > 256 || item.cycle < 0) return 1'b0;
    axi_stim.push_back(item);
    return 1'b1;
  endfunction

  task automatic axi_stim_access(input axi_stim_t item, input logic [3:0] id);
    logic [63:0] data[$];
    logic [ 7:0] strb[$];
    logic [ 1:0] resp;
    if (item.write) begin
      foreach (item.words[index]) strb.push_back(8'hFF);
      axi_write(id, item.address, item.words, strb, 1'b0, resp);
    end else begin
      axi_read(id, item.address, item.beats, 1'b0, data, resp);
      foreach (data[index])
      $fwrite(log_file, "%08d Y %08h %016h\n", item.cycle, item.address + 32'(8 * index),
              data[index]);
    end
    $display("AXI stimulus at cycle %0d: %0d beats done at cycle %0d", item.cycle, item.beats,
             rel_cycle());
    if (resp !== 2'b00) begin
      $error("AXI stimulus at cycle %0d: response %b", item.cycle, resp);
      error_count++;
    end
    if (rel_cycle() > item.cycle + AXI_STIM_WINDOW) begin
      $error("AXI stimulus at cycle %0d: done at cycle %0d, after its window", item.cycle,
             rel_cycle());
      error_count++;
    end
  endtask

  // Every event starts at its own cycle, each with an ID of its own, so that
  // concurrent bursts never take each other's responses
  initial begin
    axi_stim_t access;
    int        started;
    wait (run_known);
    axi_stim.sort() with (item.cycle);
    started = 0;
    while (axi_stim.size() != 0) begin
      while (rel_cycle() < axi_stim[0].cycle) @(posedge clk);
      access = axi_stim.pop_front();
      axi_stim_busy++;
      fork
        automatic axi_stim_t forked = access;
        automatic logic [3:0] id = 4'(started);
        begin
          axi_stim_access(forked, id);
          axi_stim_busy--;
        end
      join_none
      started++;
    end
  end

  // ===========================================================================
  // Debug counters
  // ===========================================================================

  // The clear ahead of RUN has its access phase this many cycles before E
  localparam int COUNTER_CLEAR_LEAD = 3;
  localparam logic [31:0] COUNTER_RUN_CLEAR = 32'h3;

  longint counter_clear_cycle = 0;

  // Zero-wait-state access that also gives the cycle of its access phase
  task automatic counter_access(input logic write, input logic [11:0] addr,
                                input logic [31:0] wdata, output logic [31:0] rdata,
                                output longint access_cycle);
    @(posedge clk);
    psel         <= 1'b1;
    penable      <= 1'b0;
    pwrite       <= write;
    paddr        <= addr;
    pwdata       <= wdata;
    pstrb        <= write ? 4'hF : 4'h0;
    pprot        <= 3'b000;
    access_cycle = cycle + 2;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    rdata = prdata;
    if (pready !== 1'b1 || pslverr !== 1'b0) begin
      $error("counter APB %s 0x%03h: PREADY %b PSLVERR %b", write ? "write" : "read", addr,
             pready, pslverr);
      error_count++;
    end
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic counters_clear();
    logic [31:0] rdata;
    counter_access(1'b1, APB_CNT_CTRL, COUNTER_RUN_CLEAR, rdata, counter_clear_cycle);
  endtask

  function automatic void counters_check_clear();
    if (run_cycle - counter_clear_cycle != COUNTER_CLEAR_LEAD) begin
      $error("counter clear in cycle %0d, RUN in cycle %0d", counter_clear_cycle, run_cycle);
      error_count++;
    end
  endfunction

  function automatic void log_counter(input logic [11:0] addr, input logic [31:0] value);
    $fwrite(log_file, "%08d K %03h %08h\n", halt_cycle, CSR_CNT_BASE + 12'((addr - APB_CNT_BASE) / 4),
            value);
  endfunction

  // Values are logged as held in H + 1. While RUN is set, CNT_CYCLE and
  // CNT_HOLD_DEBUG of the halted core gain one a cycle, so a later read is
  // taken back by the cycles since H + 1.
  task automatic counters_log();
    logic [31:0] control;
    logic [31:0] value;
    logic [63:0] cycles;
    longint      access;
    longint      since;
    counter_access(1'b0, APB_CNT_CTRL, 32'h0, control, access);
    log_counter(APB_CNT_CTRL, control);

    counter_access(1'b0, APB_CNT_CYCLE_LO, 32'h0, value, access);
    since = control[CNT_CTRL_RUN] ? access - run_cycle - halt_cycle - 1 : 0;
    cycles[31:0] = value;
    counter_access(1'b0, APB_CNT_CYCLE_HI, 32'h0, value, access);
    cycles[63:32] = value;
    cycles -= 64'(since);
    log_counter(APB_CNT_CYCLE_LO, cycles[31:0]);
    log_counter(APB_CNT_CYCLE_HI, cycles[63:32]);

    for (logic [11:0] addr = APB_CNT_ISSUE_SU; addr <= APB_CNT_LATE_TRIG; addr += 12'h4) begin
      counter_access(1'b0, addr, 32'h0, value, access);
      if (addr == APB_CNT_HOLD_DEBUG && control[CNT_CTRL_RUN])
        value -= 32'(access - run_cycle - halt_cycle - 1);
      log_counter(addr, value);
    end
  endtask

  // Manager-port beats under the counter rules, as seen on the port. An event
  // counts at the end of the next cycle, and the core's CNT_CTRL write wins.
  logic [31:0] port_beats;
  logic [ 1:0] port_beats_previous;
  logic        port_beats_run;

  always @(posedge clk) begin
    logic        core_write;
    logic        apb_write;
    logic [31:0] value;
    if (!rst_n) begin
      port_beats          <= '0;
      port_beats_previous <= '0;
      port_beats_run      <= 1'b1;
    end else begin
      core_write = 1'b0;
      value      = pwdata;
      for (int port = 0; port < TRACE_CSR_PORTS; port++) begin
        if (dut.trace_csr[port].valid && dut.trace_csr[port].addr == CSR_CNT_BASE) begin
          core_write = 1'b1;
          value      = dut.trace_csr[port].data;
        end
      end
      apb_write = psel && penable && pwrite && paddr == APB_CNT_CTRL && pstrb[0];
      if ((core_write || apb_write) && value[CNT_CTRL_CLEAR]) port_beats <= '0;
      else if (port_beats_run) port_beats <= port_beats + 32'(port_beats_previous);
      if (core_write || apb_write) port_beats_run <= value[CNT_CTRL_RUN];
      port_beats_previous <= 2'(m_rvalid && m_rready) + 2'(m_wvalid && m_wready);
    end
  end

  // Once every channel is idle the count must match the port, and it is
  // logged for the model.
  task automatic counters_dma_check();
    logic [31:0] value;
    longint      access;
    counter_access(1'b0, APB_CNT_DMA_BEATS, 32'h0, value, access);
    if (value !== port_beats) begin
      $error("CNT_DMA_BEATS 0x%08h, manager port moved 0x%08h beats", value, port_beats);
      error_count++;
    end
    log_counter(APB_CNT_DMA_BEATS, value);
  endtask

  // ===========================================================================
  // Cycle watchdog
  // ===========================================================================

  longint max_cycles = 200000;

  // Counts from the run cycle in a program test, and from time zero otherwise
  always @(posedge clk) begin
    if (cycle > (run_known ? run_cycle : 0) + max_cycles) begin
      $error("watchdog: test still running %0d cycles after its start", max_cycles);
      error_count++;
      finish_test();
    end
  end

  // ===========================================================================
  // Files
  // ===========================================================================

  task automatic load_image(input string path);
    int          file;
    int          fields;
    logic [31:0] address;
    logic [63:0] word;
    logic [31:0] burst_addr;
    logic [63:0] burst_data [$];
    logic [ 7:0] burst_strb [$];
    logic [ 1:0] resp;
    int          line_count;

    file = $fopen(path, "r");
    if (file == 0) begin
      $error("cannot open load image %s", path);
      error_count++;
      return;
    end
    line_count = 0;
    while (!$feof(
        file
    )) begin
      fields = $fscanf(file, "%h %h\n", address, word);
      if (fields != 2) begin
        if (!$feof(file)) begin
          $error("load image %s: unparsed line after %0d lines", path, line_count);
          error_count++;
        end
        break;
      end
      line_count++;

      // Words of the manager-side memory go in through its back door
      if (u_axi_memory.in_memory(address)) begin
        u_axi_memory.write_word(address, word);
        continue;
      end

      // A burst stays inside one 4 KiB page and holds at most 256 beats
      if (burst_data.size() != 0 && (address != burst_addr + 32'(8 * burst_data.size())
          || address[11:0] == 12'h000 || burst_data.size() == 256)) begin
        axi_write(4'(random_next()), burst_addr, burst_data, burst_strb, 1'b0, resp);
        if (resp !== 2'b00) begin
          $error("load: write burst at 0x%08h answered %b", burst_addr, resp);
          error_count++;
        end
        burst_data.delete();
        burst_strb.delete();
      end
      if (burst_data.size() == 0) burst_addr = address;
      burst_data.push_back(word);
      burst_strb.push_back(8'hFF);
    end
    $fclose(file);
    if (burst_data.size() != 0) begin
      axi_write(4'(random_next()), burst_addr, burst_data, burst_strb, 1'b0, resp);
      if (resp !== 2'b00) begin
        $error("load: write burst at 0x%08h answered %b", burst_addr, resp);
        error_count++;
      end
    end
    $display("load image: %0d words from %s", line_count, path);
  endtask

  task automatic apply_apb_setup(input string path);
    int          file;
    logic [11:0] offset;
    logic [31:0] value;
    file = $fopen(path, "r");
    if (file == 0) begin
      $error("cannot open APB set-up %s", path);
      error_count++;
      return;
    end
    while ($fscanf(file, "%h %h\n", offset, value) == 2) begin
      apb_write(offset, value);
      if ((offset == APB_PARITY_INJ_LO || offset == APB_PARITY_INJ_HI) && value != 0)
        parity_injected = 1'b1;
    end
    if (!$feof(file)) begin
      $error("APB set-up %s: unparsed line", path);
      error_count++;
    end
    $fclose(file);
  endtask

  task automatic read_stimulus(input string path);
    int                 file;
    string              line;
    string              kind;
    longint             event_cycle;
    int                 first;
    int                 second;
    logic        [63:0] value;
    longint             step;
    int                 strobe;
    stim_event_t        item;

    file = $fopen(path, "r");
    if (file == 0) begin
      $error("cannot open stimulus %s", path);
      error_count++;
      return;
    end
    while ($fgets(
        line, file
    ) != 0) begin
      if (line.len() <= 1) continue;
      if ($sscanf(line, "%d %s", event_cycle, kind) != 2) begin
        $error("stimulus %s: unparsed line '%s'", path, line);
        error_count++;
        continue;
      end
      item = '{cycle: event_cycle, is_time: 0, line: 0, level: 0, value: 0, step: 0, read: 0,
               strobe: 4'hF};
      if (kind == "irq" && $sscanf(
              line, "%d %s %d %d", event_cycle, kind, first, second
          ) == 4 && first >= 0 && first < 32) begin
        item.line  = first;
        item.level = second != 0;
      end else if (kind == "time" && $sscanf(
              line, "%d %s %h %d", event_cycle, kind, value, step
          ) == 4) begin
        item.is_time = 1;
        item.value   = value;
        item.step    = step;
      end else if (kind == "atready" && $sscanf(
              line, "%d %s %d", event_cycle, kind, first
          ) == 3 && event_cycle >= ATB_EVENT_FIRST && first inside {0, 1}) begin
        item.line  = ATB_EVENT_READY;
        item.level = first != 0;
        atb_events.push_back(item);
        continue;
      end else if (kind == "flush" && event_cycle >= ATB_EVENT_FIRST) begin
        item.line = ATB_EVENT_FLUSH;
        atb_events.push_back(item);
        continue;
      end else if (kind == "axiw" || kind == "axir") begin
        if (!axi_stim_parse(line)) begin
          $error("stimulus %s: bad AXI event '%s'", path, line);
          error_count++;
        end
      end else if (kind == "apb" && $sscanf(
              line, "%d %s %h %h", event_cycle, kind, first, value
          ) == 4 && event_cycle >= 3 && first >= 0 && first < 4096 && first % 4 == 0) begin
        // The byte strobes are an optional fifth field. Verilator returns -1
        // rather than 4 when a line ends before the last conversion, so the
        // strobes are read by a second scan.
        if ($sscanf(line, "%d %s %h %h %h", event_cycle, kind, first, value, strobe) != 5)
          strobe = 'hF;
        if (strobe < 0 || strobe > 'hF) begin
          $error("stimulus %s: bad byte strobes in '%s'", path, line);
          error_count++;
          continue;
        end
        item.line   = first;
        item.value  = value;
        item.strobe = 4'(strobe);
        apb_events.push_back(item);
        if (first == APB_CTRL && item.strobe[0] && (value[CTRL_RUN] || value[CTRL_STEP])
            && event_cycle > last_start)
          last_start = event_cycle;
        continue;
      end else if (kind == "apbr" && $sscanf(
              line, "%d %s %h", event_cycle, kind, first
          ) == 3 && event_cycle >= 3 && first >= 0 && first < 4096 && first % 4 == 0) begin
        item.line = first;
        item.read = 1'b1;
        apb_events.push_back(item);
        continue;
      end else begin
        $error("stimulus %s: unknown event '%s'", path, line);
        error_count++;
        continue;
      end
      if (event_cycle < 0) begin
        $error("stimulus %s: negative cycle in '%s'", path, line);
        error_count++;
        continue;
      end
      stim_events.push_back(item);
    end
    $fclose(file);
    stim_events.sort() with (item.cycle);
    apb_events.sort() with (item.cycle);
    for (int index = 1; index < apb_events.size(); index++) begin
      if (apb_events[index].cycle < apb_events[index-1].cycle + 2) begin
        $error("stimulus %s: APB events at cycles %0d and %0d overlap", path,
               apb_events[index-1].cycle, apb_events[index].cycle);
        error_count++;
      end
    end
  endtask

  task automatic read_back(input string check_path, input string image_path);
    int          check_file;
    int          image_file;
    logic [31:0] address;
    logic [31:0] length;
    logic [63:0] data       [$];
    logic [ 1:0] resp;
    int          beats;
    logic [31:0] page_beats;

    check_file = $fopen(check_path, "r");
    if (check_file == 0) begin
      $error("cannot open check list %s", check_path);
      error_count++;
      return;
    end
    image_file = $fopen(image_path, "w");
    if (image_file == 0) begin
      $error("cannot write image %s", image_path);
      error_count++;
      return;
    end
    while ($fscanf(
        check_file, "%h %h\n", address, length
    ) == 2) begin
      if (u_axi_memory.in_memory(address)) begin
        for (logic [31:0] offset = 0; offset < length; offset += 8)
        $fwrite(image_file, "%08h %016h\n", address + offset,
                u_axi_memory.read_word(address + offset));
        continue;
      end
      while (length != 0) begin
        beats = int'(length / 8);
        if (beats > 256) beats = 256;
        page_beats = (32'h1000 - {20'h0, address[11:0]}) / 8;
        if (beats > int'(page_beats)) beats = int'(page_beats);
        axi_read(4'(random_next()), address, beats, 1'b0, data, resp);
        if (resp !== 2'b00) begin
          $error("read back: burst at 0x%08h answered %b", address, resp);
          error_count++;
        end
        foreach (data[index])
        $fwrite(image_file, "%08h %016h\n", address + 32'(8 * index), data[index]);
        address += 32'(8 * beats);
        length -= 32'(8 * beats);
      end
    end
    if (!$feof(check_file)) begin
      $error("check list %s: unparsed line", check_path);
      error_count++;
    end
    $fclose(check_file);
    $fclose(image_file);
  endtask

  // ===========================================================================
  // Bus tests
  // ===========================================================================

  `include "tb_bus_tests.svh"

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  task automatic reset_dut(input int cycles);
    @(negedge clk);
    reset_request = 1'b1;
    reset_epoch++;
    bus_flush();
    repeat (cycles) @(negedge clk);
    reset_request = 1'b0;
  endtask

  bit finished = 1'b0;

  task automatic finish_test();
    string capture_path;
    if (finished) return;
    finished = 1'b1;
    if (log_file != 0) $fclose(log_file);
    log_file = 0;
    if ($value$plusargs("atb_capture=%s", capture_path))
      u_atb_sink.write_capture(capture_path, run_known ? run_cycle : 0);
    u_axi_memory.report();
    error_count += u_axi_memory.error_count;
    error_count += u_atb_sink.error_count + atid_errors;
    if (error_count == 0) $display("TB RESULT: PASS");
    else $display("TB RESULT: FAIL (%0d errors)", error_count);
    $finish;
  endtask

  string load_path, check_path, stim_path, log_path, image_path, apb_path, bus_test;
  int seed = 1;

  initial begin

    psel                                             = 1'b0;
    penable                                          = 1'b0;
    pwrite                                           = 1'b0;
    paddr                                            = '0;
    pwdata                                           = '0;
    pstrb                                            = '0;
    pprot                                            = '0;
    irq                                              = '0;
    sys_time                                         = '0;
    s_awvalid                                        = 1'b0;
    s_wvalid                                         = 1'b0;
    s_arvalid                                        = 1'b0;
    s_bready                                         = 1'b0;
    s_rready                                         = 1'b0;
    {s_awid, s_awaddr, s_awlen, s_awsize, s_awburst} = '0;
    {s_wdata, s_wstrb, s_wlast}                      = '0;
    {s_arid, s_araddr, s_arlen, s_arsize, s_arburst} = '0;
    {s_aw_rule_break, s_ar_rule_break}               = '0;

    void'($value$plusargs("seed=%d", seed));
    random_state = 32'(seed) * 32'h9E37_79B9 + 32'h1234_5678;
    if (random_state == 0) random_state = 32'h1234_5678;
    void'($value$plusargs("max_cycles=%d", max_cycles));

    reset_dut(RESET_CYCLES);

    if ($value$plusargs("bus_test=%s", bus_test)) run_bus_test(bus_test);
    else run_program();
    finish_test();
  end

  task automatic run_program();
    logic [31:0] status;
    logic [31:0] control;
    logic        error;

    if (!$value$plusargs(
            "load=%s", load_path
        ) || !$value$plusargs(
            "check=%s", check_path
        ) || !$value$plusargs(
            "log=%s", log_path
        ) || !$value$plusargs(
            "image=%s", image_path
        )) begin
      $error("+load, +check, +log and +image are required");
      error_count++;
      return;
    end

    log_file = $fopen(log_path, "w");
    if (log_file == 0) begin
      $error("cannot write log %s", log_path);
      error_count++;
      return;
    end

    if ($value$plusargs("stim=%s", stim_path)) read_stimulus(stim_path);
    load_image(load_path);

    // The background sources are written ahead of any parity injection
    void'($value$plusargs("background=%d", background_on));
    background_seed = seed;
    if (background_on) background_start();
    trace_setup();
    if ($value$plusargs("apb=%s", apb_path)) apply_apb_setup(apb_path);
    foreach (apb_events[index])
    if ((apb_events[index].line == APB_PARITY_INJ_LO || apb_events[index].line == APB_PARITY_INJ_HI)
        && apb_events[index].value != 0)
      parity_injected = 1'b1;

    apb_read(APB_STATUS, status);
    if (status[0] !== 1'b1) begin
      $error("core not halted before RUN (STATUS 0x%08h)", status);
      error_count++;
    end

    // RUN keeps the TRAP_HALT value that the set-up left in CTRL
    apb_read(APB_CTRL, control);
    counters_clear();
    apb_access(1'b1, APB_CTRL, (control & (32'h1 << CTRL_TRAP_HALT)) | (32'h1 << CTRL_RUN), 1'b1,
               status, error);
    if (error !== 1'b0) begin
      $error("APB RUN write: PSLVERR");
      error_count++;
    end
    runtime_bus = 1'b1;
    counters_check_clear();
    trace_events_start();

    // Stimulus APB accesses may follow the last halt
    wait (halted_seen && apb_events.size() == 0);
    wait (axi_stim.size() == 0 && axi_stim_busy == 0);
    runtime_stop = 1'b1;
    repeat (DRAIN_CYCLES) @(posedge clk);
    wait (runtime_state == BUS_IDLE);
    @(posedge clk);
    runtime_bus = 1'b0;
    if (apb_events.size() != 0) begin
      $error("%0d stimulus APB writes fall after the halt", apb_events.size());
      error_count++;
    end
    log_apb_status();
    counters_log();
    if (DMA_BUILT) begin
      dma_wait_idle();
      log_dma_status();
      counters_dma_check();
      if (background_on) background_check();
    end else if (background_on) begin
      $error("+background=1 needs the DMA");
      error_count++;
    end
    write_bg_starts();
    read_back(check_path, image_path);
    u_atb_sink.final_flush();
    trace_wait_empty();
  endtask

  // ===========================================================================
  // Output ports known
  // ===========================================================================

  // Every output of mvd_top must be 0 or 1 in every cycle after the first
  // clock edge in reset, in reset and out of it. The two data payloads are
  // exempt while they may carry bytes read from memory that the test never
  // wrote, which the simulator's RAM models hold as unknown: read data while
  // RVALID is high, and write data from the first WVALID after the latest
  // reset on, because the W register keeps its last beat. Only the first few
  // failing cycles are printed, because a stuck unknown fails every cycle.
  localparam int UNKNOWN_REPORTS = 8;

  logic  reset_seen = 1'b0;
  logic  write_data_loaded = 1'b0;
  int    unknown_cycles = 0;
  string unknown_names = "";

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    if (!rst_n) write_data_loaded <= 1'b0;
    else if (m_wvalid) write_data_loaded <= 1'b1;
  end

  function automatic string unknown_outputs();
    string names;
    names = "";
    if ($isunknown(halted)) names = {names, " o_halted"};
    if ($isunknown(irq_out)) names = {names, " o_irq"};
    if ($isunknown(prdata)) names = {names, " o_prdata"};
    if ($isunknown(pready)) names = {names, " o_pready"};
    if ($isunknown(pslverr)) names = {names, " o_pslverr"};
    if ($isunknown(s_awready)) names = {names, " o_s_awready"};
    if ($isunknown(s_wready)) names = {names, " o_s_wready"};
    if ($isunknown(s_bid)) names = {names, " o_s_bid"};
    if ($isunknown(s_bresp)) names = {names, " o_s_bresp"};
    if ($isunknown(s_bvalid)) names = {names, " o_s_bvalid"};
    if ($isunknown(s_arready)) names = {names, " o_s_arready"};
    if ($isunknown(s_rid)) names = {names, " o_s_rid"};
    if ($isunknown(s_rdata) && !s_rvalid) names = {names, " o_s_rdata"};
    if ($isunknown(s_rresp)) names = {names, " o_s_rresp"};
    if ($isunknown(s_rlast)) names = {names, " o_s_rlast"};
    if ($isunknown(s_rvalid)) names = {names, " o_s_rvalid"};
    if ($isunknown(m_awid)) names = {names, " o_m_awid"};
    if ($isunknown(m_awaddr)) names = {names, " o_m_awaddr"};
    if ($isunknown(m_awlen)) names = {names, " o_m_awlen"};
    if ($isunknown(m_awsize)) names = {names, " o_m_awsize"};
    if ($isunknown(m_awburst)) names = {names, " o_m_awburst"};
    if ($isunknown(m_awvalid)) names = {names, " o_m_awvalid"};
    if ($isunknown(m_wdata) && !m_wvalid && !write_data_loaded) names = {names, " o_m_wdata"};
    if ($isunknown(m_wstrb)) names = {names, " o_m_wstrb"};
    if ($isunknown(m_wlast)) names = {names, " o_m_wlast"};
    if ($isunknown(m_wvalid)) names = {names, " o_m_wvalid"};
    if ($isunknown(m_bready)) names = {names, " o_m_bready"};
    if ($isunknown(m_arid)) names = {names, " o_m_arid"};
    if ($isunknown(m_araddr)) names = {names, " o_m_araddr"};
    if ($isunknown(m_arlen)) names = {names, " o_m_arlen"};
    if ($isunknown(m_arsize)) names = {names, " o_m_arsize"};
    if ($isunknown(m_arburst)) names = {names, " o_m_arburst"};
    if ($isunknown(m_arvalid)) names = {names, " o_m_arvalid"};
    if ($isunknown(m_rready)) names = {names, " o_m_rready"};
    if ($isunknown(atdata)) names = {names, " o_atdata"};
    if ($isunknown(atbytes)) names = {names, " o_atbytes"};
    if ($isunknown(atid)) names = {names, " o_atid"};
    if ($isunknown(atvalid)) names = {names, " o_atvalid"};
    if ($isunknown(afready)) names = {names, " o_afready"};
    return names;
  endfunction

  // Named at the edge, ahead of the updates that the edge brings
  always @(posedge clk) unknown_names = unknown_outputs();

  function automatic void unknown_report();
    unknown_cycles++;
    error_count++;
    if (unknown_cycles <= UNKNOWN_REPORTS)
      $error("output unknown in the cycle before cycle %0d:%s", cycle, unknown_names);
  endfunction

  a_outputs_known :
  assert property (@(posedge clk) reset_seen |-> !$isunknown({
      halted, irq_out, prdata, pready, pslverr,
      s_awready, s_wready, s_bid, s_bresp, s_bvalid,
      s_arready, s_rid, s_rresp, s_rlast, s_rvalid,
      m_awid, m_awaddr, m_awlen, m_awsize, m_awburst, m_awvalid,
      m_wstrb, m_wlast, m_wvalid, m_bready,
      m_arid, m_araddr, m_arlen, m_arsize, m_arburst, m_arvalid, m_rready,
      atdata, atbytes, atid, atvalid, afready
  }))
  else unknown_report();

  a_read_data_known :
  assert property (@(posedge clk) reset_seen && !s_rvalid |-> !$isunknown(s_rdata))
  else unknown_report();

  a_write_data_known :
  assert property (@(posedge clk) reset_seen && !m_wvalid && !write_data_loaded
      |-> !$isunknown(m_wdata))
  else unknown_report();

endmodule
