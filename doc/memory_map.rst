=========================
Meilen-VDSP Memory Map
=========================

1 Memories
==========

The core holds four memories, listed in the following table.

==========  ========  ==================================================  =================
Memory      Size      Organization                                        Reached by
==========  ========  ==================================================  =================
IMEM        64 KiB    2,048 packets of 256 bits, eight blocks of 256      fetch, prefetch,
                      packets, block = packet address [10:8]              AXI subordinate
DMEM        64 KiB    two halves of 1,024 lines of 32 bytes, half =       SLS slot, DMA,
                      address bit 15                                      AXI subordinate
VMEM        256 KiB   two halves of 16 banks x 4 byte columns x 2,048     VL0, VL1, DMA,
                      lines, half = address bit 17                        AXI subordinate
Templates   3 KiB     64 templates of 384 bits                            ``vtm.wr``, AXI
                                                                          subordinate
==========  ========  ==================================================  =================

All memories are little-endian. In the VMEM, byte address A has line
A[16:6], bank A[5:2] and byte column A[1:0] of its half. A 64-byte access at A
reads or writes byte column c of line L = A[16:6] when c >= A[5:0] and line L + 1
otherwise, where c counts the 64 byte columns of the line and L + 1 wraps to line
0 inside the half.

Every VMEM byte has a parity bit, which makes the 9-bit byte plus parity have
even parity. Parity is generated when a byte is written into the RAM and checked
when it is read from the RAM. A load that takes a byte from a delayed-store
buffer does not check it. The parity injection of the APB registers inverts the
parity of the chosen byte columns on every write into the RAM.

2 SLS Map
=========

The scalar load-store slot reaches only the DMEM, at byte addresses 0x0000 to
0xFFFF. Any other address raises trap 11 (DMEM_RANGE).

3 AXI Subordinate Map
=====================

The 64-bit AXI4 subordinate decodes the byte addresses of the following table.
Any other address is answered with DECERR, and so is a burst that leaves its
region.

==========================  ===========  ============================================
Address                     Region       Notes
==========================  ===========  ============================================
0x0000_0000 to 0x0000_FFFF  IMEM         packet p at 0x20 x p
0x0001_0000 to 0x0001_FFFF  DMEM
0x0004_0000 to 0x0007_FFFF  VMEM         half 0 at 0x4_0000, half 1 at 0x6_0000
0x0008_0000 to 0x0008_0FFF  Templates    template n at 0x8_0000 + 0x40 x n; bytes
                                         48 to 63 of each read as 0 and ignore writes
==========================  ===========  ============================================

A read of a VMEM byte with bad parity is answered with SLVERR and the data read.

4 Control and Status Registers
==============================

The CTL slot reaches the CSRs by a 12-bit number with ``csrr`` and ``csrw``. A
read has latency 1 and a write commits at *t* + 4. Writes to read-only fields are
ignored. The CSRs are listed in the following table.

=======  ============  ====  ==========================================================
Number   Name          Acc   Fields
=======  ============  ====  ==========================================================
0x000    STATUS        RW    [0] IE, [1] MODE (1 = loose, RO), [2] HANDLER (RO),
                             [3] SEQ_BUSY (RO), [4] SUSPENDED (RO)
0x001    EPC           RW    [10:0] resume PC of the SU
0x002    ESTATUS       RW    STATUS at trap or interrupt entry, as the packets issued
                             before the entry leave it
0x003    ESEQ          RW    [10:0] resume packet, [11] suspended kernel valid,
                             [29:12] kernel descriptor
0x004    CAUSE         RO    [4:0] trap cause, [31] interrupt, [4:0] line for an
                             interrupt
0x005    TVAL          RO    faulting address
0x006    IVEC          RW    [10:0] interrupt handler base packet
0x007    TVEC          RW    [10:0] trap handler packet
0x008    BEXP          RW    block exponent
0x009    SC0           RW    [1:0] scale of the first radix-2 layer
0x00A    SC1           RW    [1:0] scale of the second radix-2 layer
0x00B    MCFG          RO    [1:0] MMRF order
0x00C    BCQ_COUNT     RO    [4:0] words in the broadcast queue
0x00D    BCQ_DATA      RW    read pops the head, write pushes
0x00E    CYCLE_LO      RO    cycle counter [31:0]
0x00F    CYCLE_HI      RO    cycle counter [63:32]
0x010    LP0_START     RW    [10:0]
0x011    LP0_END       RW    [10:0]
0x012    LP0_COUNT     RW    [15:0] count, [16] active
0x013    LP1_START     RW    [10:0]
0x014    LP1_END       RW    [10:0]
0x015    LP1_COUNT     RW    [15:0] count, [16] active
0x040    VA_ADDR0..7   RW    [17:0] address, numbers 0x040 to 0x047
0x048    VA_STEP0..7   RW    [17:0] signed step
0x050    VA_BASE0..7   RW    [17:0] circular base
0x058    VA_LEN0..7    RW    [17:0] circular length
0x060    VA_MODE0..7   RW    [1:0] mode
0x100    DMA window    RW    APB register 0x400 + 4 x (n - 0x100)
0x200    IRQ window    RW    APB register 0x800 + 4 x (n - 0x200)
0x300    CNT window    RW    APB register 0x900 + 4 x (n - 0x300), debug counters
=======  ============  ====  ==========================================================

Any other number reads as 0 and ignores writes. A CSR in the DMA, IRQ or CNT
window exists only once its unit is built.

5 VAGU Registers
================

Each VAGU register va0 to va7 has an 18-bit address and a mode, which selects the
post-modify of a ``pm`` access as listed in the following table. Bit 17 of the
address never changes, and bits [16:0] wrap inside the half.

======  ===========  ====================================================================
Mode    Name         Post-modify of ADDR
======  ===========  ====================================================================
0       linear       ADDR + access size (64, 32, 16 or 4 bytes)
1       stride       ADDR + STEP
2       circular     ADDR + STEP, then minus LEN if at or above BASE + LEN (STEP >= 0),
                     or plus LEN if below BASE (STEP < 0); \|STEP\| must not exceed LEN
3       bit-reverse  ADDR[16:0] plus STEP[16:0] with the carry running from bit 16
                     towards bit 0
======  ===========  ====================================================================

6 APB Registers
===============

The APB4 port decodes 12-bit byte addresses, 32-bit aligned. The control group
is listed in the following table, and the other windows are given in the
interface document. The trace registers TRC_CTRL, TRC_SYNC, TRC_ATID and
TRC_STATUS are at 0xA00, 0xA04, 0xA08 and 0xA0C (Meilen-VDSP Instruction Trace
datasheet, section 9), and no CSR number reaches them.

=======  =============  ====  ==========================================================
Offset   Name           Acc   Fields
=======  =============  ====  ==========================================================
0x000    ID             RO    0x4D56_4401
0x004    CTRL           RW    [0] RUN (write 1 starts, reads as STATUS.RUNNING), [1] HALT
                              (write 1 requests a halt), [2] STEP, [3] TRAP_HALT (reset 1)
0x008    STATUS         RO    [0] HALTED, [1] RUNNING, [2] TRAPPED, [3] MODE,
                              [4] SEQ_BUSY
0x00C    TRAP_CAUSE     RO    [4:0] cause of the last trap
0x010    TRAP_PC        RO    [10:0] PC of the last faulting packet
0x014    START_PC       RW    [10:0] PC used by RUN (reset 0)
0x018    CYCLE_LO       RO    cycle counter [31:0]
0x01C    CYCLE_HI       RO    cycle counter [63:32]
0x020    TRAP_TVAL      RO    faulting address of the last trap
0x024    PARITY_INJECT  RW    [63:0 over two words] byte lanes whose VMEM writes get
                              inverted parity; this word is lanes 0 to 31
0x028    PARITY_INJ_HI  RW    lanes 32 to 63
=======  =============  ====  ==========================================================

Writing RUN while the core runs has no effect. Writing RUN after a halt resumes
at START_PC, which a halt loads with the next unissued SU PC.
