// -----------------------------------------------------------------------------
// vmem_check.sv
// Vector memory unit test against a byte-array reference
// -----------------------------------------------------------------------------

// Encoders and reference helpers take whole words and ints and use a field
/* verilator lint_off UNUSEDSIGNAL */
module vmem_check
  import mvd_pkg::*;
#(
    parameter int LANES         = 16,
    parameter int LINES         = 2048,
    parameter int RANDOM_CYCLES = 6000
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors,
    output int   o_checks
);

  localparam int COLUMNS = LANES * 4;
  localparam int VLEN_W = LANES * 32;
  localparam int HALF_BYTES = COLUMNS * LINES;
  localparam int MEM_BYTES = 2 * HALF_BYTES;
  localparam int RING = 8;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                       rst_n;
  vec_issue_t                 vec;
  logic         [ VLEN_W-1:0] st_data       [2];
  logic         [COLUMNS-1:0] st_mask       [2];
  logic                       ld_valid      [2];
  logic                       ld_mmrf       [2];
  logic         [ VLEN_W-1:0] mmrf_st_data  [2];
  logic         [        4:0] ld_vd         [2];
  logic         [COLUMNS-1:0] ld_mask       [2];
  logic         [ VLEN_W-1:0] ld_data       [2];
  logic                       kill;
  trap_report_t               trap;
  logic         [        7:0] va_half;
  csr_addr_t                  csr_rd_addr;
  logic         [       31:0] csr_rd_data;
  csr_wr_t                    csr_wr_spec;
  csr_wr_t                    csr_wr;
  vmem_req_t                  dma_req;
  logic                       dma_grant;
  vmem_req_t                  axi_req;
  logic                       axi_grant;
  logic                       rvalid_dma;
  logic                       rvalid_axi;
  logic         [      511:0] rdata;
  logic         [       63:0] rerror;
  logic         [       63:0] parity_inject;
  trace_vmem_t                trace_vmem    [2];
  trace_csr_t                 trace_csr1;
  trace_csr_t                 trace_csr2;
  dbg_access_t                dbg_access    [2];

  mvd_vmem #(
      .LANES(LANES),
      .LINES(LINES)
  ) dut (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_vec            (vec),
      .i_st_data        (st_data),
      .i_st_mask        (st_mask),
      .i_mmrf_st_data   (mmrf_st_data),
      .o_ld_mmrf        (ld_mmrf),
      .o_ld_valid       (ld_valid),
      .o_ld_vd          (ld_vd),
      .o_ld_mask        (ld_mask),
      .o_ld_data        (ld_data),
      .i_kill           (kill),
      .o_trap           (trap),
      .o_va_half        (va_half),
      .o_dbg_access     (dbg_access),
      .i_csr_rd_addr    (csr_rd_addr),
      .o_csr_rd_data    (csr_rd_data),
      .i_csr_wr_spec    (csr_wr_spec),
      .i_csr_wr         (csr_wr),
      .i_vmem_dma_req   (dma_req),
      .o_vmem_dma_grant (dma_grant),
      .i_vmem_axi_req   (axi_req),
      .o_vmem_axi_grant (axi_grant),
      .o_vmem_rvalid_dma(rvalid_dma),
      .o_vmem_rvalid_axi(rvalid_axi),
      .o_vmem_rdata     (rdata),
      .o_vmem_rerror    (rerror),
      .i_parity_inject  (parity_inject),
      .o_trace_vmem     (trace_vmem),
      .o_trace_csr1     (trace_csr1),
      .o_trace_csr2     (trace_csr2)
  );

  // ===========================================================================
  // Reference state
  // ===========================================================================

  typedef struct {
    logic [17:0] addr;
    logic [17:0] step;
    logic [17:0] base;
    logic [17:0] len;
    logic [1:0]  mode;
  } va_t;

  typedef struct {
    bit                 valid;
    bit                 killed;
    bit                 load;
    bit                 store;
    bit                 vrf;
    bit                 update;
    int                 va;
    int                 bytes;
    logic [4:0]         vd;
    logic [17:0]        ea;
    logic [17:0]        new_addr;
    logic [COLUMNS-1:0] pred;
    logic [7:0]         data[COLUMNS];
    logic [7:0]         expected[COLUMNS];
    bit                 dontcare[COLUMNS];
    bit                 bad;
  } op_t;

  typedef struct {
    bit          valid;
    bit          killed;
    csr_addr_t   addr;
    logic [31:0] data;
  } csr_op_t;

  logic    [7:0] mem             [MEM_BYTES];
  bit            bad             [MEM_BYTES];
  va_t           spec_va         [        8];
  va_t           comm_va         [        8];
  op_t           ring            [     RING] [2];
  csr_op_t       csr_ring        [     RING];
  int            cycle;
  int            errors;
  int            checks;

  // Coverage tallies
  int            offsets_seen    [  COLUMNS];
  int            wraps_seen;
  int            modes_seen      [        4];
  int            traps_seen;
  int            axi_reads_seen;
  int            axi_writes_seen;
  int            kills_seen;
  int            merges_seen;

  function automatic int byte_index(logic [17:0] ea, int k);
    int place = (int'(ea[16:0]) + k) % HALF_BYTES;
    return int'(ea[17]) * HALF_BYTES + place;
  endfunction

  function automatic int access_size(logic [1:0] size);
    int bytes = (size == 0) ? 64 : (size == 1) ? 32 : (size == 2) ? 16 : 4;
    return (bytes > COLUMNS) ? COLUMNS : bytes;
  endfunction

  // Carry runs from bit 16 down to bit 0
  function automatic logic [16:0] reverse_add(logic [16:0] a, logic [16:0] b);
    logic [16:0] r;
    int          carry = 0;
    for (int position = 16; position >= 0; position--) begin
      int total = int'(a[position]) + int'(b[position]) + carry;
      r[position] = total[0];
      carry       = total / 2;
    end
    return r;
  endfunction

  function automatic logic [17:0] modify(va_t v, int bytes);
    longint a = longint'(v.addr[16:0]);
    longint s = longint'($signed(v.step));
    longint n;
    case (v.mode)
      2'd0:    n = a + longint'(bytes);
      2'd1:    n = a + s;
      2'd2: begin
        n = a + s;
        if (s >= 0 && n >= longint'(v.base[16:0]) + longint'(v.len)) n = n - longint'(v.len);
        if (s < 0 && n < longint'(v.base[16:0])) n = n + longint'(v.len);
      end
      default: n = longint'(reverse_add(v.addr[16:0], v.step[16:0]));
    endcase
    return {v.addr[17], n[16:0]};
  endfunction

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("ERROR %m cycle %0d: %s", cycle, what);
    end
  endtask

  // ===========================================================================
  // Stimulus queue
  // ===========================================================================

  typedef struct {
    logic [31:0]        word[2];
    logic [COLUMNS-1:0] pred[2];
    bit                 csr_valid;
    csr_addr_t          csr_addr;
    logic [31:0]        csr_data;
  } packet_t;

  packet_t queue        [$];
  bit      kill_next;
  bit      random_kills;
  bit      axi_traffic;
  bit      axi_taken;

  function automatic logic [31:0] enc_vrf(logic [5:0] op, int vp, int vr, int va, bit pm, int size,
                                          int grain, int imm);
    return {op, 3'(vp), 5'(vr), 3'(va), pm, 2'(size), 2'(grain), 10'(imm)};
  endfunction

  function automatic logic [31:0] enc_mmrf(logic [5:0] op, int va, bit pm, int imm);
    return {op, 1'b0, 4'd1, 4'd2, 3'(va), pm, 3'b000, 10'(imm)};
  endfunction

  function automatic logic [31:0] enc_vaadd(int va, int imm);
    return {6'h05, 8'h00, 3'(va), 15'(imm)};
  endfunction

  function automatic logic [COLUMNS-1:0] random_pred(int grain);
    logic [COLUMNS-1:0] pred;
    int                 element = 1 << grain;
    for (int k = 0; k < COLUMNS; k += element) begin
      bit on = ($urandom_range(3) != 0);
      for (int j = 0; j < element; j++) pred[k+j] = on;
    end
    return pred;
  endfunction

  function automatic packet_t empty_packet();
    packet_t p;
    p.word[0]   = '0;
    p.word[1]   = '0;
    p.pred[0]   = '1;
    p.pred[1]   = '1;
    p.csr_valid = 1'b0;
    p.csr_addr  = '0;
    p.csr_data  = '0;
    return p;
  endfunction

  task automatic push_csr(csr_addr_t addr, logic [31:0] data);
    packet_t p = empty_packet();
    p.csr_valid = 1'b1;
    p.csr_addr  = addr;
    p.csr_data  = data;
    queue.push_back(p);
  endtask

  task automatic push_ops(logic [31:0] word0, logic [31:0] word1);
    packet_t p = empty_packet();
    p.word[0] = word0;
    p.word[1] = word1;
    p.pred[0] = random_pred(int'(word0[11:10]) % 3);
    p.pred[1] = random_pred(int'(word1[11:10]) % 3);
    queue.push_back(p);
  endtask

  task automatic push_ops_unmasked(logic [31:0] word0, logic [31:0] word1);
    packet_t p = empty_packet();
    p.word[0] = word0;
    p.word[1] = word1;
    queue.push_back(p);
  endtask

  task automatic push_idle(int count);
    repeat (count) queue.push_back(empty_packet());
  endtask

  task automatic set_va(int va, logic [17:0] addr, logic [17:0] step, logic [17:0] base,
                        logic [17:0] len, int mode);
    push_csr(CSR_VA_ADDR + csr_addr_t'(va), 32'(addr));
    push_csr(CSR_VA_STEP + csr_addr_t'(va), 32'(step));
    push_csr(CSR_VA_BASE + csr_addr_t'(va), 32'(base));
    push_csr(CSR_VA_LEN + csr_addr_t'(va), 32'(len));
    push_csr(CSR_VA_MODE + csr_addr_t'(va), 32'(mode));
  endtask

  // ===========================================================================
  // External requests
  // ===========================================================================

  typedef struct {
    bit         valid;
    bit         dma;
    int         index;
    bit         bad[COLUMNS];
    logic [7:0] data[COLUMNS];
  } return_t;

  return_t returns[RING];

  function automatic vmem_req_t random_request();
    vmem_req_t r;
    r.valid = 1'b1;
    r.write = 1'($urandom_range(1));
    r.line  = {1'($urandom_range(1)), 11'($urandom_range(LINES - 1))};
    for (int w = 0; w < 16; w++) r.wdata[w*32+:32] = $urandom();
    r.wbe = {$urandom(), $urandom()};
    return r;
  endfunction

  // ===========================================================================
  // One cycle
  // ===========================================================================

  task automatic drive_inputs();
    packet_t p;
    int      slot_index = cycle % RING;
    int      next_va                   [2];
    va_t     seen                      [8];

    p         = (queue.size() > 0) ? queue.pop_front() : empty_packet();

    kill      = kill_next || (random_kills && $urandom_range(99) < 2);
    kill_next = 1'b0;
    if (kill) kills_seen++;

    vec                         = '0;
    vec.valid                   = 1'b1;
    vec.vl0                     = p.word[0];
    vec.vl1                     = p.word[1];

    csr_wr_spec                 = '0;
    csr_wr_spec.valid           = p.csr_valid;
    csr_wr_spec.addr            = p.csr_addr;
    csr_wr_spec.data            = p.csr_data;
    csr_ring[slot_index].valid  = p.csr_valid;
    csr_ring[slot_index].killed = 1'b0;
    csr_ring[slot_index].addr   = p.csr_addr;
    csr_ring[slot_index].data   = p.csr_data;

    // Kill drops ages 1 to 4
    if (kill) begin
      for (int age = 1; age <= 4; age++) begin
        int index = (cycle - age + 1 + RING) % RING;
        ring[index][0].killed  = 1'b1;
        ring[index][1].killed  = 1'b1;
        csr_ring[index].killed = 1'b1;
      end
    end

    // Commit of the CSR write issued three cycles ago
    begin
      int index = (cycle - 3 + RING) % RING;
      csr_wr = '0;
      if (csr_ring[index].valid && !csr_ring[index].killed) begin
        csr_wr.valid = 1'b1;
        csr_wr.addr  = csr_ring[index].addr;
        csr_wr.data  = csr_ring[index].data;
      end
    end

    // Store data of age 2
    for (int s = 0; s < 2; s++) begin
      op_t o = ring[(cycle-1+RING)%RING][s];
      st_data[s]      = '0;
      st_mask[s]      = '0;
      mmrf_st_data[s] = '0;
      if (o.valid && o.store && o.vrf) begin
        for (int k = 0; k < COLUMNS; k++) st_data[s][k*8+:8] = o.data[k];
        st_mask[s] = o.pred;
      end else if (o.valid && o.store) begin
        // vst.m takes its data from the MMRF, and the lane inputs carry noise
        for (int k = 0; k < COLUMNS; k++) mmrf_st_data[s][k*8+:8] = o.data[k];
        for (int k = 0; k < COLUMNS; k++) st_data[s][k*8+:8] = 8'($urandom());
        st_mask[s] = COLUMNS'($urandom());
      end
    end

    // VAGU commit at age 4
    if (!kill) begin
      int index = (cycle - 3 + RING) % RING;
      if (csr_wr.valid && csr_wr.addr[11:6] == 6'h01) begin
        comm_va[csr_wr.addr[2:0]] = csr_write(comm_va[csr_wr.addr[2:0]], csr_wr.addr, csr_wr.data);
      end
      for (int s = 1; s >= 0; s--) begin
        if (ring[index][s].valid && ring[index][s].update && !ring[index][s].killed) begin
          comm_va[ring[index][s].va].addr = ring[index][s].new_addr;
        end
      end
    end

    // Load snapshot at age 2
    for (int s = 0; s < 2; s++) begin
      int index = (cycle - 1 + RING) % RING;
      if (ring[index][s].valid && ring[index][s].load) snapshot(index, s);
    end

    // Decode at age 1
    ring[slot_index][0].valid = 1'b0;
    ring[slot_index][1].valid = 1'b0;
    seen                      = spec_va;
    for (int s = 0; s < 2; s++) begin
      ring[slot_index][s]        = decode(p.word[s], p.pred[s], seen);
      ring[slot_index][s].killed = kill;
    end
    if (kill) begin
      spec_va = comm_va;
    end else begin
      if (p.csr_valid && p.csr_addr[11:6] == 6'h01) begin
        spec_va[p.csr_addr[2:0]] = csr_write(spec_va[p.csr_addr[2:0]], p.csr_addr, p.csr_data);
      end
      for (int s = 1; s >= 0; s--) begin
        if (ring[slot_index][s].valid && ring[slot_index][s].update) begin
          spec_va[ring[slot_index][s].va].addr = ring[slot_index][s].new_addr;
        end
      end
    end

    csr_rd_addr = CSR_VA_ADDR + csr_addr_t'($urandom_range(39));

    // External requests, held until granted
    if (axi_taken) axi_req = '0;
    axi_taken = 1'b0;
    if (!axi_req.valid && axi_traffic && $urandom_range(3) == 0) axi_req = random_request();
  endtask

  function automatic op_t decode(logic [31:0] word, logic [COLUMNS-1:0] pred, va_t regs[8]);
    op_t o;
    int  op = int'(word[31:26]);
    int  imm;
    va_t v;
    o       = '{default: '0};
    o.valid = (op >= 1 && op <= 5);
    if (!o.valid) return o;
    o.load  = (op == 1 || op == 3);
    o.store = (op == 2 || op == 4);
    o.vrf   = (op == 1 || op == 2);
    if (op == 5) begin
      o.va       = int'(word[17:15]);
      v          = regs[o.va];
      imm        = int'($signed(word[14:0]));
      o.update   = 1'b1;
      o.new_addr = {v.addr[17], 17'(int'(v.addr[16:0]) + imm)};
      o.valid    = 1'b1;
      o.load     = 1'b0;
      o.store    = 1'b0;
      return o;
    end
    if (o.vrf) begin
      o.va     = int'(word[17:15]);
      o.update = word[14];
      o.bytes  = access_size(word[13:12]);
      o.vd     = word[22:18];
    end else begin
      o.va     = int'(word[16:14]);
      o.update = word[13];
      o.bytes  = access_size(2'd0);
    end
    imm  = int'($signed(word[9:0]));
    v    = regs[o.va];
    o.ea = {v.addr[17], 17'(int'(v.addr[16:0]) + imm)};
    if (o.update) begin
      o.new_addr = modify(v, o.bytes);
      modes_seen[v.mode]++;
    end
    o.pred = o.vrf ? pred : '1;
    for (int k = 0; k < COLUMNS; k++) begin
      o.data[k] = 8'($urandom());
      if (k >= o.bytes) o.pred[k] = 1'b0;
    end
    offsets_seen[int'(o.ea[16:0])%COLUMNS]++;
    if ((int'(o.ea[16:0]) % HALF_BYTES) + o.bytes > HALF_BYTES) wraps_seen++;
    return o;
  endfunction

  function automatic va_t csr_write(va_t value, csr_addr_t addr, logic [31:0] data);
    va_t result = value;
    case (int'(addr[5:3]))
      0:       result.addr = data[17:0];
      1:       result.step = data[17:0];
      2:       result.base = data[17:0];
      3:       result.len = data[17:0];
      4:       result.mode = data[1:0];
      default: ;
    endcase
    return result;
  endfunction

  // Memory state at age 2, less bytes that a store of age 3 or 4 still holds
  task automatic snapshot(int ring_index, int slot);
    op_t o = ring[ring_index][slot];
    o.bad = 1'b0;
    for (int k = 0; k < o.bytes; k++) begin
      int index = byte_index(o.ea, k);
      o.expected[k] = mem[index];
      o.dontcare[k] = 1'b0;
      if (bad[index]) o.bad = 1'b1;
      for (int age = 3; age <= 4; age++) begin
        for (int s = 0; s < 2; s++) begin
          op_t w = ring[(cycle-age+1+RING)%RING][s];
          if (w.valid && w.store && !w.killed) begin
            for (int j = 0; j < w.bytes; j++) begin
              if (w.pred[j] && byte_index(w.ea, j) == index) o.dontcare[k] = 1'b1;
            end
          end
        end
      end
    end
    ring[ring_index][slot] = o;
  endtask

  task automatic check_outputs();
    op_t                 o;
    trap_report_t        expected_trap = '0;
    logic         [31:0] expected_csr;
    va_t                 v;

    // Trap at age 3, VL0 first
    for (int s = 1; s >= 0; s--) begin
      o = ring[(cycle-2+RING)%RING][s];
      if (o.valid && o.load && !o.killed && o.bad) begin
        expected_trap.valid = 1'b1;
        expected_trap.tval  = 32'(o.ea);
      end
    end
    check(trap.valid == expected_trap.valid, $sformatf(
          "trap valid %0b tval %h", trap.valid, trap.tval));
    if (expected_trap.valid) begin
      traps_seen++;
      check(trap.cause == TRAP_VMEM_PARITY && trap.tval == expected_trap.tval, $sformatf(
            "trap tval %h expected %h", trap.tval, expected_trap.tval));
    end
    if (trap.valid) kill_next = 1'b1;

    // Committed stores at age 4
    for (int s = 0; s < 2; s++) begin
      trace_vmem_t t = (s == 0) ? trace_vmem[0] : trace_vmem[1];
      o = ring[(cycle-3+RING)%RING][s];
      if (o.valid && o.store && !o.killed && !kill) begin
        bit ok = t.valid && t.addr == o.ea;
        for (int k = 0; k < COLUMNS; k++) begin
          ok &= t.mask[k] == o.pred[k];
          if (o.pred[k]) ok &= t.data[k*8+:8] == o.data[k];
        end
        check(ok, $sformatf("store trace slot %0d ea %h", s, o.ea));
      end else begin
        check(!t.valid, $sformatf("unexpected store trace slot %0d", s));
      end
    end

    // Address register updates at age 4
    for (int s = 0; s < 2; s++) begin
      trace_csr_t t = (s == 0) ? trace_csr1 : trace_csr2;
      o = ring[(cycle-3+RING)%RING][s];
      if (o.valid && o.update && !o.killed && !kill) begin
        check(t.valid && t.addr == CSR_VA_ADDR + csr_addr_t'(o.va) && t.data == 32'(o.new_addr),
              $sformatf("va update slot %0d: %h expected va%0d %h", s, t.data, o.va, o.new_addr));
      end else begin
        check(!t.valid, $sformatf("unexpected va update slot %0d", s));
      end
    end

    // Loads at age 6
    for (int s = 0; s < 2; s++) begin
      o = ring[(cycle-5+RING)%RING][s];
      if (o.valid && o.load && !o.killed) begin
        bit ok = o.vrf ? ld_valid[s] && !ld_mmrf[s] && ld_vd[s] == o.vd
                       : ld_mmrf[s] && !ld_valid[s];
        int first = -1;
        for (int k = 0; k < COLUMNS; k++) begin
          ok &= ld_mask[s][k] == (k < o.bytes);
          if (k < o.bytes && !o.dontcare[k] && ld_data[s][k*8+:8] !== o.expected[k]) begin
            ok = 1'b0;
            if (first < 0) first = k;
          end
          if (k < o.bytes && o.dontcare[k]) merges_seen++;
        end
        check(ok, $sformatf(
              "load slot %0d ea %h byte %0d read %h expected %h",
              s,
              o.ea,
              first,
              (first < 0) ? 8'h0 : ld_data[s][first*8+:8],
              (first < 0) ? 8'h0 : o.expected[first]
              ));
      end else begin
        check(!ld_valid[s] && !ld_mmrf[s], $sformatf("unexpected load slot %0d", s));
      end
    end

    // CSR read sees the registers of the next cycle
    v = spec_va[int'(csr_rd_addr[2:0])];
    case (int'(csr_rd_addr[5:3]))
      0:       expected_csr = 32'(v.addr);
      1:       expected_csr = 32'(v.step);
      2:       expected_csr = 32'(v.base);
      3:       expected_csr = 32'(v.len);
      default: expected_csr = 32'(v.mode);
    endcase
    check(csr_rd_data == expected_csr, $sformatf(
          "csr %h read %h expected %h", csr_rd_addr, csr_rd_data, expected_csr));
    for (int va = 0; va < 8; va++) begin
      check(va_half[va] == spec_va[va].addr[17], $sformatf("va_half %0d", va));
    end

    // External reads return four cycles after the grant
    begin
      return_t r = returns[cycle%RING];
      check(rvalid_axi == (r.valid && !r.dma) && rvalid_dma == (r.valid && r.dma),
            "external read valid");
      if (r.valid) begin
        bit ok = 1'b1;
        for (int k = 0; k < COLUMNS; k++) begin
          ok &= rdata[k*8+:8] === r.data[k];
          ok &= rerror[k] == r.bad[k];
        end
        check(ok, "external read data");
      end
      returns[cycle%RING].valid = 1'b0;
    end
  endtask

  task automatic update_memory();
    check(!dma_grant, "DMA grant without request");
    if (axi_grant) begin
      int index = int'(axi_req.line[10:0]) % LINES;
      int base = int'(axi_req.line[11]) * HALF_BYTES + index * COLUMNS;
      if (axi_req.write) begin
        axi_writes_seen++;
        for (int k = 0; k < COLUMNS; k++) begin
          if (axi_req.wbe[k]) begin
            mem[base+k] = axi_req.wdata[k*8+:8];
            bad[base+k] = parity_inject[k];
          end
        end
      end else begin
        return_t r;
        axi_reads_seen++;
        r.valid = 1'b1;
        r.dma   = 1'b0;
        for (int k = 0; k < COLUMNS; k++) begin
          r.data[k] = mem[base+k];
          r.bad[k]  = bad[base+k];
        end
        returns[(cycle+VMEM_RD_LATENCY)%RING] = r;
      end
      axi_taken = 1'b1;
    end

    // Store commit at age 4, in the column of each byte
    if (!kill) begin
      for (int s = 0; s < 2; s++) begin
        op_t o = ring[(cycle-3+RING)%RING][s];
        if (o.valid && o.store && !o.killed) begin
          for (int k = 0; k < o.bytes; k++) begin
            if (o.pred[k]) begin
              int index = byte_index(o.ea, k);
              mem[index] = o.data[k];
              bad[index] = parity_inject[index%COLUMNS];
            end
          end
        end
      end
    end
  endtask

  task automatic step();
    drive_inputs();
    @(negedge i_clk);
    check_outputs();
    update_memory();
    @(posedge i_clk);
    #1;
    cycle++;
  endtask

  task automatic drain_queue();
    while (queue.size() > 0) step();
    repeat (8) step();
  endtask

  // ===========================================================================
  // Directed and random phases
  // ===========================================================================

  function automatic logic [5:0] random_op();
    int pick = $urandom_range(9);
    if (pick < 4) return 6'h01;
    if (pick < 7) return 6'h02;
    if (pick == 7) return 6'h03;
    if (pick == 8) return 6'h04;
    return 6'h05;
  endfunction

  function automatic logic [31:0] random_word(int va);
    logic [5:0] op = random_op();
    int         imm = $urandom_range(1023);
    if (op == 6'h05) return enc_vaadd(va, $urandom_range(32767));
    if (op == 6'h03 || op == 6'h04) return enc_mmrf(op, va, 1'($urandom_range(1)), imm);
    return enc_vrf(
        op,
        $urandom_range(
            7
        ),
        $urandom_range(
            31
        ),
        va,
        1'($urandom_range(
            1
        )),
        $urandom_range(
            3
        ),
        $urandom_range(
            2
        ),
        imm
    );
  endfunction

  task automatic random_phase(int count);
    for (int n = 0; n < count; n++) begin
      packet_t p = empty_packet();
      int      va0 = $urandom_range(3);
      int      va1 = 4 + $urandom_range(3);
      // va0..va3 live in half 0 and va4..va7 in half 1, so a packet never
      // puts both slots on one half
      if ($urandom_range(1) != 0) begin
        int t = va0;
        va0 = va1;
        va1 = t;
      end
      if ($urandom_range(3) != 0) p.word[0] = random_word(va0);
      if ($urandom_range(3) != 0) p.word[1] = random_word(va1);
      p.pred[0] = random_pred(int'(p.word[0][11:10]) % 3);
      p.pred[1] = random_pred(int'(p.word[1][11:10]) % 3);
      if ($urandom_range(15) == 0) begin
        int va = $urandom_range(7);
        bit busy = (p.word[0] != 0) || (p.word[1] != 0);
        p.csr_valid = !busy;
        p.csr_addr  = CSR_VA_STEP + csr_addr_t'(va);
        p.csr_data  = 32'(18'($urandom_range(511) - 256));
      end
      queue.push_back(p);
      step();
    end
    drain_queue();
  endtask

  initial begin
    o_done        = 1'b0;
    errors        = 0;
    checks        = 0;
    cycle         = 0;
    kill          = 1'b0;
    kill_next     = 1'b0;
    random_kills  = 1'b0;
    axi_traffic   = 1'b0;
    axi_taken     = 1'b0;
    vec           = '0;
    csr_wr_spec   = '0;
    csr_wr        = '0;
    csr_rd_addr   = '0;
    dma_req       = '0;
    axi_req       = '0;
    parity_inject = '0;
    for (int s = 0; s < 2; s++) begin
      st_data[s]      = '0;
      st_mask[s]      = '0;
      mmrf_st_data[s] = '0;
    end
    for (int index = 0; index < RING; index++) begin
      ring[index][0]       = '{default: '0};
      ring[index][1]       = '{default: '0};
      csr_ring[index]      = '{default: '0};
      returns[index].valid = 1'b0;
    end
    for (int va = 0; va < 8; va++) begin
      spec_va[va] = '{default: '0};
      comm_va[va] = '{default: '0};
    end
    for (int index = 0; index < MEM_BYTES; index++) begin
      mem[index] = '0;
      bad[index] = 1'b0;
    end

    // Reset
    rst_n = 1'b0;
    repeat (3) @(posedge i_clk);
    #1;
    rst_n = 1'b1;

    // Fill both halves through the external port
    for (int half = 0; half < 2; half++) begin
      for (int line = 0; line < LINES; line++) begin
        axi_req       = random_request();
        axi_req.write = 1'b1;
        axi_req.wbe   = '1;
        axi_req.line  = {1'(half), 11'(line)};
        axi_taken     = 1'b0;
        step();
        while (!axi_taken) step();
      end
    end
    $display("filled %0d bytes", MEM_BYTES);

    // Every offset, with each half's last line wrapping to line 0
    for (int half = 0; half < 2; half++) begin
      for (int region = 0; region < 2; region++) begin
        automatic logic [17:0] base = (region == 0) ? 18'(COLUMNS * 3) : 18'(HALF_BYTES - COLUMNS);
        set_va(0, {1'(half), 17'(base)}, '0, '0, '0, 0);
        push_idle(1);
        for (int offset = 0; offset < COLUMNS; offset++) begin
          push_ops(enc_vrf(6'h02, 0, 0, 0, 1'b0, 0, 0, offset), '0);
          push_ops(enc_vrf(6'h01, 0, 5, 0, 1'b0, 0, 0, offset), '0);
          push_ops(enc_vrf(6'h01, 0, 6, 0, 1'b0, 0, 0, COLUMNS - 1 - offset), '0);
          push_idle(2);
          push_ops(enc_vrf(6'h01, 0, 7, 0, 1'b0, 0, 0, offset), '0);
          push_ops(enc_vrf(6'h01, 0, 8, 0, 1'b0, $urandom_range(3), 0, offset + 1), '0);
        end
        drain_queue();
      end
    end
    $display("offsets done at cycle %0d", cycle);

    // Every size and predicate pattern at every grain
    set_va(1, 18'h0_0100, '0, '0, '0, 0);
    for (int size = 0; size < 4; size++) begin
      for (int grain = 0; grain < 3; grain++) begin
        for (int vp = 0; vp < 8; vp++) begin
          push_ops(enc_vrf(6'h02, vp, 1, 1, 1'b0, size, grain, vp * 3), '0);
          push_idle(2);
          push_ops(enc_vrf(6'h01, 0, 2, 1, 1'b0, 0, grain, vp * 3), '0);
        end
      end
    end
    drain_queue();

    // A store, then loads of its bytes in each of the next six cycles
    set_va(2, 18'h2_0200, '0, '0, '0, 0);
    for (int repeat_index = 0; repeat_index < 4; repeat_index++) begin
      automatic int offset = $urandom_range(COLUMNS - 1);
      push_ops('0, enc_vrf(6'h02, 0, 3, 2, 1'b0, 0, 0, offset));
      for (int gap = 1; gap <= 6; gap++)
      push_ops('0, enc_vrf(6'h01, 0, gap, 2, 1'b0, 0, 0, offset));
      push_idle(3);
    end
    drain_queue();

    // Address modes: linear and stride, circular both ways, bit reverse
    for (int size = 0; size < 4; size++) begin
      set_va(3, 18'h0_1F00 + 18'(size), '0, '0, '0, 0);
      repeat (6) push_ops(enc_vrf(6'h01, 0, 1, 3, 1'b1, size, 0, 0), '0);
    end
    set_va(4, 18'h2_0040, 18'h3_FFC4, '0, '0, 1);
    repeat (8) push_ops(enc_vrf(6'h01, 0, 1, 4, 1'b1, 0, 0, 0), '0);
    set_va(5, 18'h2_0400, 18'h0_0030, 18'h2_0400, 18'h0_0100, 2);
    repeat (24) push_ops('0, enc_vrf(6'h01, 0, 1, 5, 1'b1, 0, 0, 0));
    set_va(5, 18'h2_0400, 18'h3_FFD0, 18'h2_0400, 18'h0_0100, 2);
    repeat (24) push_ops('0, enc_mmrf(6'h03, 5, 1'b1, 0));
    set_va(6, 18'h0_0000, 18'h0_0020, '0, '0, 3);
    repeat (20) push_ops(enc_vrf(6'h01, 0, 1, 6, 1'b1, 3, 0, 0), '0);
    set_va(7, 18'h3_FF00, '0, '0, '0, 0);
    push_ops(enc_vaadd(7, 300), '0);
    push_ops(enc_vaadd(7, -2000), '0);
    push_ops(enc_vaadd(7, 16383), '0);
    push_ops(enc_vrf(6'h02, 0, 1, 7, 1'b1, 1, 0, 0), '0);
    drain_queue();
    $display("address modes done at cycle %0d", cycle);

    // Parity: bad bytes from the core and the external port, then repaired
    set_va(0, 18'h0_0800, '0, '0, '0, 0);
    set_va(4, 18'h2_0800, '0, '0, '0, 0);
    push_idle(1);
    drain_queue();
    parity_inject = 64'h0000_0000_0000_0100 | 64'(1) << (COLUMNS - 1);
    push_ops_unmasked(enc_vrf(6'h02, 0, 1, 0, 1'b0, 0, 0, 0), enc_vrf(6'h02, 0, 1, 4, 1'b0, 0, 0, 8
                      ));
    drain_queue();
    parity_inject = '0;
    push_ops(enc_vrf(6'h01, 0, 1, 0, 1'b0, 3, 0, 4), '0);
    push_idle(8);
    push_ops(enc_vrf(6'h01, 0, 1, 0, 1'b0, 0, 0, 0), '0);
    push_idle(8);
    push_ops(enc_vrf(6'h01, 0, 1, 0, 1'b0, 0, 0, 3), enc_vrf(6'h01, 0, 2, 4, 1'b0, 0, 0, 3));
    push_idle(8);
    push_ops('0, enc_vrf(6'h01, 0, 2, 4, 1'b0, 0, 0, 0));
    push_idle(8);
    drain_queue();
    axi_req       = '0;
    axi_req.valid = 1'b1;
    axi_req.line  = {1'b0, 11'((32'h800 / COLUMNS) % LINES)};
    axi_taken     = 1'b0;
    step();
    while (!axi_taken) step();
    repeat (6) step();
    push_ops(enc_vrf(6'h02, 0, 1, 0, 1'b0, 0, 0, 0), enc_vrf(6'h02, 0, 1, 4, 1'b0, 0, 0, 8));
    drain_queue();
    $display("parity done at cycle %0d, traps %0d", cycle, traps_seen);

    // Random traffic with kills and external requests
    for (int va = 0; va < 8; va++) begin
      set_va(va, {1'(va / 4), 17'($urandom_range(HALF_BYTES - 1))}, 18'($urandom_range(255)), {
             1'(va / 4), 17'($urandom_range(1023))}, 18'(256 + $urandom_range(1023)),
             $urandom_range(3));
    end
    drain_queue();
    random_kills = 1'b1;
    axi_traffic  = 1'b1;
    random_phase(RANDOM_CYCLES);
    random_kills = 1'b0;
    axi_traffic  = 1'b0;
    while (axi_req.valid && !axi_taken) step();
    repeat (8) step();

    // Summary
    begin
      automatic int missing = 0;
      for (int offset = 0; offset < COLUMNS; offset++) if (offsets_seen[offset] == 0) missing++;
      check(missing == 0, $sformatf("%0d offsets never used", missing));
      for (int mode = 0; mode < 4; mode++) check(modes_seen[mode] > 0, "address mode unused");
      check(wraps_seen > 0 && traps_seen >= 3 && kills_seen > 0, "coverage");
      check(axi_reads_seen > 0 && axi_writes_seen > 0, "external traffic");
    end
    $display(
        "LANES %0d LINES %0d: %0d checks, %0d errors, wraps %0d, traps %0d, kills %0d, axi r/w %0d/%0d, skipped in-flight bytes %0d",
        LANES, LINES, checks, errors, wraps_seen, traps_seen, kills_seen, axi_reads_seen,
        axi_writes_seen, merges_seen);
    o_errors = errors;
    o_checks = checks;
    o_done   = 1'b1;
  end

endmodule
