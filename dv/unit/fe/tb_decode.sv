// -----------------------------------------------------------------------------
// tb_decode.sv
// Packet decode checks against a file of packets
// -----------------------------------------------------------------------------

module tb_decode;
  import mvd_pkg::*;

  localparam int SIZES = 2;
  localparam int LANE_COUNTS[SIZES] = '{16, 4};

  logic [PACKET_W-1:0] packet;
  logic [         1:0] order;
  logic                illegal    [SIZES];
  logic                vector     [SIZES];
  logic                vq_pop     [SIZES];
  logic [         1:0] vmem_access[SIZES];
  logic [VA_IDX_W-1:0] vmem_va    [SIZES] [2];
  logic                mmrf_double[SIZES];
  logic                acc_double [SIZES];

  for (genvar size = 0; size < SIZES; size++) begin : g_size
    mvd_decode #(
        .LANES(LANE_COUNTS[size])
    ) u_decode (
        .i_packet     (packet),
        .i_mcfg       (mcfg_e'(order)),
        .o_illegal    (illegal[size]),
        .o_vector     (vector[size]),
        .o_vq_pop     (vq_pop[size]),
        .o_vmem_access(vmem_access[size]),
        .o_vmem_va    (vmem_va[size]),
        .o_mmrf_double(mmrf_double[size]),
        .o_acc_double (acc_double[size])
    );
  end

  initial begin
    string in_file;
    string out_file;
    int    in_fd;
    int    out_fd;
    if (!$value$plusargs("in=%s", in_file)) $fatal(1, "missing +in");
    if (!$value$plusargs("out=%s", out_file)) $fatal(1, "missing +out");
    in_fd  = $fopen(in_file, "r");
    out_fd = $fopen(out_file, "w");
    if (in_fd == 0 || out_fd == 0) $fatal(1, "cannot open files");
    while ($fscanf(
        in_fd, "%h %d", packet, order
    ) == 2) begin
      #1;
      for (int size = 0; size < SIZES; size++) begin
        $fwrite(out_fd, "%0d %0d %0d %0d %0d %0d %0d", illegal[size], vector[size],
                vq_pop[size], vmem_access[size][0] && vmem_access[size][1],
                vmem_va[size][0] * 8 + vmem_va[size][1], mmrf_double[size], acc_double[size]);
        if (size == SIZES - 1) $fwrite(out_fd, "\n");
        else $fwrite(out_fd, " | ");
      end
    end
    $fclose(in_fd);
    $fclose(out_fd);
    $finish;
  end

endmodule
