// -----------------------------------------------------------------------------
// tb_decode.sv
// Packet decode checks against a file of packets
// -----------------------------------------------------------------------------

module tb_decode;
  import mvd_pkg::*;

  logic [PACKET_W-1:0] packet;
  logic                illegal;
  logic                vector;
  logic                vq_pop;
  logic [         1:0] vmem_access;
  logic [VA_IDX_W-1:0] vmem_va     [2];
  logic                mmrf_double;
  logic                acc_double;

  mvd_decode u_decode (
      .i_packet     (packet),
      .o_illegal    (illegal),
      .o_vector     (vector),
      .o_vq_pop     (vq_pop),
      .o_vmem_access(vmem_access),
      .o_vmem_va    (vmem_va),
      .o_mmrf_double(mmrf_double),
      .o_acc_double (acc_double)
  );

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
        in_fd, "%h", packet
    ) == 1) begin
      #1;
      $fdisplay(out_fd, "%0d %0d %0d %0d %0d %0d %0d", illegal, vector, vq_pop,
                vmem_access[0] && vmem_access[1], vmem_va[0] * 8 + vmem_va[1], mmrf_double,
                acc_double);
    end
    $fclose(in_fd);
    $fclose(out_fd);
    $finish;
  end

endmodule
