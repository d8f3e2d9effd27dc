// -----------------------------------------------------------------------------
// mvd_couple_formal_pkg.sv
// Program of the issue-order proof
// -----------------------------------------------------------------------------

package mvd_couple_formal_pkg;
  import mvd_pkg::*;

  // ===========================================================================
  // Layout
  // ===========================================================================

  // The handler at IVEC = 0 is a single rti, and the program starts at
  // START_PC, so that an interrupt and the kernel's resume fit in the depth
  localparam int HANDLER_PC = 0;
  localparam int RTI_PC = 0;
  localparam int START_PC = 8;
  localparam int MAIN_LAST = 23;
  localparam int SPIN_PC = 24;
  localparam int KERNEL_BASE = 64;
  localparam int KERNEL_LAST = 127;
  localparam int KERNEL_BLOCK_PC = 256;
  localparam int ROWS = 64;
  localparam int CHOICE_W = 3;

  localparam int REG_ONE = 1;

  // ===========================================================================
  // Packets
  // ===========================================================================

  function automatic logic [PACKET_W-1:0] with_ctl(slot_word_t word);
    logic [PACKET_W-1:0] packet;
    packet                          = '0;
    packet[SLOT_CTL*SLOT_W+:SLOT_W] = word;
    return packet;
  endfunction

  function automatic slot_word_t ctl_word(ctl_op_e op, logic [21:0] fields);
    return {op, 4'd0, fields};
  endfunction

  // valu.vv v1 = v2 + v3 at word grain, a vector packet in either stream
  function automatic logic [PACKET_W-1:0] vector_packet();
    logic [PACKET_W-1:0] packet;
    packet                         = '0;
    packet[SLOT_V0*SLOT_W+:SLOT_W] = {V_ALU_VV, 3'd0, 5'd1, 5'd2, 6'd3, 2'd2, 5'd0};
    return packet;
  endfunction

  // Kernel start packet 320 + 8 x place and count 1 to 8, inside the kernel
  // rows of IMEM block 1, which fetch never reads
  function automatic kdesc_t kernel_of(logic [5:0] choice);
    kdesc_t kernel;
    kernel.start = PC_W'(KERNEL_BLOCK_PC + KERNEL_BASE) + PC_W'({choice[5:3], 3'd0});
    kernel.count = 7'(choice[2:0]) + 7'd1;
    return kernel;
  endfunction

  // Rows are the same in every block. The first main row enables interrupts,
  // and the other main rows choose among NOP, start_l, wait, vrel, ibpf and a
  // vector packet.
  function automatic logic [PACKET_W-1:0] program_packet(
      int unsigned row, logic [CHOICE_W-1:0] choice, kdesc_t kernel);
    if (row == RTI_PC) return with_ctl(ctl_word(CTL_RTI, '0));
    if (row == START_PC) return with_ctl(ctl_word(CTL_CSRW, {6'(REG_ONE), 4'd0, CSR_STATUS}));
    if (row > START_PC && row <= MAIN_LAST) begin
      case (choice)
        3'd1:    return with_ctl(ctl_word(CTL_START_L, {4'd0, kernel}));
        3'd2:    return with_ctl(ctl_word(CTL_WAIT, '0));
        3'd3:    return with_ctl(ctl_word(CTL_VREL, '0));
        3'd4:    return with_ctl(ctl_word(CTL_IBPF, {4'd0, kernel}));
        3'd5:    return vector_packet();
        default: return '0;
      endcase
    end
    if (row == SPIN_PC) return with_ctl(ctl_word(CTL_BR, 22'(SPIN_PC)));
    if (row >= KERNEL_BASE && row <= KERNEL_LAST) return vector_packet();
    return '0;
  endfunction

endpackage
