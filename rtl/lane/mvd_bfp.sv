// -----------------------------------------------------------------------------
// mvd_bfp.sv
// Block floating point scale and exponent registers
// -----------------------------------------------------------------------------

module mvd_bfp
  import mvd_pkg::*;
  import mvd_lane_pkg::*;
#(
    parameter int LANES = 16
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  vctl_t                     i_ctl_a4      [    2],
    input  logic                      i_kill,
    input  logic       [STICKY_W-1:0] i_sticky      [LANES],
    input  logic       [STICKY_W-1:0] i_mag         [    2][LANES],
    input  csr_addr_t                 i_csr_rd_addr,
    output logic       [  WORD_W-1:0] o_csr_rd_data,
    input  csr_wr_t                   i_csr_wr,
    output logic       [ SCALE_W-1:0] o_sc0,
    output logic       [ SCALE_W-1:0] o_sc1,
    output logic                      o_sticky_clr,
    output trace_csr_t                o_trace_csr,
    output trace_csr_t                o_trace_csr_v1,
    output trace_csr_t                o_trace_bexp
);

  logic [STICKY_W-1:0] magnitude_or;
  logic [ SCALE_W-1:0] scale;
  logic [         1:0] red0;
  logic [         1:0] red1;
  logic [         1:0] clear;
  logic [ SCALE_W-1:0] sc0_r;
  logic [ SCALE_W-1:0] sc0_nxt;
  logic [ SCALE_W-1:0] sc1_r;
  logic [ SCALE_W-1:0] sc1_nxt;
  logic [  WORD_W-1:0] bexp_r;
  logic [  WORD_W-1:0] bexp_nxt;
  logic [  WORD_W-1:0] bexp_sum;
  logic                commit;
  logic                reduce;

  // ---------------------------------------------------------------------------
  // Reduce
  // ---------------------------------------------------------------------------

  // Butterflies that commit with the vbfp are part of m. The age 4 control
  // and the magnitudes come without the kill, which is applied to each write
  // and trace below, so that the kill input reaches the traces through their
  // last gate only.
  always_comb begin
    logic [STICKY_W-1:0] slot_or[2];
    magnitude_or = '0;
    slot_or      = '{default: '0};
    for (int lane = 0; lane < LANES; lane++) begin
      magnitude_or = magnitude_or | i_sticky[lane];
      slot_or[0]   = slot_or[0] | i_mag[0][lane];
      slot_or[1]   = slot_or[1] | i_mag[1][lane];
    end
    for (int slot = 0; slot < 2; slot++) begin
      if (i_ctl_a4[slot].valid) magnitude_or = magnitude_or | slot_or[slot];
    end
  end

  // A 15-bit m has a bit length of at most 15, so the scale never reaches 3
  always_comb begin
    if (magnitude_or[14]) scale = 2'd2;
    else if (magnitude_or[13]) scale = 2'd1;
    else scale = 2'd0;
  end

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      logic bfp;
      bfp         = i_ctl_a4[slot].valid && i_ctl_a4[slot].cls == VCLS_BFP;
      red0[slot]  = bfp && i_ctl_a4[slot].fn == 5'(VBFP_RED0);
      red1[slot]  = bfp && i_ctl_a4[slot].fn == 5'(VBFP_RED1);
      clear[slot] = bfp && i_ctl_a4[slot].fn == 5'(VBFP_CLR);
    end
  end

  assign commit       = !i_kill;
  assign reduce       = commit && |{red0, red1};
  assign o_sticky_clr = commit && |{red0, red1, clear};

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  // A csrw that commits with a vbfp of its own packet loses to the vbfp
  always_comb begin
    sc0_nxt  = sc0_r;
    sc1_nxt  = sc1_r;
    bexp_nxt = bexp_r;
    if (i_csr_wr.valid) begin
      case (i_csr_wr.addr)
        CSR_SC0:  sc0_nxt = i_csr_wr.data[SCALE_W-1:0];
        CSR_SC1:  sc1_nxt = i_csr_wr.data[SCALE_W-1:0];
        CSR_BEXP: bexp_nxt = i_csr_wr.data;
        default:  ;
      endcase
    end
    if (commit && |red0) sc0_nxt = scale;
    if (commit && |red1) sc1_nxt = scale;
    if (reduce) bexp_nxt = bexp_sum;
  end

  assign bexp_sum = bexp_r + WORD_W'(red0[0] || red1[0] ? scale : '0)
                    + WORD_W'(red0[1] || red1[1] ? scale : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sc0_r  <= '0;
      sc1_r  <= '0;
      bexp_r <= '0;
    end else begin
      sc0_r  <= sc0_nxt;
      sc1_r  <= sc1_nxt;
      bexp_r <= bexp_nxt;
    end
  end

  assign o_sc0 = sc0_r;
  assign o_sc1 = sc1_r;

  // ---------------------------------------------------------------------------
  // CSR read and trace
  // ---------------------------------------------------------------------------

  always_comb begin
    case (i_csr_rd_addr)
      CSR_BEXP: o_csr_rd_data = bexp_r;
      CSR_SC0:  o_csr_rd_data = WORD_W'(sc0_r);
      CSR_SC1:  o_csr_rd_data = WORD_W'(sc1_r);
      default:  o_csr_rd_data = '0;
    endcase
  end

  // One trace port carries the scale register write, V0 first, a second the
  // write of V1 when both slots reduce, and a third the BEXP update
  always_comb begin
    o_trace_bexp = '0;
    if (reduce) begin
      o_trace_bexp.valid = 1'b1;
      o_trace_bexp.addr  = CSR_BEXP;
      o_trace_bexp.data  = bexp_sum;
    end
  end

  always_comb begin
    o_trace_csr = '0;
    if (red0[0] || red1[0]) begin
      o_trace_csr.valid = 1'b1;
      o_trace_csr.addr  = red0[0] ? CSR_SC0 : CSR_SC1;
      o_trace_csr.data  = WORD_W'(scale);
    end else if (red0[1] || red1[1]) begin
      o_trace_csr.valid = 1'b1;
      o_trace_csr.addr  = red0[1] ? CSR_SC0 : CSR_SC1;
      o_trace_csr.data  = WORD_W'(scale);
    end
    if (!commit) o_trace_csr = '0;
  end

  always_comb begin
    o_trace_csr_v1 = '0;
    if (commit && (red0[0] || red1[0]) && (red0[1] || red1[1])) begin
      o_trace_csr_v1.valid = 1'b1;
      o_trace_csr_v1.addr  = red0[1] ? CSR_SC0 : CSR_SC1;
      o_trace_csr_v1.data  = WORD_W'(scale);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_no_csr_write_with_reduce :
  assert property (reduce |-> !(i_csr_wr.valid
                                       && i_csr_wr.addr inside {CSR_SC0, CSR_SC1, CSR_BEXP}));

endmodule
