=================================
Meilen-VDSP Shuffle Unit
=================================

1 Design
========

The shuffle unit (``mvd_shuf``) executes ``vshuf``, the shuffle-add
operations ``vshadd``, ``vshadds`` and ``vshsubs``, and ``vtm.wr`` for the V0
and V1 slots, and holds the 64 shuffle templates of 384 bits. It follows the
shuffle unit with matrix template memory of "FT-Matrix: A Coordination-Aware
Architecture for Signal Processing" (section Matrix-style communication). A
template stores the shuffle pattern in binary-coded, compressed form, one
source index for every output element at the operation's grain. The
decompression logic expands it into a one-hot select for each output byte,
and the selects drive an AND-OR crossbar over the single source register va.
A shuffle-add then adds vb to the crossbar output, or subtracts it, at the
operation's grain.

The unit is built from the modules of the following table.

======================  =============================================================
Module                  Contents
======================  =============================================================
``mvd_shuf``            slot decode, pipeline registers, commit, trace
``mvd_shuf_expand``     template fields to one binary source byte per output byte
``mvd_shuf_predecode``  binary source bytes to two one-hot halves
``mvd_shuf_onehot``     one-hot halves to one-hot crossbar selects
``mvd_shuf_xbar``       AND-OR byte crossbar of ``LANES`` x 4 outputs and inputs
``mvd_shuf_add``        element add, subtract and saturation after the crossbar
``mvd_shuf_tmem``       four template banks, live-value table, forwarding, AXI port
======================  =============================================================

The unit has one parameter, ``LANES`` (16 in the product, 4 in the proof and
the reduced-size build). It must be a power of two of at least 2.

2 Ports
=======

The ports of ``mvd_shuf`` are listed in the following table. Ages count from
the issue cycle of the operation.

=================  ====  ==================  ==================================================
Port               Dir   Type or width       Timing and use
=================  ====  ==================  ==================================================
i_clk, i_rst_n     in    1                   clock, synchronous active-low reset
i_kill             in    1                   drops every operation of age 0 to 4
i_vec              in    vec_issue_t         V0 and V1 words at age 1 (``mvd_vissue`` output)
i_src[2]           in    LANES x 32          va operand of V0 and V1 at age 2, registered
i_src_mask[2]      in    LANES x 4           byte mask of the predicate vp of V0 and V1 at
                                             age 2, registered
i_src_b[2]         in    LANES x 32          vb operand of V0 and V1 at age 2, registered
                                             (the register that fn names)
o_res_valid[2]     out   1                   ``vshuf`` or shuffle-add result of V0 and V1 at
                                             age 4
o_res_data[2]      out   LANES x 32          result in register order, registered
i_tmem_req         in    tmem_req_t          AXI subordinate template request
o_tmem_grant       out   1                   request taken this cycle
o_tmem_rvalid      out   1                   read data, TMEM_RD_LATENCY (2) after the grant
o_tmem_rdata       out   384                 template read, registered
o_trace_tmem[2]    out   trace_tmem_t        ``vtm.wr`` write of V0 and V1 in its commit
                                             cycle (age 4), with the whole new template
=================  ====  ==================  ==================================================

The lane array applies the predicate vp to ``o_res_data`` when it writes vd,
as for every V-slot result. The unit does not read the fn field. In a
shuffle-add it names vb, which the lane array reads and sends on
``i_src_b``, and ``i_src_b`` is ignored for every other operation.
``o_res_valid`` is low in a kill cycle.

3 Template Format
=================

3.1 Fields
----------

Output element i at the operation's grain takes source element T[i], where
T[i] is field i of the template, counted from bit 0. The field widths are
listed in the following table. A field at halfword or word grain names a
source element, and output byte k of the element takes byte k of that source
element.

========  ===============  ===============  ============  ===============
Grain     Fields (16)      Field bits (16)  Fields (4)    Field bits (4)
========  ===============  ===============  ============  ===============
byte      64               6                16            4
halfword  32               5                8             3
word      16               4                4             2
========  ===============  ===============  ============  ===============

At 16 lanes a byte-grain template uses all 384 bits, a halfword template the
low 160 bits and a word template the low 64 bits. The bits above the fields
of the grain are ignored.

3.2 Template write
------------------

``vtm.wr`` writes template b[5:0] with bytes 0 to 47 of va, template byte n
taking register byte n. The predicate vp masks the template bytes written, as
it masks the bytes of any V-slot result, so a byte whose predicate bit is
clear keeps its value. The vd, fn and grain fields are not used.

At 4 lanes a register holds 16 bytes, so template bytes 0 to 15 take register
bytes 0 to 15 under the predicate and bytes 16 to 47 are written as zero. The
template memory keeps 384 bits per template at every lane count, so the AXI
map and the trace do not change with ``LANES``.

4 Pipeline
==========

4.1 Shuffle-add
---------------

A shuffle-add reads its template and moves va exactly as ``vshuf`` does,
including the template forwarding, the live-value table and the ordering of
section 5.2. With x the shuffled element i at the grain, y element i of vb and
w the element width, the operations give the results of the following table.

===========  ======================================================
Operation    Result element i
===========  ======================================================
``vshadd``   x + y modulo 2^w
``vshadds``  x + y clamped to -2^(w-1) .. 2^(w-1) - 1
``vshsubs``  x - y clamped to -2^(w-1) .. 2^(w-1) - 1
===========  ======================================================

Each byte is added twice, for a carry in of 0 and of 1, and the carry into
the byte selects one of the two sums. A byte that starts an element at the
operation's grain takes the operation's carry, and any other byte takes the
carry out of the byte below, so a carry passes through at most three selects
in a word. A ``vshsubs`` registers the inverted vb at age 2 and adds it with
a carry of 1 into every element. An element overflows when x and the addend
(vb, or its inverse for ``vshsubs``) have the same sign and the sum has the
other, and a saturating operation then writes 0x7F..FF for a positive x and
0x80..00 for a negative one. A ``vshuf`` registers a zero addend with no
carry and no saturation, so its result is the crossbar output.

4.2 Stages
----------

A ``vshuf``, shuffle-add or ``vtm.wr`` passes the stages of the following
table.

===  ================================================================================
Age  Work
===  ================================================================================
1    slot decode, template read address to the banks (``vshuf``, shuffle-add and
     ``vtm.wr``)
2    template out of the banks, forwarding and live-value select, va and its
     predicate mask from the lanes, field expansion to a 6-bit source byte per
     output byte and its predecode into two 1-of-8 halves (shuffles), vb from
     the lanes into the addend register, inverted for ``vshsubs`` and zero for
     ``vshuf``, predicated merge of va into the template (``vtm.wr``)
3    one-hot selects as a 2-input AND of the halves, AND-OR crossbar over va,
     element add and saturation
4    result register to the lanes (shuffles), whole-template write and trace
     (``vtm.wr``)
===  ================================================================================

The age-2 stage holds the macro access, a 2-to-1 forwarding mux, the
live-value mux and either a 3-to-1 grain mux with the 3-to-8 predecode or the
predicated byte merge. Between the stages the unit registers the predecoded
source lines (1,024 bits per slot at 16 lanes, 16 per output byte) rather than
the one-hot selects (4,096 bits per slot). At 4 lanes the halves are 1-of-4.

The age-3 stage holds a 2-input AND per select, a 64-input AND-OR per result
bit, the two sums of every byte, the carry selects and the saturation mux.
The source indices are predecoded at age 2, at a cost of 1,280 flip-flops,
because the core missed 425 MHz on this stage with the whole 6-to-64 decode
in it.

The byte sums are written bit by bit and the carry into a byte is a select,
so the longest carry chain is one byte and three selects, however synthesis
trades time for area. With ideal clocks and before any buffering or sizing,
the worst path of the stage has 252 ps to spare at 425 MHz
(``make synth-unit UNIT=mvd_shuf``).

In four-state simulation an unknown byte of the crossbar output or of vb
makes only its own element unknown, because the element boundary selects
the carry. A ``vshuf`` passes unknown bits through unchanged, as its zero
addend and zero carry leave every carry known.

A kill clears the valid bits of ages 1 to 4 and gates the age-4 result and the
template write in the kill cycle. Slot words of age 0 never reach the unit in
a kill cycle, because ``mvd_vissue`` drops them.

5 Template Memory
=================

5.1 Banks
---------

V0 and V1 can each shuffle and each write a template in one packet, so the
memory offers two reads and two writes per cycle. A slot holds one
operation that reads a template (a ``vshuf``, a shuffle-add or a
``vtm.wr``), so one read port per slot serves them all. A ``vtm.wr``
reads its template at age 1 and writes the predicated merge as a whole
template, so every core write is a whole-template write.

The memory is built from four 1R1W banks of 64 x 384 bits (``mvd_ram_1r1w``,
six ``fakeregfile_64x64`` macros each). Bank (s, p) is written by slot s and
read by port p. A live-value table of 64 flip-flops names, for each template,
the slot whose banks hold the newest copy, and a read of port p selects
between banks (0, p) and (1, p) by it. When both slots write one template in
one packet, which breaks the in-flight rule, V1's data is kept.

The macros have no write mask, while the AXI port writes single bytes. An AXI
write therefore reads its template in the grant cycle and writes the merged
template into all four banks in the next cycle, so both copies agree after it.

The live-value table belongs to the stored templates, which a reset keeps, so
it has no reset. Every write defines the bit of its template.

A macro read of a word written on the same edge is undefined. Every bank write
is therefore also held in a forwarding register for one cycle, and a read of
the template written in its own cycle takes the forwarded value. A read in
cycle c thus sees every write of cycles up to and including c.

5.2 Ordering
------------

The unit writes and reads templates in the cycles of the following table, in
which a shuffle is a ``vshuf`` or a shuffle-add.

==========================  ====================================================
Access                      Cycle
==========================  ====================================================
shuffle issued at t         reads at t + 1, sees the writes of cycles up to t + 1
``vtm.wr`` issued at t      reads at t + 1, writes at t + 4 (its commit)
AXI read granted at g       reads at g, sees the writes of cycles up to g, data
                            at g + 2
AXI write granted at g      reads at g, writes the merged template at g + 1
==========================  ====================================================

A shuffle issued 4 or more cycles after a ``vtm.wr`` of its template
therefore sees the new template, as the specification requires. A shuffle
in the same packet as the ``vtm.wr`` sees the old template, because a packet
reads before it writes. A shuffle issued 1 to 3 cycles after the ``vtm.wr``
breaks the in-flight rule. The hardware then returns the old template at 1 or
2 cycles and the new one at 3 cycles, and the model reports the breach. A
second ``vtm.wr`` of a template while a first is in flight breaks the rule as
well, and the bytes that the second one's predicate keeps then hold the
template as it was at its read.

An AXI write granted at g is seen by a shuffle issued at g or later, and by
an AXI read granted at g + 1 or later.

5.3 AXI arbitration
-------------------

The core has priority. The AXI subordinate presents one request at a time and
holds it until it is granted. An AXI access uses read port 0 when V0 has no
``vshuf``, shuffle-add or ``vtm.wr`` at age 1, and otherwise port 1. A request is granted
when the rules of the following table allow it.

==============  ==========================================================================
Request         Waits while
==============  ==========================================================================
read or write   V0 and V1 both read a template at age 1, or ``i_rst_n`` is low
write           a ``vtm.wr`` of either slot is at age 1, 2 or 3
==============  ==========================================================================

The write rule keeps the write-back off the write ports that a commit needs
in the next cycle, and keeps it out of the cycles between a ``vtm.wr``'s read
and its commit, in which it would be lost under the ``vtm.wr``'s merge. A
``vtm.wr`` that commits in the grant cycle is forwarded into the AXI merge, so
the merge never loses it. Back-to-back AXI writes of one template merge onto
the forwarded write-back of the previous beat, so a burst moves one beat per
cycle. A program that shuffles in both slots in every cycle
stalls the AXI port for as long as it runs.

A reset drops every operation in flight and any AXI read whose data has not
returned. An AXI write that was granted before the reset is still written,
because its write-back needs no further grant.

6 Verification
==============

6.1 Unit testbench
------------------

The unit testbench (``dv/unit/shuf``) stands in for dispatch, the lane array
and the AXI subordinate and checks every result against a reference written
from this document and the ISA. The tests of the following table run with
``make test``.

=======================  ==========  ====================================================
Test                     Simulator   Content
=======================  ==========  ====================================================
unit_shuf16_sim          simulator   16 lanes, 20,000 random cycles after an AXI load of
                                     every template, and an AXI read of every template
                                     at the end
unit_shuf4_sim           simulator   the same at 4 lanes
unit_shuf4_vl            Verilator   the same at 4 lanes
unit_shuf_formal_sim     simulator   the proof's harness at 4 and 16 lanes under random
                                     templates, grains and sources
unit_shuf_formal_vl      Verilator   the same
=======================  ==========  ====================================================

The random phase issues ``vshuf``, ``vshadd``, ``vshadds`` and ``vshsubs``
at every grain, ``vtm.wr`` in either or both slots with random predicates,
other vector operations and NOPs, together with AXI reads and writes of full
and narrow beats and a kill in about 2 % of the cycles. The va and vb
elements of a shuffle-add are drawn mostly from the ends of the signed range
and from 0 and -1, and every other operation gets a random vb on
``i_src_b``, which must not change its result. Most accesses go to templates
0 to 7, so that a shuffle follows a ``vtm.wr`` of its template at every
distance and AXI accesses meet core accesses. The bench fails unless it has
checked a ``vshuf`` and each shuffle-add in each slot at each grain, a
``vshadds`` and a ``vshsubs`` element clamped at each end of the range at each
grain, a shuffle 4 cycles after a ``vtm.wr`` of its template, a kill of a
``vshuf``, of a shuffle-add and of a ``vtm.wr`` at each age from 1 to 4, two
template writes in one packet, a predicated ``vtm.wr`` in each slot, AXI reads
and writes granted beside a core shuffle, a narrow AXI write, two AXI writes
of one template in consecutive cycles, and a reset of two cycles in the middle
of the traffic. A shuffle issued 1, 2 or 3 cycles after a ``vtm.wr`` of its
template (a program error) is counted for each distance, and the log states
how many returned the old or the new template, but no value is checked. The
16-lane
bench runs in the simulator only, because its Verilator build takes about
three minutes.

``make coverage-shuf`` runs the 4-lane bench with Verilator's line coverage.
It reports every line of ``mvd_shuf``, ``mvd_shuf_add``, ``mvd_shuf_expand``,
``mvd_shuf_xbar`` and ``mvd_shuf_tmem`` as covered. ``mvd_shuf_predecode`` and
``mvd_shuf_onehot`` hold only continuous assignments, which carry no line
points.

6.2 Proofs
----------

``formal/shuf_pattern.sby`` proves at 4 lanes that the decompression and the
crossbar match the field rule of section 3.1 for every template, every grain
and every source register. The harness (``formal/mvd_shuf_formal.sv``)
computes the expected selects and result element by element and compares the
whole select matrix and the result. The logic is combinational, so the proof
by induction at depth 2 covers every input and is not bounded. It runs with
``make prove``.

``formal/shuf_fused.sby`` proves at 4 lanes that the whole unit returns, for
every ``vshuf`` and shuffle-add in either slot, the pattern of its template
applied to va, plus or minus vb at the grain and saturated where the
operation says so, and a valid result exactly at age 4 unless killed. The
harness (``formal/mvd_shuf_fused_formal.sv``) issues free operations, grains,
va, vb, kills and resets, and its bank stand-in
(``formal/mvd_shuf_fused_ram_formal.sv``) returns a free template for every
read, so the template of each shuffle is known without a write. The
reference clamps the exact sum or difference of the signed elements. The
crossbar output at age 3 is proved as a lemma on the way. Once no template is
written the unit holds no state older than four cycles, so induction at
depth 6 completes the proof for every input, and it is not bounded. The
template path itself is left to ``shuf_template``. The proof took 247 s of
processor time (``make prove``) on a loaded machine.

``formal/shuf_template.sby`` carries the property through the template memory
at 4 lanes: a ``vshuf`` or shuffle-add of a template returns the pattern last
written to it by ``vtm.wr`` or the AXI port, with the ordering of section 5.2,
and an AXI read returns that template. Its shuffle-adds take a zero vb, so the
adder is left to ``shuf_fused``, and its ``vshuf`` takes a free vb. Its
harness and depth are given in the Verification document, section Proofs.

7 Results
=========

The synthesis figures of the unit at 16 lanes, from
``make synth-unit UNIT=mvd_shuf``, are listed in the following table. Area is
in square micrometres, and slack is the estimate after layout repair at
425 MHz in the slow corner.

=========  ==========  =======  =========  ===========  ==========  ===========
Cells      Registers   Macros   Area       Macro area   Slack (ps)  Ideal (ps)
=========  ==========  =======  =========  ===========  ==========  ===========
82201      7619        24       15905.7    5503.8       86          148
=========  ==========  =======  =========  ===========  ==========  ===========

The worst path runs from ``i_rst_n`` to ``o_trace_tmem``, port to port, with
86 ps to spare. The worst path of the age-3 stage of section 4.2 runs from
the grain register through the element boundaries and the carry selects into
the result register, with 218 ps to spare. The ideal column times the netlist
with ideal clocks and with wire loads by fan-out alone, before any buffering
or sizing.

The layouts of the unit at 4 lanes, from ``make pnr-unit UNIT=mvd_shuf``,
and at 16 lanes, from ``make pnr-unit UNIT=mvd_shuf PNR_PARAMS=LANES=16``,
are given in the Synthesis document, section Layout results. At 16 lanes the
routed unit meets timing at both corners and is proved equal to its RTL, and
its worst setup path between registers lies on the age-3 stage, with 370.2 ps
to spare at the slow corner.

8 Known Limitations
===================

- The four banks take twice the macro area of two copies. They are needed
  only for two ``vtm.wr`` in one packet, which the ISA allows.
- A shuffle or ``vtm.wr`` that commits in a reset cycle is dropped.
- Templates read as unknown in simulation until they are written, as the
  macro models have no initial value.
- ``make pnr`` lays out the unit at 4 lanes, where its crossbar has 16
  inputs. The 64-input crossbar with the adder behind it is laid out only by
  ``make pnr-unit`` with ``PNR_PARAMS=LANES=16``.
