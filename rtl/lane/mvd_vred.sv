// -----------------------------------------------------------------------------
// mvd_vred.sv
// Cross-lane reduction and lane move to the SRF
// -----------------------------------------------------------------------------

module mvd_vred
  import mvd_pkg::*;
  import mvd_lane_pkg::*;
#(
    parameter int LANES = 16
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  vctl_t                  i_ctl_a2,
    input  vctl_t                  i_ctl_a3,
    input  vctl_t                  i_ctl_a4,
    input  logic  [    WORD_W-1:0] i_words [LANES],
    output logic                   o_valid,
    output logic  [SREG_IDX_W-1:0] o_idx,
    output logic  [    WORD_W-1:0] o_data
);

  localparam int LEVELS = $clog2(LANES);
  localparam int LEVELS_A = (LEVELS + 1) / 2;
  localparam int LEVELS_B = LEVELS - LEVELS_A;
  localparam int NODES_A = LANES >> LEVELS_A;
  localparam int LANE_W = (LANES > 1) ? $clog2(LANES) : 1;

  logic [WORD_W-1:0] tree_a   [LEVELS_A+1] [  LANES];
  logic [WORD_W-1:0] nodes_a_r[   NODES_A];
  logic [WORD_W-1:0] tree_b   [LEVELS_B+1] [NODES_A];
  logic [WORD_W-1:0] data_r;
  logic [       1:0] op_a2;
  logic [       1:0] op_a3;
  logic              en_a2;
  logic              en_a3;

  function automatic logic [WORD_W-1:0] combine(logic [1:0] op, logic [WORD_W-1:0] left,
                                                logic [WORD_W-1:0] right);
    case (vred_fn_e'({
      3'b000, op
    }))
      VRED_ADD: combine = left + right;
      VRED_MAX: combine = ($signed(left) > $signed(right)) ? left : right;
      VRED_MIN: combine = ($signed(left) < $signed(right)) ? left : right;
      default:  combine = left | right;
    endcase
  endfunction

  // vmov.s runs as an OR over the words with every other lane cleared
  assign op_a2 = (i_ctl_a2.cls == VCLS_MOVS) ? 2'(VRED_OR) : i_ctl_a2.fn[1:0];
  assign op_a3 = (i_ctl_a3.cls == VCLS_MOVS) ? 2'(VRED_OR) : i_ctl_a3.fn[1:0];
  assign en_a2 = i_ctl_a2.valid && (i_ctl_a2.cls inside {VCLS_MOVS, VCLS_RED});
  assign en_a3 = i_ctl_a3.valid && (i_ctl_a3.cls inside {VCLS_MOVS, VCLS_RED});

  // ---------------------------------------------------------------------------
  // First levels (age 2)
  // ---------------------------------------------------------------------------

  always_comb begin
    tree_a = '{default: '0};
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_ctl_a2.cls != VCLS_MOVS || i_ctl_a2.fn[LANE_W-1:0] == LANE_W'(lane)) begin
        tree_a[0][lane] = i_words[lane];
      end
    end
    for (int level = 0; level < LEVELS_A; level++) begin
      for (int node = 0; node < (LANES >> (level + 1)); node++) begin
        tree_a[level+1][node] = combine(op_a2, tree_a[level][2*node], tree_a[level][2*node+1]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (en_a2) begin
      for (int node = 0; node < NODES_A; node++) nodes_a_r[node] <= tree_a[LEVELS_A][node];
    end
  end

  // ---------------------------------------------------------------------------
  // Last levels (age 3)
  // ---------------------------------------------------------------------------

  always_comb begin
    tree_b    = '{default: '0};
    tree_b[0] = nodes_a_r;
    for (int level = 0; level < LEVELS_B; level++) begin
      for (int node = 0; node < (NODES_A >> (level + 1)); node++) begin
        tree_b[level+1][node] = combine(op_a3, tree_b[level][2*node], tree_b[level][2*node+1]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (en_a3) data_r <= tree_b[LEVELS_B][0];
  end

  // ---------------------------------------------------------------------------
  // SRF write (age 4)
  // ---------------------------------------------------------------------------

  assign o_valid = i_ctl_a4.valid && (i_ctl_a4.cls inside {VCLS_MOVS, VCLS_RED});
  assign o_idx   = i_ctl_a4.rd;
  assign o_data  = data_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_valid_known :
  assert property (!$isunknown(o_valid));

  a_data_known_on_write :
  assert property (o_valid |-> !$isunknown(o_data));

endmodule
