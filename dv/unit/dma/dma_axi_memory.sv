// -----------------------------------------------------------------------------
// dma_axi_memory.sv
// 256-bit AXI subordinate memory with random timing
// -----------------------------------------------------------------------------

module dma_axi_memory
  import mvd_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic [    AXI_M_ID_W-1:0] i_awid,
    input  logic [    AXI_ADDR_W-1:0] i_awaddr,
    input  logic [               7:0] i_awlen,
    input  logic [               2:0] i_awsize,
    input  logic [               1:0] i_awburst,
    input  logic                      i_awvalid,
    output logic                      o_awready,
    input  logic [  AXI_M_DATA_W-1:0] i_wdata,
    input  logic [AXI_M_DATA_W/8-1:0] i_wstrb,
    input  logic                      i_wlast,
    input  logic                      i_wvalid,
    output logic                      o_wready,
    output logic [    AXI_M_ID_W-1:0] o_bid,
    output logic [               1:0] o_bresp,
    output logic                      o_bvalid,
    input  logic                      i_bready,
    input  logic [    AXI_M_ID_W-1:0] i_arid,
    input  logic [    AXI_ADDR_W-1:0] i_araddr,
    input  logic [               7:0] i_arlen,
    input  logic [               2:0] i_arsize,
    input  logic [               1:0] i_arburst,
    input  logic                      i_arvalid,
    output logic                      o_arready,
    output logic [    AXI_M_ID_W-1:0] o_rid,
    output logic [  AXI_M_DATA_W-1:0] o_rdata,
    output logic [               1:0] o_rresp,
    output logic                      o_rlast,
    output logic                      o_rvalid,
    input  logic                      i_rready
);

  typedef struct {
    logic [31:0] addr;
    int          beats;
    longint      due;
  } read_t;

  typedef struct {
    logic [3:0]  id;
    logic [31:0] addr;
    int          beats;
  } write_t;

  typedef struct {
    logic [3:0] id;
    logic [1:0] resp;
    longint     due;
  } bresp_t;

  // Timing knobs, set by the testbench
  int             ready_percent = 100;
  int             valid_percent = 100;
  int             min_latency = 0;
  int             max_latency = 0;

  // Error regions
  logic   [ 31:0] slverr_base = 32'hFFFF_FFFF;
  logic   [ 31:0] slverr_end = 32'hFFFF_FFFF;
  logic   [ 31:0] decerr_base = 32'hFFFF_FFFF;
  logic   [ 31:0] decerr_end = 32'hFFFF_FFFF;

  logic   [255:0] mem                         [longint];
  read_t          reads                       [16]      [$];
  write_t         aw_queue                    [ $];
  logic   [255:0] w_queue                     [ $];
  logic           w_last_queue                [ $];
  bresp_t         b_pending                   [16]      [$];
  longint         cycle;
  int             inflight;
  int             inflight_max;
  int             protocol_errors;
  int             read_beats;
  int             write_beats;
  longint         first_read_cycle;
  longint         last_read_cycle;
  longint         first_write_cycle;
  longint         last_write_cycle;
  logic   [  3:0] r_id_current;
  int             r_beat                      [16];

  initial begin
    cycle           = 0;
    inflight        = 0;
    inflight_max    = 0;
    protocol_errors = 0;
    clear_counts();
  end

  function automatic void clear_counts();
    read_beats        = 0;
    write_beats       = 0;
    first_read_cycle  = -1;
    last_read_cycle   = -1;
    first_write_cycle = -1;
    last_write_cycle  = -1;
    inflight_max      = 0;
  endfunction

  // Contents of a beat never written: a hash of its address
  function automatic logic [255:0] initial_beat(logic [31:0] addr);
    logic [255:0] value;
    for (int word = 0; word < 8; word++) begin
      value[32*word+:32] = (addr * 32'h9E37_79B1) ^ (32'(word) * 32'h85EB_CA6B) ^ 32'h5A5A_0000;
    end
    return value;
  endfunction

  function automatic logic [255:0] read_beat(logic [31:0] addr);
    longint key = longint'(addr[31:5]);
    if (mem.exists(key)) return mem[key];
    return initial_beat({addr[31:5], 5'd0});
  endfunction

  function automatic void write_beat(logic [31:0] addr, logic [255:0] value);
    mem[longint'(addr[31:5])] = value;
  endfunction

  function automatic logic [1:0] response(logic [31:0] addr);
    if (addr >= slverr_base && addr < slverr_end) return AXI_RESP_SLVERR;
    if (addr >= decerr_base && addr < decerr_end) return AXI_RESP_DECERR;
    return AXI_RESP_OKAY;
  endfunction

  function automatic void protocol_error(string text);
    protocol_errors++;
    $display("ERROR %m cycle %0d: %s", cycle, text);
  endfunction

  function automatic void check_burst(string kind, logic [31:0] addr, logic [7:0] len,
                                      logic [2:0] size, logic [1:0] burst);
    if (burst != 2'b01) protocol_error({kind, " burst is not INCR"});
    if (size != 3'd5) protocol_error({kind, " beat size is not 32 bytes"});
    if (len > 8'd15) protocol_error({kind, " burst longer than 16 beats"});
    if (addr[4:0] != '0) protocol_error({kind, " address not beat aligned"});
    if ({1'b0, addr[11:0]} + 13'({len, 5'd0}) >= 13'h1000) begin
      protocol_error({kind, " burst crosses 4 KiB"});
    end
  endfunction

  // ===========================================================================
  // Channels
  // ===========================================================================

  // Valid outputs that were offered stay until taken, with stable payload
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (!i_rst_n) begin
      for (int id = 0; id < 16; id++) begin
        reads[id].delete();
        b_pending[id].delete();
        r_beat[id] = 0;
      end
      aw_queue.delete();
      w_queue.delete();
      w_last_queue.delete();
      inflight = 0;
      o_awready <= 1'b0;
      o_wready  <= 1'b0;
      o_arready <= 1'b0;
      o_rvalid  <= 1'b0;
      o_bvalid  <= 1'b0;
      o_rlast   <= 1'b0;
    end else begin
      // Address channels
      if (i_arvalid && o_arready) begin
        read_t entry;
        check_burst("read", i_araddr, i_arlen, i_arsize, i_arburst);
        entry.addr  = i_araddr;
        entry.beats = int'(i_arlen) + 1;
        entry.due   = cycle + longint'($urandom_range(min_latency, max_latency));
        reads[i_arid].push_back(entry);
        inflight++;
      end
      if (i_awvalid && o_awready) begin
        write_t entry;
        check_burst("write", i_awaddr, i_awlen, i_awsize, i_awburst);
        entry.id    = i_awid;
        entry.addr  = i_awaddr;
        entry.beats = int'(i_awlen) + 1;
        aw_queue.push_back(entry);
        inflight++;
      end
      if (inflight > inflight_max) inflight_max = inflight;
      if (inflight > DMA_INFLIGHT_MAX) protocol_error("more than 16 bursts in flight");

      // Write data
      if (i_wvalid && o_wready) begin
        if (i_wstrb != '1) protocol_error("partial write strobes");
        w_queue.push_back(i_wdata);
        w_last_queue.push_back(i_wlast);
        write_beats++;
        if (first_write_cycle < 0) first_write_cycle = cycle;
        last_write_cycle = cycle;
      end
      while (aw_queue.size() != 0 && w_queue.size() >= aw_queue[0].beats) begin
        write_t       entry;
        bresp_t       b;
        logic   [1:0] resp;
        entry = aw_queue.pop_front();
        resp  = AXI_RESP_OKAY;
        for (int beat = 0; beat < entry.beats; beat++) begin
          logic [ 31:0] addr;
          logic [255:0] data;
          logic         last;
          addr = entry.addr + 32'(32 * beat);
          data = w_queue.pop_front();
          last = w_last_queue.pop_front();
          if (last != (beat == entry.beats - 1)) protocol_error("WLAST misplaced");
          if (response(addr) != AXI_RESP_OKAY) resp = response(addr);
          else write_beat(addr, data);
        end
        b.id   = entry.id;
        b.resp = resp;
        b.due  = cycle + longint'($urandom_range(min_latency, max_latency));
        b_pending[entry.id].push_back(b);
      end

      o_awready <= ($urandom_range(1, 100) <= ready_percent);
      o_wready  <= ($urandom_range(1, 100) <= ready_percent);
      o_arready <= ($urandom_range(1, 100) <= ready_percent);

      // Read data. IDs are picked at random for every beat, so bursts of
      // different IDs interleave and overtake each other.
      if (o_rvalid && i_rready) begin
        r_beat[r_id_current]++;
        read_beats++;
        if (first_read_cycle < 0) first_read_cycle = cycle;
        last_read_cycle = cycle;
        if (r_beat[r_id_current] == reads[r_id_current][0].beats) begin
          void'(reads[r_id_current].pop_front());
          r_beat[r_id_current] = 0;
          inflight--;
        end
      end
      if (!o_rvalid || i_rready) begin
        int candidates[$];
        candidates.delete();
        o_rvalid <= 1'b0;
        for (int id = 0; id < 16; id++) begin
          if (reads[id].size() != 0 && reads[id][0].due <= cycle) candidates.push_back(id);
        end
        if (candidates.size() != 0 && $urandom_range(1, 100) <= valid_percent) begin
          int          id;
          logic [31:0] addr;
          id           = candidates[$urandom_range(0, candidates.size()-1)];
          addr         = reads[id][0].addr + 32'(32 * r_beat[id]);
          r_id_current = 4'(id);
          o_rvalid <= 1'b1;
          o_rid    <= 4'(id);
          o_rdata  <= read_beat(addr);
          o_rresp  <= response(addr);
          o_rlast  <= (r_beat[id] == reads[id][0].beats - 1);
        end
      end

      // Write responses, also out of order across IDs
      if (o_bvalid && i_bready) begin
        void'(b_pending[o_bid].pop_front());
        inflight--;
      end
      if (!o_bvalid || i_bready) begin
        int candidates[$];
        candidates.delete();
        o_bvalid <= 1'b0;
        for (int id = 0; id < 16; id++) begin
          if (b_pending[id].size() != 0 && b_pending[id][0].due <= cycle) candidates.push_back(id);
        end
        if (candidates.size() != 0 && $urandom_range(1, 100) <= valid_percent) begin
          int id;
          id = candidates[$urandom_range(0, candidates.size()-1)];
          o_bvalid <= 1'b1;
          o_bid    <= 4'(id);
          o_bresp  <= b_pending[id][0].resp;
        end
      end

      // Every read burst has its buffer space, so RREADY never falls
      if (o_rvalid && !i_rready) protocol_error("RREADY low on an offered read beat");
    end
  end

endmodule
