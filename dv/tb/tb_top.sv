// -----------------------------------------------------------------------------
// tb_top.sv : system testbench around mvd_top
// -----------------------------------------------------------------------------

`timescale 1ns / 1ps

module tb_top;
  import mvd_pkg::*;

  localparam int LANES = 16;
  localparam int CLOCK_HALF = 1;
  localparam int RESET_CYCLES = 8;
  localparam int DRAIN_CYCLES = 16;
  localparam int MAX_DELAY = 3;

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
      .o_m_rready (m_rready)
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
      .i_rid    (s_rid),
      .i_rdata  (s_rdata),
      .i_rresp  (s_rresp),
      .i_rlast  (s_rlast),
      .i_rvalid (s_rvalid),
      .i_rready (s_rready)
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

  // The DMA is not built, so any manager request is an error for now.
  tb_axi_memory #(
      .DATA_W(256),
      .ID_W  (4)
  ) u_axi_memory (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_requests_allowed(1'b0),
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
    axi_request_t request;
    int           epoch;
    epoch = reset_epoch;
    request = '{
        id: id,
        addr: addr,
        len: 8'(data.size() - 1),
        size: 3'd3,
        burst: 2'b01,
        delay: no_delay ? 8'd0 : 8'(random_delay())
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
    axi_request_t request;
    int           received;
    int           epoch;
    epoch = reset_epoch;
    request = '{
        id: id,
        addr: addr,
        len: 8'(beats - 1),
        size: 3'd3,
        burst: 2'b01,
        delay: no_delay ? 8'd0 : 8'(random_delay())
    };
    ar_queue.push_back(request);
    data.delete();
    resp     = 2'b00;
    received = 0;
    while (received < beats) begin
      @(posedge clk);
      if (reset_epoch != epoch) begin
        resp = 2'bxx;
        return;
      end
      for (int index = 0; index < r_queue.size() && received < beats; index++) begin
        if (r_queue[index].id == id) begin
          data.push_back(r_queue[index].data);
          if (r_queue[index].resp > resp) resp = r_queue[index].resp;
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
  } stim_event_t;

  stim_event_t        stim_events       [$];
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
  // Commit log
  // ===========================================================================

  int   log_file = 0;
  logic halted_seen = 1'b0;
  logic halted_prev = 1'b1;

  function automatic longint rel_cycle();
    return cycle - run_cycle;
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
          $fwrite(log_file, "%08d A %01h %0320h\n", rel_cycle(), dut.trace_acc[port].idx,
                  dut.trace_acc[port].data);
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

      if (dut.trace_trap.valid) begin
        trace_before_run("T");
        $fwrite(log_file, "%08d T %02h %03h %08h\n", rel_cycle(), dut.trace_trap.cause,
                dut.trace_trap.pc, dut.trace_trap.tval);
      end

      if (run_known && cycle >= run_cycle && halted && !halted_prev) begin
        $fwrite(log_file, "%08d H\n", rel_cycle());
        halt_cycle = rel_cycle();
        halted_seen = 1'b1;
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
    while ($fscanf(file, "%h %h\n", offset, value) == 2) apb_write(offset, value);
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
      item = '{cycle: event_cycle, is_time: 0, line: 0, level: 0, value: 0, step: 0};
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
      end else if (kind == "axiw" || kind == "axir") begin
        if (!axi_stim_parse(line)) begin
          $error("stimulus %s: bad AXI event '%s'", path, line);
          error_count++;
        end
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
    if (finished) return;
    finished = 1'b1;
    if (log_file != 0) $fclose(log_file);
    log_file = 0;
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
    if ($value$plusargs("apb=%s", apb_path)) apply_apb_setup(apb_path);

    apb_read(APB_STATUS, status);
    if (status[0] !== 1'b1) begin
      $error("core not halted before RUN (STATUS 0x%08h)", status);
      error_count++;
    end

    // RUN keeps the TRAP_HALT value that the set-up left in CTRL
    apb_read(APB_CTRL, control);
    apb_access(1'b1, APB_CTRL, (control & (32'h1 << CTRL_TRAP_HALT)) | (32'h1 << CTRL_RUN), 1'b1,
               status, error);
    if (error !== 1'b0) begin
      $error("APB RUN write: PSLVERR");
      error_count++;
    end

    wait (halted_seen);
    wait (axi_stim.size() == 0 && axi_stim_busy == 0);
    repeat (DRAIN_CYCLES) @(posedge clk);
    log_apb_status();
    read_back(check_path, image_path);
  endtask

endmodule
