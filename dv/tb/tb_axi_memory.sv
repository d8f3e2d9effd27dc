// -----------------------------------------------------------------------------
// tb_axi_memory.sv : behavioral AXI4 memory and checker, manager port
// -----------------------------------------------------------------------------

module tb_axi_memory #(
    parameter int DATA_W = 256,
    parameter int ID_W   = 4
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_reseed,
    input  logic [    ID_W-1:0] i_awid,
    input  logic [        31:0] i_awaddr,
    input  logic [         7:0] i_awlen,
    input  logic [         2:0] i_awsize,
    input  logic [         1:0] i_awburst,
    input  logic                i_awvalid,
    output logic                o_awready,
    input  logic [  DATA_W-1:0] i_wdata,
    input  logic [DATA_W/8-1:0] i_wstrb,
    input  logic                i_wlast,
    input  logic                i_wvalid,
    output logic                o_wready,
    output logic [    ID_W-1:0] o_bid,
    output logic [         1:0] o_bresp,
    output logic                o_bvalid,
    input  logic                i_bready,
    input  logic [    ID_W-1:0] i_arid,
    input  logic [        31:0] i_araddr,
    input  logic [         7:0] i_arlen,
    input  logic [         2:0] i_arsize,
    input  logic [         1:0] i_arburst,
    input  logic                i_arvalid,
    output logic                o_arready,
    output logic [    ID_W-1:0] o_rid,
    output logic [  DATA_W-1:0] o_rdata,
    output logic [         1:0] o_rresp,
    output logic                o_rlast,
    output logic                o_rvalid,
    input  logic                i_rready
);

  localparam int BYTES = DATA_W / 8;
  localparam int MAX_BEATS = 16;
  localparam int MAX_IN_FLIGHT = 16;
  localparam int CHANNELS = 8;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [1:0] DECERR = 2'b11;

  // Address map of the memory
  localparam logic [31:0] MEMORY_BASE = 32'h8000_0000;
  localparam logic [31:0] MEMORY_END = 32'h9000_0000;
  localparam logic [31:0] SLVERR_BASE = 32'h9000_0000;
  localparam logic [31:0] SLVERR_END = 32'hA000_0000;

  typedef struct {
    logic [ID_W-1:0] id;
    logic [31:0]     addr;
    int              beats;
    int              beat;
    logic [1:0]      resp;
    longint          ready_cycle;
  } burst_t;

  typedef struct {
    logic [DATA_W-1:0]   data;
    logic [DATA_W/8-1:0] strb;
    logic                last;
  } wbeat_t;

  typedef struct {
    logic [ID_W-1:0] id;
    logic [1:0]      resp;
    longint          ready_cycle;
  } bresp_t;

  logic [7:0] memory[longint unsigned];

  burst_t write_bursts[$];
  wbeat_t write_beats[$];
  bresp_t write_responses[$];
  burst_t read_bursts[$];

  // ===========================================================================
  // Settings and random draws
  // ===========================================================================

  // +axi_delay=N draws every ready, valid gap and response latency from 0 to
  // N cycles, and N = 0 answers at full rate. +axi_latency=N adds N cycles to
  // every response. +axi_reorder=1 returns responses of different IDs out of
  // order and interleaves their read beats. +axi_expect_peak=N,
  // +axi_expect_run=N and +axi_expect_any_run=N turn the statistics into checks.
  // +axi_share_id=I with +axi_share_limit=N fails a run in which more than N
  // read bursts of other IDs take their address between two of ID I, or
  // between cycle +axi_share_from=C of the run and the first of ID I.
  // +axi_ar_period=N raises ARREADY only in every Nth cycle of the run.
  int          max_delay = 0;
  int          latency = 0;
  int          expect_peak = -1;
  int          expect_run = -1;
  int          expect_any_run = -1;
  int          share_id = -1;
  int          share_limit = -1;
  int          share_from = -1;
  int          ar_period = 0;
  longint      run_start = -1;
  bit          reorder = 1'b0;
  int unsigned random_state = 32'h2545_F491;
  int unsigned random_start = 32'h2545_F491;
  longint      cycle = 0;
  int          error_count = 0;

  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("axi_delay=%d", max_delay));
    void'($value$plusargs("axi_reorder=%d", reorder));
    void'($value$plusargs("axi_latency=%d", latency));
    void'($value$plusargs("axi_expect_peak=%d", expect_peak));
    void'($value$plusargs("axi_expect_run=%d", expect_run));
    void'($value$plusargs("axi_expect_any_run=%d", expect_any_run));
    void'($value$plusargs("axi_share_id=%d", share_id));
    void'($value$plusargs("axi_share_limit=%d", share_limit));
    void'($value$plusargs("axi_share_from=%d", share_from));
    void'($value$plusargs("axi_ar_period=%d", ar_period));
    random_state = 32'(seed) * 32'h85EB_CA6B + 32'h2545_F491;
    if (random_state == 0) random_state = 32'h2545_F491;
    random_start = random_state;
  end

  function automatic int unsigned random_next();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int random_delay();
    if (max_delay == 0) return 0;
    return int'(random_next() % 32'(max_delay + 1));
  endfunction

  function automatic bit random_ready();
    if (max_delay == 0) return 1'b1;
    return random_next() % 32'(max_delay + 1) == 0;
  endfunction

  // ARREADY gate of the cycle after the current one
  function automatic bit ar_open();
    if (ar_period <= 0 || run_start < 0) return 1'b1;
    return (cycle + 1 - run_start) % longint'(ar_period) == 0;
  endfunction

  function automatic void fail(string message);
    $error("AXI manager: %s", message);
    error_count++;
  endfunction

  // ===========================================================================
  // Back door
  // ===========================================================================

  function automatic bit in_memory(logic [31:0] address);
    return address >= MEMORY_BASE && address < MEMORY_END;
  endfunction

  function automatic void write_word(logic [31:0] address, logic [63:0] word);
    for (int index = 0; index < 8; index++)
    memory[longint'(address)+index] = word[8*index+:8];
  endfunction

  function automatic logic [63:0] read_word(logic [31:0] address);
    logic [63:0] word;
    for (int index = 0; index < 8; index++) begin
      longint unsigned where;
      where = longint'(address) + longint'(index);
      word[8*index+:8] = memory.exists(where) ? memory[where] : 8'h00;
    end
    return word;
  endfunction

  // A burst gets one response for all its beats, from the worst byte range it
  // touches
  function automatic logic [1:0] burst_response(logic [31:0] address, int beats);
    longint unsigned last;
    last = longint'(address) + longint'(beats * BYTES) - 1;
    if (address >= SLVERR_BASE && last < longint'(SLVERR_END)) return SLVERR;
    if (address >= MEMORY_BASE && last < longint'(MEMORY_END)) return OKAY;
    return DECERR;
  endfunction

  // ===========================================================================
  // Statistics
  // ===========================================================================

  int     in_flight = 0;
  int     peak_in_flight = 0;
  int     read_beat_count = 0;
  int     write_beat_count = 0;
  int     read_burst_count = 0;
  int     write_burst_count = 0;
  int     both_streak = 0;
  int     longest_both_streak = 0;
  int     any_streak = 0;
  int     longest_any_streak = 0;
  longint first_beat_cycle = -1;
  longint last_beat_cycle = -1;

  // Read bursts of other IDs since the last one of the share ID
  int     share_bursts = 0;
  int     share_others = -1;
  int     share_most_others = 0;

  function automatic void report();
    $display("AXI manager: %0d read bursts, %0d read beats, %0d write bursts, %0d write beats",
             read_burst_count, read_beat_count, write_burst_count, write_beat_count);
    $display("AXI manager: peak bursts in flight %0d, longest runs of cycles with a beat %s",
             peak_in_flight, $sformatf("in both directions %0d, in either %0d",
                                       longest_both_streak, longest_any_streak));
    if (expect_peak >= 0 && peak_in_flight != expect_peak)
      fail($sformatf("peak of %0d bursts in flight, expected %0d", peak_in_flight, expect_peak));
    if (expect_run >= 0 && longest_both_streak < expect_run)
      fail($sformatf("longest run of full-rate cycles in both directions is %0d, below %0d",
                     longest_both_streak, expect_run));
    if (expect_any_run >= 0 && longest_any_streak < expect_any_run)
      fail($sformatf("longest run of cycles with a beat is %0d, below %0d", longest_any_streak,
                     expect_any_run));
    if (share_id >= 0) begin
      $display("AXI manager: %0d read bursts of ID %0d, at most %0d of other IDs between two",
               share_bursts, share_id, share_most_others);
      if (share_bursts < 2) fail($sformatf("%0d read bursts of ID %0d, too few to measure",
                                           share_bursts, share_id));
      if (share_limit >= 0 && share_most_others > share_limit)
        fail($sformatf("%0d read bursts of other IDs between two of ID %0d, above %0d",
                       share_most_others, share_id, share_limit));
    end
  endfunction

  // ===========================================================================
  // Channels
  // ===========================================================================

  always @(posedge i_clk) begin
    bit read_beat;
    bit write_beat;
    cycle <= cycle + 1;
    if (!i_rst_n) begin
      write_bursts.delete();
      write_beats.delete();
      write_responses.delete();
      read_bursts.delete();
      in_flight = 0;
      o_awready <= 1'b0;
      o_wready  <= 1'b0;
      o_arready <= 1'b0;
      o_bvalid  <= 1'b0;
      o_bid     <= '0;
      o_bresp   <= '0;
      o_rvalid  <= 1'b0;
      o_rid     <= '0;
      o_rdata   <= '0;
      o_rresp   <= '0;
      o_rlast   <= 1'b0;
      both_streak = 0;
      any_streak  = 0;
      share_others = -1;
    end else begin
      // The draws start again from the seed at the edge that ends cycle E - 1,
      // so that the reference model can follow them from the run cycle on
      if (i_reseed) begin
        random_state = random_start;
        run_start = cycle + 1;
      end
      if (share_from >= 0 && run_start >= 0 && cycle >= run_start + share_from
          && share_bursts == 0 && share_others < 0)
        share_others = 0;
      read_beat  = o_rvalid && i_rready;
      write_beat = i_wvalid && o_wready;

      // Address handshakes
      if (i_awvalid && o_awready) begin
        write_bursts.push_back('{id: i_awid, addr: i_awaddr, beats: int'(i_awlen) + 1, beat: 0,
                                 resp: burst_response(i_awaddr, int'(i_awlen) + 1),
                                 ready_cycle: 0});
        in_flight++;
        write_burst_count++;
      end
      if (i_arvalid && o_arready) begin
        read_bursts.push_back('{id: i_arid, addr: i_araddr, beats: int'(i_arlen) + 1, beat: 0,
                                resp: burst_response(i_araddr, int'(i_arlen) + 1),
                                ready_cycle: cycle + 1 + longint'(latency + random_delay())});
        in_flight++;
        read_burst_count++;
        if (int'(i_arid) == share_id) begin
          if (share_others > share_most_others) share_most_others = share_others;
          share_others = 0;
          share_bursts++;
        end else if (share_others >= 0) begin
          share_others++;
        end
      end

      // Write data, which may arrive ahead of its address
      if (write_beat) begin
        write_beats.push_back('{data: i_wdata, strb: i_wstrb, last: i_wlast});
        write_beat_count++;
      end
      while (write_bursts.size() != 0 && write_beats.size() != 0) begin
        burst_t burst;
        wbeat_t beat;
        burst = write_bursts[0];
        beat  = write_beats.pop_front();
        if (burst.resp == OKAY) begin
          for (int index = 0; index < BYTES; index++) begin
            if (beat.strb[index])
              memory[longint'(burst.addr)+longint'(burst.beat*BYTES+index)] =
                  beat.data[8*index+:8];
          end
        end
        if (beat.last != (burst.beat == burst.beats - 1))
          fail($sformatf("WLAST %0b on beat %0d of %0d at 0x%08h", beat.last, burst.beat,
                         burst.beats, burst.addr));
        burst.beat++;
        write_bursts[0] = burst;
        if (burst.beat == burst.beats) begin
          write_responses.push_back('{id: burst.id, resp: burst.resp,
                                      ready_cycle: cycle + 1 + longint'(latency + random_delay())});
          void'(write_bursts.pop_front());
        end
      end

      // Read data, checked against the bursts in flight
      if (read_beat) begin
        read_beat_count++;
        if (o_rlast) in_flight--;
      end
      if (o_bvalid && i_bready) in_flight--;

      if (in_flight > peak_in_flight) peak_in_flight = in_flight;
      if (in_flight > MAX_IN_FLIGHT)
        fail($sformatf("%0d bursts in flight, above the limit of %0d", in_flight, MAX_IN_FLIGHT));

      if (read_beat || write_beat) begin
        if (first_beat_cycle < 0) first_beat_cycle = cycle;
        last_beat_cycle = cycle;
      end
      both_streak = read_beat && write_beat ? both_streak + 1 : 0;
      if (both_streak > longest_both_streak) longest_both_streak = both_streak;
      any_streak = read_beat || write_beat ? any_streak + 1 : 0;
      if (any_streak > longest_any_streak) longest_any_streak = any_streak;

      // Write response, the oldest of its ID and in order unless reordering
      if (!o_bvalid || i_bready) begin
        int chosen;
        chosen = -1;
        for (int index = 0; index < write_responses.size(); index++) begin
          bit oldest;
          oldest = 1'b1;
          for (int older = 0; older < index; older++)
          if (write_responses[older].id == write_responses[index].id) oldest = 1'b0;
          if (oldest && write_responses[index].ready_cycle <= cycle
              && (chosen < 0 || (reorder && random_next() % 2 == 0)))
            chosen = index;
          if (!reorder) break;
        end
        if (chosen >= 0 && random_ready()) begin
          o_bvalid <= 1'b1;
          o_bid    <= write_responses[chosen].id;
          o_bresp  <= write_responses[chosen].resp;
          write_responses.delete(chosen);
        end else begin
          o_bvalid <= 1'b0;
        end
      end

      // Read beat, from the oldest burst of its ID
      if (!o_rvalid || i_rready) begin
        int chosen;
        chosen = -1;
        for (int index = 0; index < read_bursts.size(); index++) begin
          bit oldest;
          oldest = 1'b1;
          for (int older = 0; older < index; older++)
          if (read_bursts[older].id == read_bursts[index].id) oldest = 1'b0;
          if (oldest && read_bursts[index].ready_cycle <= cycle
              && (chosen < 0 || (reorder && random_next() % 2 == 0)))
            chosen = index;
          if (!reorder) break;
        end
        if (chosen >= 0 && random_ready()) begin
          burst_t burst;
          burst = read_bursts[chosen];
          o_rvalid <= 1'b1;
          o_rid    <= burst.id;
          o_rresp  <= burst.resp;
          o_rlast  <= burst.beat == burst.beats - 1;
          for (int index = 0; index < BYTES; index++) begin
            longint unsigned where;
            where = longint'(burst.addr) + longint'(burst.beat * BYTES + index);
            o_rdata[8*index+:8] <= burst.resp == OKAY && memory.exists(where) ?
                memory[where] : 8'h00;
          end
          burst.beat++;
          if (burst.beat == burst.beats) read_bursts.delete(chosen);
          else read_bursts[chosen] = burst;
        end else begin
          o_rvalid <= 1'b0;
        end
      end

      o_awready <= random_ready();
      o_wready  <= random_ready();
      // The draw is taken first, so that the gate leaves the sequence unchanged
      o_arready <= random_ready() && ar_open();
    end
  end

  // ===========================================================================
  // Protocol checker
  // ===========================================================================

  // Previous cycle, for the hold rules
  logic                prev_awvalid = 1'b0;
  logic                prev_awready = 1'b0;
  logic [    ID_W-1:0] prev_awid;
  logic [        31:0] prev_awaddr;
  logic [         7:0] prev_awlen;
  logic                prev_wvalid = 1'b0;
  logic                prev_wready = 1'b0;
  logic [  DATA_W-1:0] prev_wdata;
  logic [DATA_W/8-1:0] prev_wstrb;
  logic                prev_wlast;
  logic                prev_arvalid = 1'b0;
  logic                prev_arready = 1'b0;
  logic [    ID_W-1:0] prev_arid;
  logic [        31:0] prev_araddr;
  logic [         7:0] prev_arlen;
  int                  reads_issued = 0;

  function automatic void check_request(string channel, logic [31:0] address, logic [7:0] len,
                                        logic [2:0] size, logic [1:0] burst);
    if (burst !== 2'b01) fail($sformatf("%s burst type %b, only INCR is allowed", channel, burst));
    if (size !== 3'($clog2(BYTES)))
      fail($sformatf("%s size %0d, the beat is %0d bytes", channel, size, BYTES));
    if (int'(len) + 1 > MAX_BEATS)
      fail($sformatf("%s burst of %0d beats at 0x%08h", channel, int'(len) + 1, address));
    if (int'(address[11:0]) + (int'(len) + 1) * BYTES > 4096)
      fail($sformatf("%s burst at 0x%08h of %0d beats crosses 4 KiB", channel, address,
                     int'(len) + 1));
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      // No transfer starts and no response is taken while the DMA is in reset
      if (cycle > 2 && {i_awvalid, i_wvalid, i_arvalid, i_bready, i_rready} !== 5'b0)
        fail($sformatf("valid or ready asserted in reset (aw %b w %b ar %b b %b r %b)",
                       i_awvalid, i_wvalid, i_arvalid, i_bready, i_rready));
      prev_awvalid <= 1'b0;
      prev_wvalid  <= 1'b0;
      prev_arvalid <= 1'b0;
      reads_issued = 0;
    end else begin
      if ($isunknown({i_awvalid, i_wvalid, i_arvalid, i_bready, i_rready}))
        fail("valid or ready unknown");

      // Valid held until ready, with a stable payload
      if (prev_awvalid && !prev_awready && (!i_awvalid || i_awid !== prev_awid
          || i_awaddr !== prev_awaddr || i_awlen !== prev_awlen))
        fail("write address dropped or changed before AWREADY");
      if (prev_wvalid && !prev_wready && (!i_wvalid || i_wdata !== prev_wdata
          || i_wstrb !== prev_wstrb || i_wlast !== prev_wlast))
        fail("write data dropped or changed before WREADY");
      if (prev_arvalid && !prev_arready && (!i_arvalid || i_arid !== prev_arid
          || i_araddr !== prev_araddr || i_arlen !== prev_arlen))
        fail("read address dropped or changed before ARREADY");

      if (i_awvalid) check_request("write", i_awaddr, i_awlen, i_awsize, i_awburst);
      if (i_arvalid) check_request("read", i_araddr, i_arlen, i_arsize, i_arburst);

      // Channel n uses ID n, and every write beat carries all its strobes
      if (i_awvalid && int'(i_awid) >= CHANNELS) fail($sformatf("write ID %0d", i_awid));
      if (i_arvalid && int'(i_arid) >= CHANNELS) fail($sformatf("read ID %0d", i_arid));
      if (i_wvalid && i_wstrb !== '1) fail($sformatf("write strobes 0x%08h", i_wstrb));

      // The DMA issues a read only with room for all of it
      if (reads_issued != 0 && !i_rready) fail("RREADY low while a read burst is outstanding");
      if (i_arvalid && o_arready) reads_issued++;
      if (o_rvalid && i_rready && o_rlast) reads_issued--;

      prev_awvalid <= i_awvalid;
      prev_awready <= o_awready;
      prev_awid    <= i_awid;
      prev_awaddr  <= i_awaddr;
      prev_awlen   <= i_awlen;
      prev_wvalid  <= i_wvalid;
      prev_wready  <= o_wready;
      prev_wdata   <= i_wdata;
      prev_wstrb   <= i_wstrb;
      prev_wlast   <= i_wlast;
      prev_arvalid <= i_arvalid;
      prev_arready <= o_arready;
      prev_arid    <= i_arid;
      prev_araddr  <= i_araddr;
      prev_arlen   <= i_arlen;
    end
  end

  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_awvalid && !o_awready |=> i_awvalid && $stable({i_awid, i_awaddr, i_awlen}));
  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wvalid && !o_wready |=> i_wvalid && $stable({i_wdata, i_wstrb, i_wlast}));
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_arvalid && !o_arready |=> i_arvalid && $stable({i_arid, i_araddr, i_arlen}));

endmodule
