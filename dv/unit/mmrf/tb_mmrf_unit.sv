// -----------------------------------------------------------------------------
// tb_mmrf_unit.sv
// Random and directed testbench of the MMRF
// -----------------------------------------------------------------------------

module tb_mmrf_unit;

  import mvd_pkg::*;

  parameter int LANES = 16;

  localparam int VLEN_W = LANES * WORD_W;
  localparam int HISTORY = 8;
  localparam int MAX_REPORT = 40;
  localparam int MCFG_LATENCY = 6;
  localparam int WRITE_LATENCY = 6;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [VLEN_W-1:0] vec_t;

  // ===========================================================================
  // Reference, written from the instruction set
  // ===========================================================================

  // Order g of a configuration code
  function automatic int order(int code);
    return LANES >> code;
  endfunction

  function automatic bit legal(int code, int matrix, int index);
    int g = order(code);
    int blocks = LANES / g;
    return index < g && matrix < blocks * blocks;
  endfunction

  // Word reached by lane l: a row access mK.rJ reaches row b g + J, and a
  // column access reaches W[b g + i][q g + J] in lane q g + i
  function automatic void locate(int code, bit col, int matrix, int index, int lane, output int row,
                                 output int column);
    int g = order(code);
    int b = matrix / (LANES / g);
    if (!col) begin
      row    = b * g + index;
      column = lane;
    end else begin
      row    = b * g + lane % g;
      column = (lane / g) * g + index;
    end
  endfunction

  word_t model_w    [LANES][LANES];
  bit    model_known[LANES][LANES];
  int    model_busy [LANES][LANES];
  int    model_cfg;

  function automatic vec_t model_read(int code, bit col, int matrix, int index);
    vec_t value;
    for (int lane = 0; lane < LANES; lane++) begin
      int row, column;
      locate(code, col, matrix, index, lane, row, column);
      value[WORD_W*lane+:WORD_W] = model_w[row][column];
    end
    return value;
  endfunction

  function automatic bit model_readable(int code, bit col, int matrix, int index, int issue);
    for (int lane = 0; lane < LANES; lane++) begin
      int row, column;
      locate(code, col, matrix, index, lane, row, column);
      if (!model_known[row][column] || model_busy[row][column] > issue) return 0;
    end
    return 1;
  endfunction

  function automatic void model_write(int code, bit col, int matrix, int index, vec_t value);
    for (int lane = 0; lane < LANES; lane++) begin
      int row, column;
      locate(code, col, matrix, index, lane, row, column);
      model_w[row][column]     = value[WORD_W*lane+:WORD_W];
      model_known[row][column] = 1;
    end
  endfunction

  function automatic void model_reserve(int code, bit col, int matrix, int index, int landing);
    for (int lane = 0; lane < LANES; lane++) begin
      int row, column;
      locate(code, col, matrix, index, lane, row, column);
      model_busy[row][column] = landing;
    end
  endfunction

  // ===========================================================================
  // Design
  // ===========================================================================

  logic                     clk;
  logic                     rst_n;
  logic                     kill;
  vec_issue_t               vec;
  mcfg_e                    mcfg;
  vec_t                     src         [2];
  logic                     res_valid   [2];
  vec_t                     res_data    [2];
  vec_t                     st_data     [2];
  logic                     ld_valid    [2];
  vec_t                     ld_data     [2];
  csr_addr_t                csr_rd_addr;
  logic        [WORD_W-1:0] csr_rd_data;
  trace_mmrf_t              trace_mmrf;
  trace_csr_t               trace_csr;

  mvd_mmrf #(
      .LANES(LANES)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_kill       (kill),
      .i_vec        (vec),
      .o_mcfg       (mcfg),
      .i_src        (src),
      .o_res_valid  (res_valid),
      .o_res_data   (res_data),
      .o_st_data    (st_data),
      .i_ld_valid   (ld_valid),
      .i_ld_data    (ld_data),
      .i_csr_rd_addr(csr_rd_addr),
      .o_csr_rd_data(csr_rd_data),
      .o_trace_mmrf (trace_mmrf),
      .o_trace_csr  (trace_csr)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Packets
  // ===========================================================================

  // Slot kinds: 0 none, 1 other operation, 2 read, 3 write, 4 mcfg
  typedef struct {
    bit         valid;
    int         kind[4];
    bit         col[4];
    int         matrix[4];
    int         index[4];
    int         code;
    int         mcfg_code;
    slot_word_t word[4];
    bit         killed;
    vec_t       read_value[4];
    vec_t       write_value;
    int         writer;
  } packet_t;

  packet_t ring[HISTORY];
  int cycle;
  int errors;
  int checks;
  int cfg_block_until;

  // Coverage
  int cover_access[2][2][3][16][16];  // read or write, row or column, code, K, J
  int cover_slot[4][2];  // slot, read or write
  int cover_at_latency;
  int cover_kill;
  int cover_mcfg[3];

  function automatic void report(string what, string detail);
    errors++;
    if (errors <= MAX_REPORT) $display("ERROR cycle %0d %s: %s", cycle, what, detail);
  endfunction

  function automatic slot_word_t encode(int slot, int kind, bit col, int matrix, int index,
                                        int code);
    logic [31:0] noise;
    noise = $urandom();
    if (kind == 0) return '0;
    if (slot < 2) begin
      case (kind)
        1: return {6'(V_ALU_VV), noise[25:13], 1'b0, noise[11:0]};
        2:
        return {
          6'(V_MRD), 3'd0, noise[4:0], noise[5], 4'(index), noise[7:6], 4'(matrix), 2'd0, 4'd0, col
        };
        3:
        return {
          6'(V_MWR),
          3'd0,
          noise[4],
          4'(index),
          noise[9:5],
          noise[11:10],
          4'(matrix),
          2'd0,
          4'd0,
          col
        };
        default: return {6'(V_MCFG), noise[25:5], 3'd0, 2'(code)};
      endcase
    end
    case (kind)
      1:       return {6'(VL_LD), noise[25:12], 2'd0, noise[9:0]};
      2:       return {6'(VL_ST_M), col, 4'(matrix), 4'(index), noise[16:13], 3'd0, noise[9:0]};
      default: return {6'(VL_LD_M), col, 4'(matrix), 4'(index), noise[16:13], 3'd0, noise[9:0]};
    endcase
  endfunction

  // Draws an access that is legal at the order and, for a read, free of
  // writes in flight
  function automatic bit draw_access(int code, bit read, int issue, output bit col,
                                     output int matrix, output int index);
    int g = order(code);
    int blocks = (LANES / g) * (LANES / g);
    for (int attempt = 0; attempt < 8; attempt++) begin
      col    = 1'($urandom_range(1));
      matrix = $urandom_range(blocks - 1);
      index  = $urandom_range(g - 1);
      if (!read || model_readable(code, col, matrix, index, issue)) return 1;
    end
    return 0;
  endfunction

  // The packet presented at age 1 in this cycle issued one cycle earlier
  function automatic packet_t draw_packet(int code, int issue, int phase);
    packet_t p;
    int      readers;
    bit      writer;
    int      slots   [4];
    p.valid     = ($urandom_range(9) != 0);
    p.code      = code;
    p.writer    = -1;
    p.mcfg_code = -1;
    readers     = 0;
    writer      = 0;
    for (int slot = 0; slot < 4; slot++) begin
      p.kind[slot]   = 0;
      p.col[slot]    = 0;
      p.matrix[slot] = 0;
      p.index[slot]  = 0;
    end
    if (p.valid) begin
      slots = '{0, 1, 2, 3};
      for (int n = 3; n > 0; n--) begin
        int pick = $urandom_range(n);
        int held = slots[n];
        slots[n]    = slots[pick];
        slots[pick] = held;
      end
      foreach (slots[n]) begin
        int slot = slots[n];
        int roll = $urandom_range(99);
        if (phase == 1 && slot < 2 && roll < 4 && issue >= cfg_block_until && p.mcfg_code < 0) begin
          p.kind[slot] = 4;
          p.mcfg_code  = $urandom_range(2);
        end else if (issue < cfg_block_until) begin
          p.kind[slot] = (roll < 30) ? 1 : 0;
        end else if (roll < 35 && !writer) begin
          if (draw_access(code, 0, issue, p.col[slot], p.matrix[slot], p.index[slot])) begin
            p.kind[slot] = 3;
            writer       = 1;
            p.writer     = slot;
          end
        end else if (roll < 75 && readers < 2) begin
          if (draw_access(code, 1, issue, p.col[slot], p.matrix[slot], p.index[slot])) begin
            p.kind[slot] = 2;
            readers++;
          end
        end else if (roll < 90) begin
          p.kind[slot] = 1;
        end
      end
    end
    for (int slot = 0; slot < 4; slot++) begin
      p.word[slot] =
          encode(slot, p.kind[slot], p.col[slot], p.matrix[slot], p.index[slot], p.mcfg_code);
    end
    p.killed = 0;
    return p;
  endfunction

  // ===========================================================================
  // Run
  // ===========================================================================

  function automatic vec_t random_vec();
    vec_t value;
    for (int lane = 0; lane < LANES; lane++) value[WORD_W*lane+:WORD_W] = $urandom();
    return value;
  endfunction

  initial begin
    int      cycles;
    int      di_code;
    int      issue;
    packet_t empty;

    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    errors           = 0;
    checks           = 0;
    cover_at_latency = 0;
    cover_kill       = 0;
    cfg_block_until  = 0;
    model_cfg        = 0;
    for (int row = 0; row < LANES; row++) begin
      for (int column = 0; column < LANES; column++) begin
        model_known[row][column] = 0;
        model_busy[row][column]  = 0;
      end
    end
    empty.valid     = 0;
    empty.writer    = -1;
    empty.mcfg_code = -1;
    for (int slot = 0; slot < 4; slot++) begin
      empty.kind[slot] = 0;
      empty.word[slot] = '0;
    end
    empty.killed = 0;
    for (int n = 0; n < HISTORY; n++) ring[n] = empty;

    rst_n       = 1'b0;
    kill        = 1'b0;
    vec         = '0;
    csr_rd_addr = '0;
    for (int slot = 0; slot < 2; slot++) begin
      src[slot]      = '0;
      ld_valid[slot] = 1'b0;
      ld_data[slot]  = '0;
    end
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    di_code = 0;

    for (cycle = 0; cycle < cycles; cycle++) begin
      packet_t now;
      packet_t age2;
      packet_t age4;
      packet_t age6;
      int      phase;

      // Phase 0 writes every row in 16x16 so that every word is defined,
      // phase 1 is random traffic
      phase = (cycle < LANES + 8) ? 0 : 1;
      issue = cycle - 1;

      // Age 1 packet of this cycle
      if (phase == 0) begin
        now       = empty;
        now.valid = 1;
        now.code  = di_code;
        if (cycle < LANES) begin
          now.kind[0]   = 3;
          now.col[0]    = 0;
          now.matrix[0] = 0;
          now.index[0]  = cycle;
          now.writer    = 0;
          now.word[0]   = encode(0, 3, 0, 0, cycle, 0);
        end
        now.killed = 0;
      end else begin
        now = draw_packet(di_code, issue, phase);
      end
      if (now.mcfg_code >= 0) cfg_block_until = issue + MCFG_LATENCY;
      if (now.writer >= 0) begin
        model_reserve(now.code, now.col[now.writer], now.matrix[now.writer], now.index[now.writer],
                      issue + WRITE_LATENCY);
      end

      // Reads see the words as they stand at age 1
      for (int slot = 0; slot < 4; slot++) begin
        if (now.kind[slot] == 2) begin
          now.read_value[slot] =
              model_read(now.code, now.col[slot], now.matrix[slot], now.index[slot]);
        end
      end
      ring[cycle%HISTORY] = now;

      vec                 = '0;
      vec.valid           = now.valid;
      vec.v0              = now.word[0];
      vec.v1              = now.word[1];
      vec.vl0             = now.word[2];
      vec.vl1             = now.word[3];
      kill                = (phase == 1) && ($urandom_range(39) == 0);
      if (kill) begin
        cover_kill++;
        for (int age = 0; age < 4; age++) begin
          if (cycle - age >= 0) ring[(cycle-age)%HISTORY].killed = 1;
        end
      end
      for (int slot = 0; slot < 2; slot++) begin
        src[slot]     = random_vec();
        ld_data[slot] = random_vec();
      end
      csr_rd_addr = ($urandom_range(1) == 0) ? CSR_MCFG : csr_addr_t'($urandom_range(15));

      age2        = (cycle >= 1) ? ring[(cycle-1)%HISTORY] : empty;
      age4        = (cycle >= 3) ? ring[(cycle-3)%HISTORY] : empty;
      age6        = (cycle >= 5) ? ring[(cycle-5)%HISTORY] : empty;

      // mwr data is taken from the lanes at age 2
      if (age2.valid && age2.writer >= 0 && age2.writer < 2) begin
        ring[(cycle-1)%HISTORY].write_value = src[age2.writer];
      end
      if (age6.valid && age6.writer >= 2) begin
        ring[(cycle-5)%HISTORY].write_value = ld_data[age6.writer-2];
      end
      age6 = (cycle >= 5) ? ring[(cycle-5)%HISTORY] : empty;
      for (int slot = 0; slot < 2; slot++) begin
        ld_valid[slot] = age6.valid && !age6.killed && age6.writer == 2 + slot;
      end

      #2;
      check(age2, age4, age6);

      // Landing at age 6, visible from the next cycle
      if (age6.valid && !age6.killed) begin
        if (age6.writer >= 0) begin
          model_write(age6.code, age6.col[age6.writer], age6.matrix[age6.writer],
                      age6.index[age6.writer], age6.write_value);
        end
        if (age6.mcfg_code >= 0) model_cfg = age6.mcfg_code;
      end

      // Order seen by the decode of the next cycle, with the next landing
      begin
        packet_t next6;
        next6   = (cycle >= 4) ? ring[(cycle-4)%HISTORY] : empty;
        di_code = model_cfg;
        if (next6.valid && !next6.killed && next6.mcfg_code >= 0) di_code = next6.mcfg_code;
      end

      sample (now);
      @(posedge clk);
      #1;
    end

    final_report();
    $finish;
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  function automatic void check(packet_t age2, packet_t age4, packet_t age6);
    int landing_cfg;

    // Order for the decode of this cycle
    landing_cfg = model_cfg;
    if (age6.valid && !age6.killed && age6.mcfg_code >= 0) landing_cfg = age6.mcfg_code;
    checks++;
    if (int'(mcfg) != landing_cfg) report("mcfg", $sformatf("got %0d want %0d", mcfg, landing_cfg));

    checks++;
    if (csr_rd_addr == CSR_MCFG) begin
      if (csr_rd_data !== WORD_W'(landing_cfg)) begin
        report("csr", $sformatf("MCFG got %h want %0d", csr_rd_data, landing_cfg));
      end
    end else if (csr_rd_data !== '0) begin
      report("csr", $sformatf("addr %h got %h want 0", csr_rd_addr, csr_rd_data));
    end

    // mcfg commit event
    checks++;
    if (age6.valid && !age6.killed && age6.mcfg_code >= 0) begin
      if (!trace_csr.valid || trace_csr.addr != CSR_MCFG
          || trace_csr.data != WORD_W'(age6.mcfg_code)) begin
        report("trace_csr", $sformatf("got %p want MCFG %0d", trace_csr, age6.mcfg_code));
      end
    end else if (trace_csr.valid) begin
      report("trace_csr", $sformatf("unexpected %p", trace_csr));
    end

    // MMRF write event and its data
    checks++;
    if (age6.valid && !age6.killed && age6.writer >= 0) begin
      trace_mmrf_t expect_trace;
      int          slot;
      slot                          = age6.writer;
      expect_trace                  = '0;
      expect_trace.valid            = 1'b1;
      expect_trace.col              = age6.col[slot];
      expect_trace.matrix           = 4'(age6.matrix[slot]);
      expect_trace.index            = 4'(age6.index[slot]);
      expect_trace.data[VLEN_W-1:0] = age6.write_value;
      if (trace_mmrf !== expect_trace) begin
        report("trace_mmrf", $sformatf("slot %0d got %p want %p", slot, trace_mmrf, expect_trace));
      end
    end else if (trace_mmrf.valid !== 1'b0) begin
      report("trace_mmrf", $sformatf("unexpected %p", trace_mmrf));
    end

    // mrd results at age 4
    for (int slot = 0; slot < 2; slot++) begin
      bit expected;
      expected = age4.valid && !age4.killed && age4.kind[slot] == 2;
      checks++;
      if (res_valid[slot] !== expected) begin
        report($sformatf("res_valid[%0d]", slot), $sformatf(
               "got %b want %b", res_valid[slot], expected));
      end else if (expected && res_data[slot] !== age4.read_value[slot]) begin
        report($sformatf("res_data[%0d]", slot), $sformatf(
               "got %h want %h", res_data[slot], age4.read_value[slot]));
      end
    end

    // vst.m data at age 2, driven whatever the kill
    for (int slot = 0; slot < 2; slot++) begin
      if (age2.valid && age2.kind[2+slot] == 2) begin
        checks++;
        if (st_data[slot] !== age2.read_value[2+slot]) begin
          report($sformatf("st_data[%0d]", slot), $sformatf(
                 "got %h want %h", st_data[slot], age2.read_value[2+slot]));
        end
      end
    end
  endfunction

  // ===========================================================================
  // Coverage
  // ===========================================================================

  function automatic void sample (packet_t p);
    if (!p.valid) return;
    for (int slot = 0; slot < 4; slot++) begin
      if (p.kind[slot] inside {2, 3}) begin
        int dir = (p.kind[slot] == 2) ? 0 : 1;
        cover_access[dir][p.col[slot]][p.code][p.matrix[slot]][p.index[slot]]++;
        cover_slot[slot][dir]++;
      end
      if (p.kind[slot] == 4) cover_mcfg[p.mcfg_code]++;
      // A read issued exactly at the write latency of one of its words
      if (p.kind[slot] == 2) begin
        for (int lane = 0; lane < LANES; lane++) begin
          int row, column;
          locate(p.code, p.col[slot], p.matrix[slot], p.index[slot], lane, row, column);
          if (model_busy[row][column] == cycle - 1 && cycle > LANES + 8) begin
            cover_at_latency++;
            break;
          end
        end
      end
    end
  endfunction

  function automatic void final_report();
    int missing = 0;
    for (int dir = 0; dir < 2; dir++) begin
      for (int col = 0; col < 2; col++) begin
        for (int code = 0; code < 3; code++) begin
          for (int matrix = 0; matrix < 16; matrix++) begin
            for (int index = 0; index < 16; index++) begin
              if (legal(
                      code, matrix, index
                  ) && cover_access[dir][col][code][matrix][index] == 0) begin
                missing++;
                if (missing <= 10) begin
                  $display("ERROR coverage: %s %s code %0d K %0d J %0d never issued",
                           (dir != 0) ? "write" : "read", (col != 0) ? "column" : "row", code,
                           matrix, index);
                end
              end
            end
          end
        end
      end
    end
    for (int slot = 0; slot < 4; slot++) begin
      for (int dir = 0; dir < 2; dir++) begin
        if (cover_slot[slot][dir] == 0) begin
          missing++;
          $display("ERROR coverage: slot %0d %s never issued", slot, (dir != 0) ? "write" : "read");
        end
      end
    end
    for (int code = 0; code < 3; code++) begin
      if (cover_mcfg[code] == 0) begin
        missing++;
        $display("ERROR coverage: mcfg %0d never issued", code);
      end
    end
    if (cover_at_latency == 0) begin
      missing++;
      $display("ERROR coverage: no read at the write latency");
    end
    if (cover_kill == 0) begin
      missing++;
      $display("ERROR coverage: no kill");
    end
    $display(
        "%0d lanes, %0d cycles, %0d checks, %0d errors, %0d empty coverage bins, %0d reads at the latency, %0d kills",
        LANES, cycle, checks, errors, missing, cover_at_latency, cover_kill);
    if (errors == 0 && missing == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
  endfunction

endmodule
