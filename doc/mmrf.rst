==================================
Meilen-VDSP Matrix Register File
==================================

1 Design
========

The matrix register file (MMRF, ``mvd_mmrf``) is an array W of ``LANES`` x
``LANES`` words of 32 bits in flip-flops, with one write port and two read
ports. Each port moves a whole row or a whole column of W, so the array turns
a block of vectors in two operations. The order g set by ``mcfg`` splits W into
one matrix of order ``LANES``, four of order ``LANES`` / 2 or sixteen of order
``LANES`` / 4, and a column access then returns one column of every matrix of
a block row, each in its own group of g lanes. The design follows the
multigrained matrix register file of "FT-Matrix: A Coordination-Aware
Architecture for Signal Processing" (section "Matrix-style communication").

The unit sits beside the lane array in ``mvd_top``. It decodes the V0, V1, VL0
and VL1 words of ``vec_issue_t`` at age 1, takes the va operand of ``mwr`` from
the lanes at age 2 and the data of ``vld.m`` from the vector memory at age 6,
and returns ``mrd`` results to the lanes at age 4 and ``vst.m`` data to the
vector memory at age 2. ``mvd_mmrf_array`` holds the words and the port
wiring, and ``mvd_mmrf_pkg`` the access modes.

An access names matrix K and index J. With b = K div (``LANES`` / g), both
kinds of access use the physical index p = b g + J, which is what the pipeline
carries. A row access reaches row p in every lane. A column access reaches
W[b g + i][q g + J] in lane q g + i, for the block column q and the row i of
the matrix. After ``mcfg 4x4`` at 16 lanes, for example, ``mcol.rd v8, m2.c1``
has b = 0 and p = 1 and returns column 1 of matrices 0 to 3, with matrix 2 in
lanes 8 to 11.

The unit has one parameter, ``LANES`` (16 in the product and 4 in the proof),
and g is ``LANES``, ``LANES`` / 2 or ``LANES`` / 4 for the configuration codes
0, 1 and 2.

2 Ports
=======

The ports of ``mvd_mmrf`` are listed in the following table. Vectors are
``LANES`` x 32 bits in register order.

==================  =====  ================  ==============================================
Port                Dir    Type              Description
==================  =====  ================  ==============================================
``i_clk``           in     logic             core clock
``i_rst_n``         in     logic             synchronous reset, active low
``i_kill``          in     logic             drops every operation of age 1 to 4
``i_vec``           in     ``vec_issue_t``   packet at age 1 from ``mvd_vissue``
``o_mcfg``          out    ``mcfg_e``        order that applies to the packet in DI
``i_src[2]``        in     vector            va of V0 and V1 at age 2, from the lanes
``o_res_valid[2]``  out    logic             ``mrd`` result of V0 and V1 at age 4
``o_res_data[2]``   out    vector            the result, from a register
``o_st_data[2]``    out    vector            ``vst.m`` data of VL0 and VL1 at age 2
``i_ld_valid[2]``   in     logic             ``vld.m`` data of VL0 and VL1 at age 6
``i_ld_data[2]``    in     vector            load data in register order
``i_csr_rd_addr``   in     ``csr_addr_t``    CSR number of a ``csrr`` in DI
``o_csr_rd_data``   out    logic [31:0]      MCFG for number 0x00B, else zero
``o_trace_mmrf``    out    ``trace_mmrf_t``  MMRF write in its landing cycle
``o_trace_csr``     out    ``trace_csr_t``   MCFG write of an ``mcfg`` in its landing cycle
==================  =====  ================  ==============================================

``i_ld_valid`` repeats the vector memory's own view of a ``vld.m`` and is only
compared with the unit's pipeline by an assertion.

3 Registers
===========

The unit holds the one architectural register of the following table.

=======  ======  =====  ============================================================
Number   Name    Reset  Access
=======  ======  =====  ============================================================
0x00B    MCFG    0      read only by ``csrr``, written by ``mcfg`` (0 for 16 x 16,
                        1 for 8 x 8, 2 for 4 x 4 at 16 lanes)
=======  ======  =====  ============================================================

An ``mcfg`` issued in cycle t writes MCFG at the end of cycle t + 6. The new
value is forwarded in cycle t + 6 to ``o_mcfg`` and to the CSR read, so the
decode checks and ``csrr`` of a packet issued in t + 6 see it. The register
takes the value of ``o_mcfg`` every cycle, so at age 1 it holds the order with
which the packet in flight was decoded, and every access keeps that order for
the rest of its pipeline.

4 Pipeline
==========

The work of each operation by age is listed in the following table.

===  ================================================================================
Age  Work
===  ================================================================================
1    decode of the four slots, physical index and mode of every access, read of up to
     two rows or columns, capture of an ``mcfg``
2    read data in the port registers, ``vst.m`` data to the vector memory, ``mwr``
     data taken from ``i_src``
3    ``mrd`` data and every write in flight move down their registers
4    ``mrd`` result to the lanes, dropped in a kill cycle
5    write in flight
6    write into the array, with the ``vld.m`` data taken from ``i_ld_data``, MCFG
     write, trace events
===  ================================================================================

A write lands at age 6 and a read takes the array at age 1, so a read issued 6
or more cycles after a write sees it and needs no forwarding. Because every
write lands at the same age, writes leave the pipeline in issue order and never
meet on the write port. A kill clears the valid bits of ages 1 to 4, and
operations of age 5 and 6 complete.

The write port decodes the index and mode of age 6 once. Word W[r][c] is
written when the index equals its target for the mode, which is r for a row
access and (r div g) g + c mod g for a column access of order g. Its data then
comes from lane c for a row access and from lane (c div g) g + r mod g for a
column access. Each lane of a read port selects among ``LANES`` words for each
of the four modes by the same index and then by the mode, so a port lane is a
mux of 4 x ``LANES`` words with constant wiring.

The two read ports serve the readers of a packet in slot order: port 0 takes
the first of V0, V1, VL0 and VL1 that reads, and port 1 the last. Decode allows
at most two readers, so every reader has a port.

5 Decode Checks
===============

Dispatch checks every MMRF operation with the order that applies to its packet,
which is the value of ``o_mcfg`` in DI. The checks are listed in the following
table, and a packet that fails one raises ILLEGAL, or MMRF_DOUBLE for two
writes.

==========================  =========================================================
Operation                   Legal when
==========================  =========================================================
``mrd``, ``mwr``            fn[4:1], the grain and vp are zero, J (va[3:0] for ``mrd``,
                            vd[3:0] for ``mwr``) is below g and K (b[3:0]) is below
                            (``LANES`` / g)^2. va[4], vd[4] and b[5:4] are not checked.
``vld.m``, ``vst.m``        bits [12:10] are zero, and J and K meet the same limits
``mcfg``                    fn is 0, 1 or 2 and the grain is not 3. The other fields
                            are not checked.
packet                      at most two reads (``mrd`` in V0 and V1, ``vst.m`` in VL0
                            and VL1) and at most one write (``mwr``, ``vld.m``)
==========================  =========================================================

At 16 lanes J is a 4-bit field, so only K can fail in 16 x 16 and only J in
4 x 4. An ``mrd`` writes every byte of vd, because its predicate is vp0, and a
write is logged once with the operation's own K and J at issue + 6.

6 Special Cases
===============

The following cases are not fixed by the instruction set, and the unit
behaves as listed.

* Of two ``mcfg`` in one packet, V1 is applied and traced.
* A read of a word with a write in flight returns the value before that write,
  and an access issued fewer than 6 cycles after an ``mcfg`` uses the order
  before it. Both break the in-flight rule.
* The words of the array are not reset, so a read of a word never written
  returns an unknown value.

7 Verification
==============

The unit testbench (``dv/unit/mmrf``) drives random legal packets with kills
into the unit at 16 and 4 lanes and compares every output each cycle with a
reference written from the access rule of the instruction set (the word of
lane l for each access, not the physical index of the design). It starts by
writing every row and then issues 20,000 cycles of reads, writes and
``mcfg`` with a kill in about 2.5 % of the cycles. Reads stay away from words
with a write in flight, and accesses from an ``mcfg`` in flight. A run fails on a mismatch and on an empty
coverage bin. The bins are every legal K and J of every order for row and
column reads and writes, reads and writes in each slot, every ``mcfg`` code,
a read issued exactly 6 cycles after a write of one of its words, and a kill.

The proof harness (``formal/mvd_mmrf_formal.sv``) shapes free inputs into legal
packets at 4 lanes, with free data, free kills and free orders, and tracks one
word chosen in reset. It asserts that the tracked word of the array equals the
data of the last write that reached it, that every ``mrd`` result and ``vst.m``
read of that word returns the same data, and that ``o_mcfg`` follows the order
model. Writes and reads may be by row or by column, in every configuration. The proof is
unbounded: property-directed reachability proves every assertion for every
cycle. The harness also runs under random stimulus with its properties as
concurrent assertions, and that run fails unless it has compared a row write
read by column and a column write read by row in each order.

The checks are listed in the following table.

==================================  =================================================
Check                               Make target
==================================  =================================================
unit testbench, 4 and 16 lanes      ``make sim TEST=unit_mmrf4_sim`` (also
                                    ``unit_mmrf16_sim``, ``unit_mmrf4_vl``,
                                    ``unit_mmrf16_vl``)
proof harness under random          ``make sim TEST=unit_mmrf_formal_sim`` and
stimulus                            ``unit_mmrf_formal_vl``
unbounded proof                     ``make prove`` (``formal/mmrf_readback.sby``)
decode legality at 16 and 4 lanes   ``make sim TEST=unit_fe_decode``
==================================  =================================================

8 Synthesis
===========

``make synth-unit UNIT=mvd_mmrf`` synthesizes the unit at 16 lanes against the
core constraints at 425 MHz. The run gave the figures of the following table.

========  =========  ===========  ==========  =============================================
Cells     Registers  Area (um2)   Slack (ps)  Worst path
========  =========  ===========  ==========  =============================================
73757     13422      10559.7      10          ``i_vec`` to a read port register (age 1)
========  =========  ===========  ==========  =============================================

The 8,192 bits of words are held in flip-flops, because the array needs a
whole row or column per port in one cycle. The rest of the registers are the
``mwr`` data of ages 3 to 6 and the ``mrd`` data of ages 2 to 4.
