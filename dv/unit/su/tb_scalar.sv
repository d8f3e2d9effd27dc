// -----------------------------------------------------------------------------
// tb_scalar.sv
// Random-packet unit test of the scalar unit
// -----------------------------------------------------------------------------

// The model executes each packet at issue, which is exact only because the
// generator keeps to the in-flight rule. A packet that an older trap kills can
// see results of other killed packets on its reads, so those are not checked.
module tb_scalar;
  import mvd_pkg::*;

  localparam int RING = 8;
  localparam int GENERAL_LAST = 47;
  localparam int INDEX_FIRST = 48;
  localparam int POINTER_FIRST = 56;
  localparam int CORE_LINES = 32;
  localparam int EXT_LINES = 32;
  localparam int NEVER = 32'h7fff_ffff;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int ALL_LINES = 2 ** DMEM_LINE_IDX_W;
  localparam int WR_LOAD = 0;
  localparam int WR_MAC = 1;
  localparam int WR_S0 = 2;
  localparam int WR_S1 = 3;
  localparam int WR_SAGU = 4;
  localparam int WR_V2S0 = 5;
  localparam int WR_CTL = 7;
  localparam int S_LD_X_OP = SLS_LD_X;
  localparam int S_ST_X_OP = SLS_ST_X;
  localparam int DMA_READ = 0;
  localparam int DMA_WRITE = 1;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                           clk;
  logic                           rst_n;
  logic                           su_valid;
  slot_word_t                     su_s0;
  slot_word_t                     su_s1;
  slot_word_t                     su_sls;
  logic                           ctl_wr_valid;
  logic         [ SREG_IDX_W-1:0] ctl_wr_idx;
  logic         [     WORD_W-1:0] ctl_wr_data;
  logic         [ SREG_IDX_W-1:0] rd_idx       [              4];
  logic         [     WORD_W-1:0] rd_data      [              4];
  logic         [ PRED_COUNT-1:0] pred;
  logic                           v2s_valid    [              2];
  logic         [ SREG_IDX_W-1:0] v2s_idx      [              2];
  logic         [     WORD_W-1:0] v2s_data     [              2];
  logic                           kill;
  trap_report_t                   trap;
  logic                           bpush_valid;
  logic         [     WORD_W-1:0] bpush_data;
  dmem_req_t                      dma_req      [              2];
  logic         [            1:0] dma_grant;
  dmem_req_t                      axi_req;
  logic                           axi_grant;
  logic                           rvalid_dma;
  logic                           rvalid_axi;
  logic         [DMEM_LINE_W-1:0] rdata;
  trace_srf_t                     trace_srf    [TRACE_SRF_PORTS];
  trace_pred_t                    trace_pred   [              2];
  trace_dmem_t                    trace_dmem;
  // The watchpoint tap is checked in the debug unit's tests
  /* verilator lint_off UNUSEDSIGNAL */
  dbg_access_t                    dbg_access;
  /* verilator lint_on UNUSEDSIGNAL */

  mvd_scalar u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_su_valid       (su_valid),
      .i_su_pc          ('0),
      .i_su_s0          (su_s0),
      .i_su_s1          (su_s1),
      .i_su_sls         (su_sls),
      .i_ctl_wr_valid   (ctl_wr_valid),
      .i_ctl_wr_idx     (ctl_wr_idx),
      .i_ctl_wr_data    (ctl_wr_data),
      .i_rd_idx         (rd_idx),
      .o_rd_data        (rd_data),
      .o_pred           (pred),
      .i_v2s_valid      (v2s_valid),
      .i_v2s_idx        (v2s_idx),
      .i_v2s_data       (v2s_data),
      .i_kill           (kill),
      .o_trap           (trap),
      .o_dbg_access     (dbg_access),
      .o_bpush_valid    (bpush_valid),
      .o_bpush_data     (bpush_data),
      .i_dmem_dma_req   (dma_req),
      .o_dmem_dma_grant (dma_grant),
      .i_dmem_axi_req   (axi_req),
      .o_dmem_axi_grant (axi_grant),
      .o_dmem_rvalid_dma(rvalid_dma),
      .o_dmem_rvalid_axi(rvalid_axi),
      .o_dmem_rdata     (rdata),
      .o_trace_srf      (trace_srf),
      .o_trace_pred     (trace_pred),
      .o_trace_dmem     (trace_dmem)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Model state
  // ===========================================================================

  typedef struct {
    logic        valid;
    logic [5:0]  idx;
    logic [31:0] data;
  } write_t;

  typedef struct {
    logic       valid;
    logic [2:0] idx;
    logic       value;
  } pwrite_t;

  logic    [           31:0] srf                [        SREG_COUNT];
  logic                      preds              [        PRED_COUNT];
  logic    [            7:0] mem                [    2**DMEM_ADDR_W];
  int                        reg_ready          [        SREG_COUNT];
  int                        pred_ready         [        PRED_COUNT];
  int                        word_ready         [2**(DMEM_ADDR_W-2)];

  // Expected results by cycle modulo RING
  write_t                    exp_srf            [              RING] [TRACE_SRF_PORTS];
  pwrite_t                   exp_pred           [              RING] [              2];
  logic                      exp_st             [              RING];
  logic    [           15:0] exp_st_addr        [              RING];
  logic    [            2:0] exp_st_size        [              RING];
  logic    [           31:0] exp_st_data        [              RING];
  logic                      exp_push           [              RING];
  logic    [           31:0] exp_push_data      [              RING];
  logic                      exp_trap           [              RING];
  logic    [            4:0] exp_cause          [              RING];
  logic    [           31:0] exp_tval           [              RING];
  logic                      kill_at            [              RING];
  write_t                    v2s_plan           [              RING] [              2];

  logic    [           31:0] exp_rd             [                 4];
  logic    [            7:0] exp_pred_mask;
  logic    [            7:0] exp_pred_value;

  // External ports
  logic    [DMEM_LINE_W-1:0] exp_rdata_q        [                 $];
  logic                      exp_rdma_q         [                 $];
  int                        exp_rtime_q        [                 $];

  int                        cycle;
  int                        killed_until;
  int                        errors;
  int                        checks;
  int                        traps_seen;
  int                        stats_ops          [string];
  int                        cover_merge;
  int                        recent_stores      [                 $];
  int                        cover_sb_max;
  int                        cover_ext_wait;
  int                        cover_two_grants;
  int                        cover_dma_pair;
  int                        cover_dma_turn;
  int                        arbitration_errors;
  logic                      turn_write;
  logic                      axi_refused;
  int                        axi_lost;
  int                        cover_axi_hold;
  int                        cover_conflict;

  typedef enum int {
    PHASE_PRELOAD,
    PHASE_RUN,
    PHASE_READBACK
  } phase_e;

  phase_e phase;
  int     num_packets;
  int     seed;
  int     issued;
  int     preload_line;
  int     readback_line;
  bit     dma_wait      [2];
  bit     axi_wait;
  bit     reads_checked;
  int     last_issue;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic int rand_range(int low, int high);
    return low + int'($urandom_range(32'(high - low)));
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < 32'(percent);
  endfunction

  function automatic int WR(int s);
    return (s == 0) ? WR_S0 : WR_S1;
  endfunction

  function automatic logic [31:0] enc_r(int op, bit neg, int pidx, int rd, int rs1, int rs2,
                                        int fn);
    return {6'(op), neg, 3'(pidx), 6'(rd), 6'(rs1), 6'(rs2), 4'(fn)};
  endfunction

  function automatic logic [31:0] enc_i(int op, bit neg, int pidx, int rd, int rs1, int imm);
    return {6'(op), neg, 3'(pidx), 6'(rd), 6'(rs1), 10'(imm)};
  endfunction

  function automatic logic [31:0] enc_u(int op, bit neg, int pidx, int rd, int imm);
    return {6'(op), neg, 3'(pidx), 6'(rd), 16'(imm)};
  endfunction

  function automatic logic [31:0] sext10(int imm);
    logic [9:0] field = 10'(imm);
    return {{22{field[9]}}, field};
  endfunction

  // Pick a register that may be read now, from [low, high], or r0
  function automatic int pick_src(int low, int high);
    for (int attempt = 0; attempt < 8; attempt++) begin
      int r = rand_range(low, high);
      if (reg_ready[r] <= cycle) return r;
    end
    return 0;
  endfunction

  // Pick a register that may be written now, or -1
  function automatic int pick_dst(int low, int high);
    for (int attempt = 0; attempt < 8; attempt++) begin
      int r = rand_range(low, high);
      if (reg_ready[r] <= cycle) return r;
    end
    return -1;
  endfunction

  function automatic int pick_pred();
    for (int attempt = 0; attempt < 8; attempt++) begin
      int p = rand_range(0, 7);
      if (pred_ready[p] <= cycle) return p;
    end
    return 0;
  endfunction

  function automatic logic [31:0] model_alu(int fn, logic [31:0] a, logic [31:0] b);
    logic signed [31:0] sa = a;
    logic signed [31:0] sb = b;
    case (fn)
      0:       return a + b;
      1:       return a - b;
      2:       return a & b;
      3:       return a | b;
      4:       return a ^ b;
      5:       return a << b[4:0];
      6:       return a >> b[4:0];
      7:       return sa >>> b[4:0];
      8:       return (sa < sb) ? 1 : 0;
      9:       return (a < b) ? 1 : 0;
      10:      return (sa < sb) ? a : b;
      11:      return (sa > sb) ? a : b;
      12:      return (a < b) ? a : b;
      13:      return (a > b) ? a : b;
      14: begin
        int zeros = 0;
        while (zeros < 32 && a[31-zeros] == 1'b0) zeros++;
        return 32'(zeros);
      end
      default: return (sa < 0) ? 32'(-sa) : a;
    endcase
  endfunction

  function automatic bit model_cond(int cond, logic [31:0] a, logic [31:0] b);
    case (cond)
      0:       return a == b;
      1:       return a != b;
      2:       return $signed(a) < $signed(b);
      3:       return $signed(a) >= $signed(b);
      4:       return a < b;
      default: return a >= b;
    endcase
  endfunction

  function automatic logic [31:0] model_mac(int fn, logic [31:0] a, logic [31:0] b, logic [31:0] c);
    longint          sp = longint'($signed(a)) * longint'($signed(b));
    longint unsigned up = longint'(a) * longint'(b);
    case (fn)
      0:       return sp[31:0];
      1:       return c + sp[31:0];
      2:       return c - sp[31:0];
      3:       return sp[63:32];
      default: return up[63:32];
    endcase
  endfunction

  function automatic int size_bytes(int size);
    case (size)
      0, 1:    return 1;
      2, 3:    return 2;
      default: return 4;
    endcase
  endfunction

  function automatic logic [31:0] mem_load(int addr, int size);
    logic [31:0] value = '0;
    for (int k = 0; k < size_bytes(size); k++) value[8*k+:8] = mem[addr+k];
    case (size)
      0:       return {{24{value[7]}}, value[7:0]};
      2:       return {{16{value[15]}}, value[15:0]};
      default: return value;
    endcase
  endfunction

  function automatic bit in_core_region(logic [31:0] ea);
    return (ea[31:16] == 0) && (ea[14:0] < 15'(CORE_LINES * DMEM_LINE_B));
  endfunction

  function automatic logic [31:0] pointer_value();
    return {
      16'h0, 1'($urandom_range(1)), 15'(rand_range(16, CORE_LINES * DMEM_LINE_B / 4 - 16) * 4)
    };
  endfunction

  // Slots of one packet may write one register, and the latest result sets
  // when it may be read again
  task automatic mark_ready(ref int ready[SREG_COUNT], input int r, input int latency);
    if (ready[r] == NEVER || ready[r] < cycle + latency) ready[r] = cycle + latency;
  endtask

  task automatic count_op(string name);
    if (stats_ops.exists(name)) stats_ops[name]++;
    else stats_ops[name] = 1;
  endtask

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // ===========================================================================
  // Packet generation and model execution
  // ===========================================================================

  // The packet of this cycle is generated, executed on the model state when
  // it is not killed, and its results are queued for the commit cycle.
  task automatic issue_packet(bit enable);
    write_t         writes     [TRACE_SRF_PORTS];
    pwrite_t        pwrites    [              2];
    int             ready_new  [     SREG_COUNT];
    int             pred_new   [     PRED_COUNT];
    bit             killed;
    bit             traps;
    int             slot_pred  [              3];
    bit             slot_neg   [              3];
    bit             slot_on    [              3];
    int             c4;
    int             c3;
    logic    [31:0] words      [              3];
    bit             store_now;
    int             store_addr;
    int             store_size;
    logic    [31:0] store_data;
    bit             push_now;
    logic    [31:0] push_data;
    int             trap_cause;
    logic    [31:0] trap_tval;

    c4 = int'((cycle + 4) % RING);
    c3 = int'((cycle + 3) % RING);
    for (int w = 0; w < TRACE_SRF_PORTS; w++) writes[w] = '{1'b0, 6'd0, 32'd0};
    for (int w = 0; w < 2; w++) pwrites[w] = '{1'b0, 3'd0, 1'b0};
    for (int r = 0; r < SREG_COUNT; r++) ready_new[r] = reg_ready[r];
    for (int p = 0; p < PRED_COUNT; p++) pred_new[p] = pred_ready[p];
    words      = '{32'd0, 32'd0, 32'd0};
    store_now  = 1'b0;
    store_addr = 0;
    store_size = 0;
    store_data = '0;
    push_now   = 1'b0;
    push_data  = '0;
    traps      = 1'b0;
    trap_cause = 0;
    trap_tval  = '0;
    killed     = cycle <= killed_until;

    // Predicates of S0, S1 and SLS
    for (int s = 0; s < 3; s++) begin
      slot_pred[s] = chance(30) ? pick_pred() : 0;
      slot_neg[s]  = chance(20);
      slot_on[s]   = preds[slot_pred[s]] ^ slot_neg[s];
    end

    // S0 and S1
    for (int s = 0; s < 2; s++) begin
      int choice;
      if (!enable || !chance(85)) continue;
      choice = rand_range(0, (s == 0) ? 11 : 10);
      case (choice)
        0, 1, 2: begin
          int fn = rand_range(0, 15);
          int rd = pick_dst(1, GENERAL_LAST);
          int rs1 = pick_src(0, SREG_COUNT - 1);
          int rs2 = (fn >= 14) ? 0 : pick_src(0, SREG_COUNT - 1);
          if (rd < 0) continue;
          words[s] = enc_r(S_ALU, slot_neg[s], slot_pred[s], rd, rs1, rs2, fn);
          count_op($sformatf("alu.%0d", fn));
          if (slot_on[s]) begin
            writes[WR(s)] = '{1'b1, 6'(rd), model_alu(fn, srf[rs1], srf[rs2])};
            mark_ready(ready_new, rd, 1);
          end
        end
        3, 4: begin
          int op = rand_range(S_ADDI, S_SRAI);
          int rd = pick_dst(1, GENERAL_LAST);
          int rs1 = pick_src(0, SREG_COUNT - 1);
          int imm = (op >= S_SLLI) ? rand_range(0, 31) : rand_range(-512, 511);
          int fn;
          if (rd < 0) continue;
          case (op)
            S_ADDI:  fn = 0;
            S_ANDI:  fn = 2;
            S_ORI:   fn = 3;
            S_XORI:  fn = 4;
            S_SLLI:  fn = 5;
            S_SRLI:  fn = 6;
            default: fn = 7;
          endcase
          words[s] = enc_i(op, slot_neg[s], slot_pred[s], rd, rs1, imm);
          count_op("alu.imm");
          if (slot_on[s]) begin
            writes[WR(s)] = '{1'b1, 6'(rd), model_alu(fn, srf[rs1], sext10(imm))};
            mark_ready(ready_new, rd, 1);
          end
        end
        5: begin
          bit          high = chance(50);
          int          rd = pick_dst(1, GENERAL_LAST);
          logic [15:0] imm = 16'($urandom);
          if (rd < 0) continue;
          words[s] = enc_u(high ? S_MOVHI : S_MOVI, slot_neg[s], slot_pred[s], rd, imm);
          count_op(high ? "movhi" : "movi");
          if (slot_on[s]) begin
            writes[WR(s)] = '{1'b1, 6'(rd), high ? {imm, srf[rd][15:0]} : {{16{imm[15]}}, imm}};
            mark_ready(ready_new, rd, 1);
          end
        end
        6, 7: begin
          bit          imm_form = chance(50);
          int          cond = rand_range(0, 5);
          int          pd = rand_range(0, 7);
          int          rs1 = pick_src(0, SREG_COUNT - 1);
          int          rs2 = pick_src(0, SREG_COUNT - 1);
          int          imm = rand_range(-512, 511);
          logic [31:0] b;
          if (pred_ready[pd] > cycle) continue;
          // Compare against a copy of rs1 now and then, so eq and ge come true
          if (chance(25)) rs2 = rs1;
          b = imm_form ? sext10(imm) : srf[rs2];
          words[s] = imm_form ? enc_i(S_CMPI, slot_neg[s], slot_pred[s], cond * 8 + pd, rs1, imm) :
              enc_r(S_CMP, slot_neg[s], slot_pred[s], cond * 8 + pd, rs1, rs2, 0);
          count_op(imm_form ? "cmpi" : "cmp");
          if (slot_on[s]) begin
            pwrites[s]   = '{pd != 0, 3'(pd), model_cond(cond, srf[rs1], b)};
            pred_new[pd] = cycle + 1;
          end
        end
        8: begin
          int fn = rand_range(0, 3);
          int pd = rand_range(1, 7);
          int pa = pick_pred();
          int pb = pick_pred();
          bit value;
          if (pred_ready[pd] > cycle) continue;
          case (fn)
            0:       value = preds[pa] & preds[pb];
            1:       value = preds[pa] | preds[pb];
            2:       value = preds[pa] ^ preds[pb];
            default: value = preds[pa] & !preds[pb];
          endcase
          words[s] = enc_r(S_PLOG, slot_neg[s], slot_pred[s], pd, pa, pb, fn);
          count_op("plog");
          if (slot_on[s]) begin
            pwrites[s]   = '{1'b1, 3'(pd), value};
            pred_new[pd] = cycle + 1;
          end
        end
        9, 10: begin
          if (s == 1 && choice == 10) begin
            int rs1 = pick_src(0, SREG_COUNT - 1);
            words[s] = enc_r(S_BPUSH, slot_neg[s], slot_pred[s], 0, rs1, 0, 0);
            count_op("bpush");
            if (slot_on[s]) begin
              push_now  = 1'b1;
              push_data = srf[rs1];
            end
          end else begin
            int fn = rand_range(0, 15);
            int rd = pick_dst(1, GENERAL_LAST);
            int rs1 = pick_src(0, SREG_COUNT - 1);
            int rs2 = (fn >= 14) ? 0 : pick_src(0, SREG_COUNT - 1);
            if (rd < 0) continue;
            words[s] = enc_r(S_ALU, slot_neg[s], slot_pred[s], rd, rs1, rs2, fn);
            count_op($sformatf("alu.%0d", fn));
            if (slot_on[s]) begin
              writes[WR(s)] = '{1'b1, 6'(rd), model_alu(fn, srf[rs1], srf[rs2])};
              mark_ready(ready_new, rd, 1);
            end
          end
        end
        default: begin
          int fn = rand_range(0, 4);
          int rd = pick_dst(1, GENERAL_LAST);
          int rs1 = pick_src(0, SREG_COUNT - 1);
          int rs2 = pick_src(0, SREG_COUNT - 1);
          if (rd < 0) continue;
          words[s] = enc_r(S_MUL, slot_neg[s], slot_pred[s], rd, rs1, rs2, fn);
          count_op($sformatf("mac.%0d", fn));
          if (slot_on[s]) begin
            writes[WR_MAC] = '{1'b1, 6'(rd), model_mac(fn, srf[rs1], srf[rs2], srf[rd])};
            mark_ready(ready_new, rd, 3);
          end
        end
      endcase
    end

    // SLS
    if (enable && chance(70)) begin
      int          kind = rand_range(0, 5);
      bit          load = (kind % 2) == 0;
      bit          pm = (kind == 2) || (kind == 3);
      bit          indexed = kind >= 4;
      int          size = load ? rand_range(0, 4) : 2 * rand_range(0, 2);
      int          bytes = size_bytes(size);
      bit          wild = chance(1);
      int          base = wild ? pick_src(1, GENERAL_LAST) : pick_src(POINTER_FIRST, 63);
      int          index = chance(50) ? 0 : pick_src(INDEX_FIRST, POINTER_FIRST - 1);
      int          imm = pm ? rand_range(-4, 4) * 4 : rand_range(-24, 24) * bytes;
      int          rd = load ? pick_dst(1, GENERAL_LAST) : pick_src(0, SREG_COUNT - 1);
      logic [31:0] offset;
      logic [31:0] ea;
      bit          misaligned;
      bit          out_of_range;
      int          op;

      // Aim at a recent store now and then, so that loads find bytes that
      // are still in the store buffer
      if (!pm && !indexed && recent_stores.size() != 0 && chance(40)) begin
        int target = recent_stores[$urandom_range(recent_stores.size()-1)];
        int delta;
        target = target + rand_range(0, 3);
        target = target - (target % bytes);
        delta  = target - int'(srf[base]);
        if (delta >= -512 && delta <= 511) imm = delta;
      end
      if (chance(1) && bytes > 1) imm = imm + 1;
      offset       = indexed ? srf[index] : sext10(imm);
      ea           = pm ? srf[base] : srf[base] + offset;
      misaligned   = (bytes == 2 && ea[0]) || (bytes == 4 && ea[1:0] != 0);
      out_of_range = ea[31:16] != 0;

      if (load) op = indexed ? S_LD_X_OP : (pm ? SLS_LDB_PM + size : SLS_LDB + size);
      else op = indexed ? S_ST_X_OP : (pm ? SLS_STB_PM + size / 2 : SLS_STB + size / 2);

      // An access that neither traps nor lands on a settled core word is
      // dropped, and so is one that would write a register still in flight
      if ((rd >= 0) && !(pm && load && rd == base) && (!pm || reg_ready[base] <= cycle) && (misaligned || out_of_range ||
          (in_core_region(
              ea
          ) && word_ready[ea[15:2]] <= cycle))) begin
        words[2] = indexed ? enc_r(op, slot_neg[2], slot_pred[2], rd, base, index, size) :
            enc_i(op, slot_neg[2], slot_pred[2], rd, base, imm);
        count_op($sformatf("%s%s.%0d", load ? "ld" : "st", pm ? ".pm" : (indexed ? ".x" : ""), size
                 ));
        if (slot_on[2]) begin
          if (misaligned || out_of_range) begin
            traps      = 1'b1;
            trap_cause = misaligned ? TRAP_DMEM_ALIGN : TRAP_DMEM_RANGE;
            trap_tval  = ea;
          end else if (load) begin
            writes[WR_LOAD] = '{1'b1, 6'(rd), mem_load(int'(ea[15:0]), size)};
            mark_ready(ready_new, rd, 3);
          end else begin
            store_now  = 1'b1;
            store_addr = int'(ea[15:0]);
            store_size = bytes;
            store_data = srf[rd];
            recent_stores.push_back(int'(ea[15:0]));
            if (recent_stores.size() > 4) void'(recent_stores.pop_front());
          end
          if (pm) begin
            writes[WR_SAGU] = '{1'b1, 6'(base), srf[base] + sext10(imm)};
            mark_ready(ready_new, base, 1);
          end
        end
      end
    end

    // Control write (csrr or jal link), latency 1
    ctl_wr_valid = 1'b0;
    ctl_wr_idx   = '0;
    ctl_wr_data  = '0;
    if (chance(enable ? 15 : 100)) begin
      int          r = chance(40) ? pick_dst(POINTER_FIRST, 63) : pick_dst(1, 63);
      logic [31:0] value;
      if (!enable) r = int'(cycle % SREG_COUNT);
      if (r >= POINTER_FIRST) value = pointer_value();
      else if (r >= INDEX_FIRST) value = 32'(rand_range(-16, 16) * 4);
      else value = $urandom;
      if (r > 0) begin
        ctl_wr_valid   = 1'b1;
        ctl_wr_idx     = 6'(r);
        ctl_wr_data    = value;
        writes[WR_CTL] = '{1'b1, 6'(r), value};
        mark_ready(ready_new, r, 1);
      end
    end

    // Vector-to-scalar writes, latency 4
    for (int k = 0; k < 2; k++) begin
      v2s_plan[c4][k] = '{1'b0, 6'd0, 32'd0};
      if (enable && chance(8)) begin
        int r = pick_dst(1, GENERAL_LAST);
        if (r > 0) begin
          v2s_plan[c4][k]   = '{1'b1, 6'(r), $urandom};
          writes[WR_V2S0+k] = v2s_plan[c4][k];
          mark_ready(ready_new, r, 4);
        end
      end
    end

    // Drive the slots
    su_valid = enable;
    su_s0    = words[0];
    su_s1    = words[1];
    su_sls   = words[2];

    // Traps and kills
    if (!killed && traps) begin
      exp_trap[c3]  = 1'b1;
      exp_cause[c3] = 5'(trap_cause);
      exp_tval[c3]  = trap_tval;
      kill_at[c4]   = 1'b1;
      killed_until  = cycle + 4;
      killed        = 1'b1;
      traps_seen++;
    end

    // A killed packet writes nothing, and the lane array drops its v2s
    // writes unless the kill lands in their commit cycle
    if (killed) begin
      if (!kill_at[c4]) v2s_plan[c4] = '{'{1'b0, 6'd0, 32'd0}, '{1'b0, 6'd0, 32'd0}};
      for (int w = 0; w < TRACE_SRF_PORTS; w++) exp_srf[c4][w].valid = 1'b0;
      for (int w = 0; w < 2; w++) exp_pred[c4][w].valid = 1'b0;
      exp_st[c4]   = 1'b0;
      exp_push[c4] = 1'b0;
      return;
    end

    // Losers of a same-cycle conflict are neither written nor traced
    for (int w = 0; w < TRACE_SRF_PORTS; w++) begin
      if (writes[w].idx == 0) writes[w].valid = 1'b0;
      for (int q = 0; q < w; q++) begin
        if (writes[q].valid && writes[w].valid && writes[q].idx == writes[w].idx) begin
          writes[w].valid = 1'b0;
          cover_conflict++;
        end
      end
    end
    if (pwrites[0].valid && pwrites[1].valid && pwrites[0].idx == pwrites[1].idx) begin
      pwrites[1].valid = 1'b0;
    end

    for (int w = TRACE_SRF_PORTS - 1; w >= 0; w--) begin
      exp_srf[c4][w] = writes[w];
      if (writes[w].valid) srf[writes[w].idx] = writes[w].data;
    end
    for (int w = 1; w >= 0; w--) begin
      exp_pred[c4][w] = pwrites[w];
      if (pwrites[w].valid) preds[pwrites[w].idx] = pwrites[w].value;
    end

    exp_st[c4] = store_now;
    if (store_now) begin
      exp_st_addr[c4] = 16'(store_addr);
      exp_st_size[c4] = 3'(store_size);
      exp_st_data[c4] = (store_size == 4) ? store_data :
          (store_data & ((32'd1 << (8 * store_size)) - 1));
      for (int k = 0; k < store_size; k++) mem[store_addr+k] = store_data[8*k+:8];
      word_ready[store_addr/4] = cycle + 3;
    end
    exp_push[c4]      = push_now;
    exp_push_data[c4] = push_data;

    for (int r = 0; r < SREG_COUNT; r++) reg_ready[r] = ready_new[r];
    for (int p = 0; p < PRED_COUNT; p++) pred_ready[p] = pred_new[p];
  endtask


  // ===========================================================================
  // External ports
  // ===========================================================================

  // The DMA read port only reads and its write port only writes
  function automatic dmem_req_t ext_request(int kind);
    dmem_req_t req;
    int        line = CORE_LINES + rand_range(0, EXT_LINES - 1);
    req.valid = 1'b1;
    case (kind)
      DMA_READ:  req.write = 1'b0;
      DMA_WRITE: req.write = 1'b1;
      default:   req.write = chance(50);
    endcase
    req.line = {1'($urandom_range(1)), 10'(line)};
    for (int k = 0; k < DMEM_LINE_W / 32; k++) req.wdata[32*k+:32] = $urandom;
    req.wbe = chance(50) ? '1 : $urandom;
    if (!req.write) begin
      req.wdata = '0;
      req.wbe   = '0;
    end
    return req;
  endfunction

  // A granted request is applied to the model memory at its grant cycle
  task automatic ext_grant(dmem_req_t req, bit dma);
    int                     base = int'(req.line) * DMEM_LINE_B;
    logic [DMEM_LINE_W-1:0] line;
    if (req.write) begin
      for (int k = 0; k < DMEM_LINE_B; k++) begin
        if (req.wbe[k]) mem[base+k] = req.wdata[8*k+:8];
      end
    end else begin
      for (int k = 0; k < DMEM_LINE_B; k++) line[8*k+:8] = mem[base+k];
      exp_rdata_q.push_back(line);
      exp_rdma_q.push_back(dma);
      exp_rtime_q.push_back(cycle + DMEM_RD_LATENCY);
    end
  endtask

  // ===========================================================================
  // Checks at the end of each cycle
  // ===========================================================================

  task automatic check_cycle();
    int ring = int'(cycle % RING);

    for (int w = 0; w < TRACE_SRF_PORTS; w++) begin
      checks++;
      if (trace_srf[w].valid !== exp_srf[ring][w].valid ||
          (exp_srf[ring][w].valid && (trace_srf[w].idx !== exp_srf[ring][w].idx ||
                                      trace_srf[w].data !== exp_srf[ring][w].data))) begin
        fail($sformatf(
             "srf port %0d: got %b r%0d=%h, expected %b r%0d=%h",
             w,
             trace_srf[w].valid,
             trace_srf[w].idx,
             trace_srf[w].data,
             exp_srf[ring][w].valid,
             exp_srf[ring][w].idx,
             exp_srf[ring][w].data
             ));
      end
      exp_srf[ring][w].valid = 1'b0;
    end

    for (int w = 0; w < 2; w++) begin
      checks++;
      if (trace_pred[w].valid !== exp_pred[ring][w].valid ||
          (exp_pred[ring][w].valid && (trace_pred[w].idx !== exp_pred[ring][w].idx ||
                                       trace_pred[w].value !== exp_pred[ring][w].value))) begin
        fail($sformatf(
             "pred port %0d: got %b p%0d=%b, expected %b p%0d=%b",
             w,
             trace_pred[w].valid,
             trace_pred[w].idx,
             trace_pred[w].value,
             exp_pred[ring][w].valid,
             exp_pred[ring][w].idx,
             exp_pred[ring][w].value
             ));
      end
      exp_pred[ring][w].valid = 1'b0;
    end

    checks++;
    if (trace_dmem.valid !== exp_st[ring] ||
        (exp_st[ring] && (trace_dmem.addr !== exp_st_addr[ring] ||
                          trace_dmem.size !== exp_st_size[ring] ||
                          trace_dmem.data !== exp_st_data[ring]))) begin
      fail($sformatf(
           "store: got %b %h/%0d/%h, expected %b %h/%0d/%h",
           trace_dmem.valid,
           trace_dmem.addr,
           trace_dmem.size,
           trace_dmem.data,
           exp_st[ring],
           exp_st_addr[ring],
           exp_st_size[ring],
           exp_st_data[ring]
           ));
    end
    exp_st[ring] = 1'b0;

    checks++;
    if (bpush_valid !== exp_push[ring] || (exp_push[ring] && bpush_data !== exp_push_data[ring]))
    begin
      fail($sformatf(
           "bpush: got %b %h, expected %b %h",
           bpush_valid,
           bpush_data,
           exp_push[ring],
           exp_push_data[ring]
           ));
    end
    exp_push[ring] = 1'b0;

    checks++;
    if (trap.valid !== exp_trap[ring] ||
        (exp_trap[ring] && (trap.cause !== trap_cause_e'(exp_cause[ring]) ||
                            trap.tval !== exp_tval[ring]))) begin
      fail($sformatf(
           "trap: got %b %0d %h, expected %b %0d %h",
           trap.valid,
           trap.cause,
           trap.tval,
           exp_trap[ring],
           exp_cause[ring],
           exp_tval[ring]
           ));
    end
    exp_trap[ring] = 1'b0;

    for (int port = 0; port < 4 && reads_checked; port++) begin
      checks++;
      if (rd_data[port] !== exp_rd[port]) begin
        fail($sformatf(
             "read port %0d r%0d: got %h, expected %h",
             port,
             rd_idx[port],
             rd_data[port],
             exp_rd[port]
             ));
      end
    end

    checks++;
    if (reads_checked && (((pred ^ exp_pred_value) & exp_pred_mask) != 0 || pred[0] !== 1'b1)) begin
      fail($sformatf(
           "predicates: got %b, expected %b under mask %b", pred, exp_pred_value, exp_pred_mask));
    end

    // Read returns
    if (rvalid_dma || rvalid_axi) begin
      checks++;
      if (rvalid_dma && rvalid_axi) fail("two read returns in one cycle");
      else if (exp_rtime_q.size() == 0) fail("read return with none outstanding");
      else begin
        logic [DMEM_LINE_W-1:0] line = exp_rdata_q.pop_front();
        bit                     dma = exp_rdma_q.pop_front();
        int                     due = exp_rtime_q.pop_front();
        if (due != cycle || dma != rvalid_dma || rdata !== line) begin
          fail($sformatf(
               "read return: dma %b due %0d, data %h expected %h", rvalid_dma, due, rdata, line));
        end
      end
    end else if (exp_rtime_q.size() != 0 && exp_rtime_q[0] <= cycle) begin
      fail("read return missing");
      void'(exp_rtime_q.pop_front());
      void'(exp_rdata_q.pop_front());
      void'(exp_rdma_q.pop_front());
    end
  endtask

  // Expected values of the front-end reads and predicates in this cycle
  task automatic drive_reads();
    for (int port = 0; port < 4; port++) begin
      int r = pick_src(0, SREG_COUNT - 1);
      rd_idx[port] = 6'(r);
      exp_rd[port] = (r == 0) ? '0 : srf[r];
    end
    exp_pred_mask  = '0;
    exp_pred_value = '0;
    for (int p = 0; p < PRED_COUNT; p++) begin
      if (pred_ready[p] <= cycle) begin
        exp_pred_mask[p]  = 1'b1;
        exp_pred_value[p] = preds[p];
      end
    end
  endtask

  // ===========================================================================
  // Scenario counters
  // ===========================================================================

  // Internal nets are sampled to show that the run reached the store buffer
  // cases, and a run that misses them fails
  always @(negedge clk) begin
    if (rst_n) begin
      if (u_dut.u_dmem.i_ld_valid && u_dut.u_dmem.merge_mask != 0) cover_merge++;
      for (int h = 0; h < 2; h++) begin
        if (int'(u_dut.u_dmem.sb_count_r[h]) > cover_sb_max) begin
          cover_sb_max = int'(u_dut.u_dmem.sb_count_r[h]);
        end
      end
      for (int port = 0; port < 2; port++) begin
        if (dma_req[port].valid && !dma_grant[port] &&
            u_dut.u_dmem.sb_count_r[dma_req[port].line[10]] != 0) begin
          cover_ext_wait++;
        end
      end
      if (axi_req.valid && !axi_grant && u_dut.u_dmem.sb_count_r[axi_req.line[10]] != 0) begin
        cover_ext_wait++;
      end
      if (dma_grant != '0 && axi_grant) cover_two_grants++;
      if (dma_grant == 2'b11) cover_dma_pair++;
    end
  end

  // Reference of the port order of each half: core load, store buffer, DMA,
  // AXI. The DMA read and write take turns on one half, and an AXI read waits
  // while the DMA reads, because both return on one bus. An AXI request that
  // was refused in a free cycle of its half holds back the DMA ports it would
  // meet in the next free cycle of its half. The core load and the store
  // buffer level are taken from the unit's own nets.
  always @(negedge clk) begin
    logic [1:0] expect_dma;
    logic       expect_axi;
    logic       contest;
    logic [1:0] busy;
    logic [1:0] dma_valid;
    logic       hold;
    if (!rst_n) begin
      turn_write  = 1'b0;
      axi_refused = 1'b0;
      axi_lost    = 0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        busy[h] = (u_dut.u_dmem.i_ld_valid && u_dut.u_dmem.i_ld_addr[15] == 1'(h)) ||
            u_dut.u_dmem.sb_count_r[h] != 0;
      end
      hold = axi_refused && axi_req.valid && !busy[axi_req.line[10]];
      for (int port = 0; port < 2; port++) begin
        dma_valid[port] = dma_req[port].valid && !(hold && (dma_req[port].line[10] ==
            axi_req.line[10] || (port == DMA_READ && !axi_req.write)));
      end
      contest = dma_valid[DMA_READ] && dma_valid[DMA_WRITE] &&
          dma_req[DMA_READ].line[10] == dma_req[DMA_WRITE].line[10];
      expect_dma = '0;
      for (int port = 0; port < 2; port++) begin
        if (dma_valid[port] && !busy[dma_req[port].line[10]]) begin
          expect_dma[port] = !contest || (turn_write == (port == DMA_WRITE));
        end
      end
      expect_axi = axi_req.valid && !busy[axi_req.line[10]] &&
          !(dma_valid[DMA_READ] && dma_req[DMA_READ].line[10] == axi_req.line[10]) &&
          !(dma_valid[DMA_WRITE] && dma_req[DMA_WRITE].line[10] == axi_req.line[10]) &&
          !(expect_dma[DMA_READ] && !axi_req.write);
      if (hold && !busy[axi_req.line[10]]) cover_axi_hold++;
      if (axi_req.valid && !busy[axi_req.line[10]] && !axi_grant) axi_lost++;
      if (axi_req.valid && !busy[axi_req.line[10]] && !expect_axi) axi_refused = 1'b1;
      if (expect_axi) axi_refused = 1'b0;

      // The interface's bound: an AXI request loses at most one free cycle
      checks++;
      if (axi_lost > 1) begin
        arbitration_errors++;
        fail($sformatf("an AXI request lost %0d free cycles of its half", axi_lost));
      end
      if (axi_grant) axi_lost = 0;
      checks++;
      if (dma_grant !== expect_dma || axi_grant !== expect_axi) begin
        arbitration_errors++;
        fail($sformatf(
             "cycle %0d grants: DMA %b AXI %b, expected DMA %b AXI %b",
             cycle,
             dma_grant,
             axi_grant,
             expect_dma,
             expect_axi
             ));
      end
      if (contest && expect_dma != '0) begin
        cover_dma_turn++;
        turn_write = expect_dma[DMA_READ];
      end
    end
  end

  // ===========================================================================
  // Main sequence
  // ===========================================================================


  task automatic idle_packet();
    su_valid     = 1'b0;
    su_s0        = '0;
    su_s1        = '0;
    su_sls       = '0;
    ctl_wr_valid = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("packets=%d", num_packets)) num_packets = 20000;
    void'($urandom(seed));

    errors             = 0;
    checks             = 0;
    traps_seen         = 0;
    cover_merge        = 0;
    cover_sb_max       = 0;
    cover_ext_wait     = 0;
    cover_two_grants   = 0;
    cover_dma_pair     = 0;
    cover_dma_turn     = 0;
    cover_axi_hold     = 0;
    arbitration_errors = 0;
    turn_write         = 1'b0;
    cover_conflict     = 0;
    cycle              = 0;
    killed_until       = -1;
    for (int r = 0; r < SREG_COUNT; r++) begin
      srf[r]       = '0;
      reg_ready[r] = (r == 0) ? 0 : NEVER;
    end
    for (int p = 0; p < PRED_COUNT; p++) begin
      preds[p]      = (p == 0);
      pred_ready[p] = 0;
    end
    for (int a = 0; a < 2 ** DMEM_ADDR_W; a++) mem[a] = 8'($urandom);
    for (int w = 0; w < 2 ** (DMEM_ADDR_W - 2); w++) word_ready[w] = 0;
    for (int k = 0; k < RING; k++) begin
      for (int w = 0; w < TRACE_SRF_PORTS; w++) exp_srf[k][w] = '{1'b0, 6'd0, 32'd0};
      for (int w = 0; w < 2; w++) exp_pred[k][w] = '{1'b0, 3'd0, 1'b0};
      exp_st[k]   = 1'b0;
      exp_push[k] = 1'b0;
      exp_trap[k] = 1'b0;
      kill_at[k]  = 1'b0;
      v2s_plan[k] = '{'{1'b0, 6'd0, 32'd0}, '{1'b0, 6'd0, 32'd0}};
    end

    rst_n = 1'b0;
    idle_packet();
    ctl_wr_idx  = '0;
    ctl_wr_data = '0;
    kill        = 1'b0;
    dma_req     = '{default: '0};
    axi_req     = '0;
    for (int k = 0; k < 2; k++) begin
      v2s_valid[k] = 1'b0;
      v2s_idx[k]   = '0;
      v2s_data[k]  = '0;
    end
    for (int port = 0; port < 4; port++) rd_idx[port] = '0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    phase         = PHASE_PRELOAD;
    issued        = 0;
    preload_line  = 0;
    readback_line = 0;
    dma_wait      = '{default: 1'b0};
    axi_wait      = 1'b0;
    last_issue    = 0;

    while (1) begin
      int ring;
      ring          = int'(cycle % RING);

      // Kill and vector-to-scalar writes planned for this cycle
      kill          = kill_at[ring];
      kill_at[ring] = 1'b0;
      for (int k = 0; k < 2; k++) begin
        v2s_valid[k]      = v2s_plan[ring][k].valid;
        v2s_idx[k]        = v2s_plan[ring][k].idx;
        v2s_data[k]       = v2s_plan[ring][k].data;
        v2s_plan[ring][k] = '{1'b0, 6'd0, 32'd0};
      end

      // Reads of a packet that an older trap kills are not checked
      reads_checked = cycle > killed_until;
      drive_reads();

      case (phase)
        // Registers are set through the control write port and the whole
        // memory is written through the AXI port
        PHASE_PRELOAD: begin
          if (cycle < SREG_COUNT) issue_packet(1'b0);
          else idle_packet();
          if (!axi_wait && preload_line < ALL_LINES) begin
            axi_req.valid = 1'b1;
            axi_req.write = 1'b1;
            axi_req.line  = DMEM_LINE_IDX_W'(preload_line);
            axi_req.wbe   = '1;
            for (int k = 0; k < DMEM_LINE_B; k++) begin
              axi_req.wdata[8*k+:8] = mem[preload_line*DMEM_LINE_B+k];
            end
            preload_line++;
            axi_wait = 1'b1;
          end else if (!axi_wait) begin
            axi_req.valid = 1'b0;
          end
        end

        // Random packets, with random external traffic to the lines that
        // the core does not touch
        PHASE_RUN: begin
          issue_packet(1'b1);
          issued++;
          last_issue = cycle;
          if (!axi_wait) begin
            axi_req  = chance(20) ? ext_request(2) : '0;
            axi_wait = axi_req.valid;
          end
          for (int port = 0; port < 2; port++) begin
            if (!dma_wait[port]) begin
              dma_req[port]  = chance(25) ? ext_request(port) : '0;
              dma_wait[port] = dma_req[port].valid;
            end
          end
        end

        // Every line is read back through the DMA port once the last store
        // has committed
        default: begin
          idle_packet();
          if (!axi_wait) axi_req = '0;
          if (!dma_wait[DMA_WRITE]) dma_req[DMA_WRITE] = '0;
          if (!dma_wait[DMA_READ] && readback_line < ALL_LINES &&
              cycle > last_issue + COMMIT_AGE) begin
            dma_req[DMA_READ]       = '0;
            dma_req[DMA_READ].valid = 1'b1;
            dma_req[DMA_READ].line  = DMEM_LINE_IDX_W'(readback_line);
            readback_line++;
            dma_wait[DMA_READ] = 1'b1;
          end else if (!dma_wait[DMA_READ]) begin
            dma_req[DMA_READ] = '0;
          end
        end
      endcase

      @(negedge clk);
      check_cycle();
      for (int port = 0; port < 2; port++) begin
        if (dma_grant[port]) begin
          ext_grant(dma_req[port], 1'b1);
          dma_wait[port] = 1'b0;
        end
      end
      if (axi_grant) begin
        ext_grant(axi_req, 1'b0);
        axi_wait = 1'b0;
      end

      @(posedge clk);
      #1 cycle++;

      if (phase == PHASE_PRELOAD && cycle >= SREG_COUNT && preload_line == ALL_LINES && !axi_wait)
      begin
        phase = PHASE_RUN;
      end else if (phase == PHASE_RUN && issued == num_packets) begin
        phase = PHASE_READBACK;
      end else if (phase == PHASE_READBACK && readback_line == ALL_LINES && !dma_wait[DMA_READ] &&
                   !dma_wait[DMA_WRITE] && !axi_wait && exp_rtime_q.size() == 0) begin
        break;
      end
      if (cycle > WATCHDOG_CYCLES) begin
        fail("watchdog: the run did not finish");
        break;
      end
    end

    $display("tb_scalar: seed %0d, %0d packets, %0d traps, %0d checks, %0d errors", seed,
             num_packets, traps_seen, checks, errors);
    $display("  merged loads %0d, store buffer peak %0d, external waits %0d, double grants %0d,",
             cover_merge, cover_sb_max, cover_ext_wait, cover_two_grants);
    $display("  both DMA ports granted %0d, DMA turns on one half %0d, arbitration errors %0d",
             cover_dma_pair, cover_dma_turn, arbitration_errors);
    $display("  same-cycle write conflicts %0d, AXI requests served after a refusal %0d",
             cover_conflict, cover_axi_hold);
    foreach (stats_ops[name]) $display("  %s %0d", name, stats_ops[name]);
    if (errors == 0 && traps_seen > 0 && checks > 0 && cover_merge > 0 && cover_sb_max > 1 &&
        cover_ext_wait > 0 && cover_two_grants > 0 && cover_dma_pair > 0 && cover_dma_turn > 0 &&
        cover_axi_hold > 0) begin
      $display("TEST PASSED: tb_scalar, %0d checks", checks);
    end else begin
      $fatal(1, "TEST FAILED: tb_scalar, %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
