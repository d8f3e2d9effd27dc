// -----------------------------------------------------------------------------
// mvd_vrf.sv
// Vector register file slice of one lane
// -----------------------------------------------------------------------------

module mvd_vrf
  import mvd_pkg::*;
  import mvd_lane_pkg::*;
#(
    parameter int WR_PORTS = VRF_WR_PORTS,
    parameter int RD_PORTS = VRF_RD_PORTS
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [    LANE_B-1:0] i_wr_mask[WR_PORTS],
    input  logic [VREG_IDX_W-1:0] i_wr_idx [WR_PORTS],
    input  logic [    WORD_W-1:0] i_wr_data[WR_PORTS],
    input  logic [VREG_IDX_W-1:0] i_rd_idx [RD_PORTS],
    output logic [    WORD_W-1:0] o_rd_data[RD_PORTS]
);

  logic [WORD_W-1:0] regs_r  [VREG_COUNT];
  logic [WORD_W-1:0] regs_nxt[VREG_COUNT];

  // ---------------------------------------------------------------------------
  // Write
  // ---------------------------------------------------------------------------

  // Ports are applied in order, so the highest port wins a byte that two ports
  // write in one cycle. Only a program that breaks the in-flight rule does so.
  always_comb begin
    regs_nxt = regs_r;
    for (int port = 0; port < WR_PORTS; port++) begin
      for (int byte_idx = 0; byte_idx < LANE_B; byte_idx++) begin
        if (i_wr_mask[port][byte_idx]) begin
          regs_nxt[i_wr_idx[port]][8*byte_idx+:8] = i_wr_data[port][8*byte_idx+:8];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    regs_r <= regs_nxt;
  end

  // ---------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int port = 0; port < RD_PORTS; port++) begin
      o_rd_data[port] = regs_r[i_rd_idx[port]];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  for (genvar first = 0; first < WR_PORTS; first++) begin : g_first
    for (genvar second = first + 1; second < WR_PORTS; second++) begin : g_second
      a_no_double_write :
      assert property (!((i_wr_mask[first] & i_wr_mask[second]) != '0
                         && i_wr_idx[first] == i_wr_idx[second]));
    end
  end

endmodule
