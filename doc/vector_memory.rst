=================================
Meilen-VDSP Vector Memory
=================================

1 Design
========

The vector memory unit (``mvd_vmem``) holds the VAGU (``mvd_vagu``), two
halves (``mvd_vmem_half``) and the load and store pipelines of the VL0 and VL1
slots. A line is ``LANES`` x 4 bytes wide, so it holds one vector register.
Each byte of a line is stored with its parity bit in a byte column of 9 bits.
A half serves exactly one access per cycle, and the core, the delayed-store
buffer, the DMA port and the AXI port share it in that order of priority.

Each half holds two banks. Bank 0 holds the even lines and bank 1 the odd
lines, so line L is word L div 2 of bank L mod 2. A bank word holds the data
bytes of every column followed by their parity bits, and a write changes only
the bits of the enabled columns. An access reaches lines L and L + 1 (section
4), which lie in different banks, so each bank sees one address per access.
Every bank is a single-port RAM with a bit write mask (``mvd_ram_sp_mask``),
tiled from the register file macros, of which each access uses either the read
or the write port. The tiling at the sizes that are built is listed in the
following table.

=========================  ==================  ===========================  ======
Configuration              Bank                Macros per bank              Total
=========================  ==================  ===========================  ======
16 lanes, 2,048 lines      1,024 x 576 bits    72 ``fakeregfile_128x64``,   288
                                               8 rows of 9
4 lanes, 512 lines         256 x 144 bits      6 ``fakeregfile_128x64``,    24
                                               2 rows of 3
4 lanes, 64 lines          32 x 144 bits       4 ``fakeregfile_32x46``      16
=========================  ==================  ===========================  ======

The unit has the parameters of the following table.

==========  ==========  =========================================================
Parameter   Product     Meaning
==========  ==========  =========================================================
LANES       16          lane count, giving a line of LANES x 4 bytes
LINES       2048        lines per half, a power of two of at least 2
SB_DEPTH    4           entries of each delayed-store buffer, a power of two
==========  ==========  =========================================================

2 Ports
=======

The ports of ``mvd_vmem`` are listed in the following table. Ports sized for
``LANES_MAX`` carry the used bytes in their low part and zero above.

=======================  ======  ===================  ===================================
Port                     Dir     Type or width        Timing and use
=======================  ======  ===================  ===================================
i_clk, i_rst_n           in      1                    clock, synchronous active-low reset
i_vec                    in      vec_issue_t          VL0 and VL1 words at age 1
i_st_data[2]             in      LANES x 32           store data in register order, age 2
i_st_mask[2]             in      LANES x 4            predicate byte mask, age 2
i_mmrf_st_data[2]        in      LANES x 32           vst.m data from the MMRF, age 2
o_ld_valid[2]            out     1                    vld result at age 6
o_ld_mmrf[2]             out     1                    vld.m result at age 6, to the MMRF
o_ld_vd[2]               out     5                    destination register (0 for vld.m)
o_ld_mask[2]             out     LANES x 4            size mask in register order
o_ld_data[2]             out     LANES x 32           register order, bytes outside the
                                                      size mask zero
i_kill                   in      1                    drops ages 0 to 4
o_trap                   out     trap_report_t        VMEM_PARITY at age 3
o_va_half                out     8                    bit 17 of each VA_ADDR for a packet
                                                      issuing now
i_csr_rd_addr            in      csr_addr_t           CSR number of a read at age 0
o_csr_rd_data            out     32                   VA_* value, zero for other numbers
i_csr_wr_spec            in      csr_wr_t             CSR write at age 1
i_csr_wr                 in      csr_wr_t             CSR write at commit
i_vmem_dma_req           in      vmem_req_t           DMA line request
o_vmem_dma_grant         out     1                    request taken this cycle
i_vmem_axi_req           in      vmem_req_t           AXI subordinate line request
o_vmem_axi_grant         out     1                    request taken this cycle
o_vmem_rvalid_dma        out     1                    read data for the DMA
o_vmem_rvalid_axi        out     1                    read data for the AXI subordinate
o_vmem_rdata             out     512                  line read, VMEM_RD_LATENCY after grant
o_vmem_rerror            out     64                   per-byte parity error of that line
i_parity_inject          in      64                   byte columns written with odd parity
o_trace_vmem[2]          out     trace_vmem_t         committed stores of VL0 and VL1
o_trace_csr1             out     trace_csr_t          VA_ADDR update by VL0 at commit
o_trace_csr2             out     trace_csr_t          VA_ADDR update by VL1 at commit
=======================  ======  ===================  ===================================

``mvd_vagu`` has i_clk, i_rst_n, i_vec, i_kill, i_csr_rd_addr, o_csr_rd_data,
i_csr_wr_spec, i_csr_wr, o_va_half, o_trace_csr1, o_trace_csr2 as above, and
o_ea[2], the 18-bit effective address of each slot at age 1.

3 Address Generation
====================

Every VAGU register field has a speculative and a committed copy. An effective
address is formed at age 1 from the speculative copy, and the post-modify or
``vaadd`` result is written into it at the end of that cycle, which gives the
latency of 1. The same result moves down a pipeline and is written into the
committed copy at age 4. A CSR write enters the speculative copy at age 1 and
the committed copy at commit. A kill copies the committed set into the
speculative set and empties the pipeline. A CSR read and ``o_va_half`` show the
speculative value of the next cycle, so that a packet one cycle younger sees
every update.

The effective address keeps bit 17 of VA_ADDR and adds the sign-extended
immediate to bits [16:0], wrapping inside the half. The post-modify of each
mode is computed as follows.

=============  ===============================================================
Mode           Result in bits [16:0]
=============  ===============================================================
linear         ADDR plus the bytes moved by the access
stride         ADDR plus STEP, wrapping
circular       S = ADDR[16:0] + STEP as a signed sum without wrap. With STEP
               at or above zero and S at or above BASE[16:0] + LEN, LEN is
               subtracted. With STEP below zero and S below BASE[16:0], LEN is
               added. The result then wraps.
bit-reverse    ADDR[16:0] plus STEP[16:0] with the carry running from bit 16
               towards bit 0
=============  ===============================================================

The post-modify of every register is computed one cycle ahead for each of the
four access sizes, from the value that the register takes, and held in a table
of registers. An issuing access only selects its entry, which keeps the sums
and the circular compare off the path from the issue word to the CSR read
data. A ``vaadd`` still adds its immediate in the issue cycle.

Two writes of one VAGU register in one cycle break the in-flight rule. The
hardware then keeps VL0 over VL1, and either over a CSR write.

4 Memory Pipeline
=================

A load or store passes the stages of the following table.

===  =============================================================================
Age  Work
===  =============================================================================
1    decode, effective address
2    byte-column line select and RAM addresses, store data from the lanes
3    RAM data, merge of buffered store bytes, parity check and trap report, store
     data and byte enables turned left by the offset
4    commit: a store enters the delayed-store buffer of its half
5    load data turned right by the offset and masked to the access size
6    load data to the lanes
===  =============================================================================

The MMRF forms use the same pipeline with a size of 64 bytes and no predicate.
A ``vst.m`` takes its data from ``i_mmrf_st_data`` in place of ``i_st_data``, and
a ``vld.m`` returns its data with ``o_ld_mmrf`` in place of ``o_ld_valid``, so
that the lanes leave the VRF untouched.

For an access at address A with offset o = A mod (LANES x 4) and line
L = (A[16:0] div (LANES x 4)) mod LINES, byte column c uses line L when c >= o
and line L + 1 otherwise, where L + 1 wraps to 0 inside the half. At the product
size this is the rule of the memory map. Only the columns of the accessed bytes
are enabled.

A store uses its age-2 port slot to write the oldest buffered store of its
half, if any, and so does a cycle in which the core leaves the half idle. A
load uses its slot to read. A newly committed store removes its bytes from
older buffer entries, so every byte is held by one entry at most. A load takes
the buffered bytes in place of the RAM bytes as the buffer stands one cycle
after its read, including a store that enters the buffer in the read cycle.
The byte matches are formed in the read cycle against the entries of the next
cycle and held in registers. A load therefore sees every store issued 3 or
more cycles before it. Because a store reaches the buffer two cycles after its own slot,
at most three committed stores can wait behind a run of loads. Four entries
are built, and an assertion flags a push into a full buffer.

5 Parity
========

The parity bit of every written byte makes the 9 bits even, inverted for the
byte columns set in ``i_parity_inject``. The inversion applies when the byte
reaches the RAM, so a store waiting in the buffer takes the injection value of
its drain cycle. A core load checks the bytes inside its access size that come
from the RAM, whatever the predicate. Bytes merged from the buffer are not
checked. A failing load raises VMEM_PARITY at age 3 with TVAL holding its
18-bit effective address, and VL0 is reported before VL1 of the same packet.
The bytes to check are registered at age 2, so each half forms one fault bit
from the RAM data by the byte parity and an OR of its columns, and the trap
only selects between the two halves.
An external read checks all bytes of the line and returns the result in
``o_vmem_rerror``.

A VMEM byte has undefined parity until it is first written. A core load whose
access size covers such a byte can raise VMEM_PARITY whatever its predicate, a
DMA read of it can end the channel with cause PARITY, and an AXI read of it can
answer SLVERR. Software must write every VMEM byte that a load, a DMA read or
an AXI read can reach before that access.

6 External Ports
================

An external request is granted only in a cycle in which its half has no core
access and an empty store buffer. The DMA port comes before the AXI port, and
only one of them is granted per cycle because they share the read data bus. An
AXI request that is refused in a cycle in which its half is free takes the
port in the next cycle in which its half is free, and no DMA request is
granted in that cycle (Meilen-VDSP Interface, section 4.1). A
read returns VMEM_RD_LATENCY cycles after its grant. The request line field
carries the half in bit 11 and the line in bits [10:0], of which the low
log2(LINES) bits are used. A request must be held unchanged until it is
granted.

7 Reduced Configurations
========================

At 4 lanes a line is 16 bytes and a vector register is 16 bytes. An access
moves min(size, 16) bytes, so sizes 64, 32 and 16 all move the whole
register, and the linear post-modify adds that same count. The offset is
A[3:0], and register byte k is memory byte A + k within the half, as at 16
lanes. With LINES below the product value a half holds LANES x 4 x LINES
bytes, and the address bits above the line index are ignored, so the half is
aliased through its 17-bit address space. The external port then uses bytes 0
to 15 of its data and byte enables.

8 Verification
==============

The unit testbench drives the unit as the front end and lanes would and
compares every output with a byte-array and register reference written from
the specification. It runs at 16 lanes with 2,048 lines and at 4 lanes with 64
lines. Loads issued one or two cycles after a store of the same bytes are
outside the in-flight rule, and those bytes are not compared. The proof
checks unaligned loads and stores against one freely chosen byte address at 4
lanes with 4 lines per half, with address registers set by CSR writes,
post-modify off and the external ports idle. It reads a flop copy of the bank
RAM, because the proof front end does not take the assertions of the
wrapper. The proof is bounded, and its depth is given in the proof script.

The results are listed in the following table.

==============================  ============================================
Check                           Make target
==============================  ============================================
unit testbench, both sizes      ``make sim TEST=vmem_unit_vlt``
proof harness under random      ``make sim TEST=vmem_formal_vlt``
stimulus
bounded proof                   ``make prove``
bank RAM wrapper at the three   ``make sim TEST=unit_ram_sp_mask``
bank sizes and in flops
==============================  ============================================
