=============================
Meilen-VDSP Test Plan
=============================

1 Method
========

Top-level tests are assembly programs run on the RTL and on the reference model,
compared by commit log and memory image (Verification document, section 1). Unit
testbenches cover the scalar unit, the lane array, the vector memory and the MMRF
against references written from the specification, and SymbiYosys proves the properties
of section 4. Every test runs with assertions on, in the simulator and, for line
and branch coverage, in Verilator.

2 Feature Tests
===============

The planned tests and their state are listed in the following table. A test
marked "planned" belongs to a unit that is not built yet.

========================  ==================================================================  ========
Area                      Cases                                                               State
========================  ==================================================================  ========
Scalar compute            every S0 and S1 operation and function, immediates, corners (shift  built
                          by 0 and 31, clz of 0, abs of -2^31), MAC latency
Predication               true, false, negated, p0, predicated branches, stores and traps     built
DMEM                      every size and sign, post-modify, indexed, a store then loads of    built
                          its lines in each of the next 6 packets
Control                   branches, ``jal``, ``jr``, LP0 and LP1, nesting, shared END, one-   built
                          packet bodies, count 0, CSR access, ``halt``
Traps                     every decode trap and precise trap of the built units, with         built
                          TRAP_HALT and with a handler and ``rti``
Random scalar             generated legal programs on fixed seeds                             built
Bus ports                 reset in mid-traffic on APB and AXI, an access in the first cycle   built
                          after reset, DECERR, bursts, IDs, random ready and valid
Lane array                every vector operation at every grain, saturation and rounding,     built
                          accumulator wrap at 40 bits, butterflies with -j and both scales,
                          ``vbfp``, ``vcmac`` chains, mixed-latency producers
Radix-4 group             four ``vcbfly`` against NumPy                                       built
Vector memory             every offset 0 to 63, wrap at the end of each half, sizes,          built
                          predicates, store then loads, every VAGU mode, parity trap,
                          HALF_CONFLICT, AXI read of a bad byte, reset in AXI traffic
Random vector             generated legal vector programs on fixed seeds                      built
MMRF                      row writes read by column and column writes read by row for every   built
                          matrix and index of the 16x16, 8x8 and 4x4 orders, by ``mwr``,
                          ``mrd``, ``vld.m`` and ``vst.m``, the transpose of the FFT against
                          NumPy, two reads and a write in one packet, reads 6 cycles after
                          their writes, writes cancelled by a trap, ``mcfg`` 6 cycles before
                          a use and 5 (a program error), MMRF_DOUBLE, a third read, J and K
                          out of range in V and VL slots, order code 3, ``vbfp`` of both
                          slots in one packet, random programs with and without shuffles
Shuffle                   every grain in V0 and V1 with random templates from the load image  built
                          and from ``vtm.wr``, a template rewritten 4 cycles before a
                          shuffle and 3 (a program error), two template writes in one
                          packet, a predicated template write, AXI writes and reads of
                          templates while the core shuffles
Shuffle unit              unit bench at 16 and 4 lanes: random templates at every grain,      built
                          both slots, ``vtm.wr`` then ``vshuf`` 4 cycles apart (checked)
                          and 1 to 3 apart (logged only), two and predicated template
                          writes, kill at ages 1 to 4, a reset, AXI reads and writes
                          beside core shuffles
Coupling                  ``start_l`` latency (resident, partial, absent), ``wait``,          planned
                          deadlock traps, interrupt in the ``start_l`` cycle, prefetch
                          overlap, BCQ save in a handler, push held by an armed trigger
DMA                       3-D descriptors, full-rate AXI, errors, ``wait`` while the DMA      planned
                          writes the other half
Triggers and interrupts   4-cycle trigger and 6-cycle interrupt latency over 1,000            planned
                          randomized trials, a trigger armed for a past time, steps of 2
Debug                     halt, step, breakpoints, watchpoints, counters                      planned
Benchmarks                ``fft4096`` cycles and SQNR over 30 seeds, chained demap            planned
========================  ==================================================================  ========

3 Cover Points
==============

The cover points that the coverage target will count are: every opcode of every
slot issued, every trap cause taken, both loops active at once, a loop END shared
by LP0 and LP1, every VMEM offset on load and store, a VMEM access wrapping past
the end of each half, every VAGU mode with post-modify, a store-buffer merge on
a load, and an AXI subordinate access delayed by a core access.

4 Proofs
========

The proofs of the following table run at 4 lanes.

==========================================  ==============================  ===========
Property                                    Proof                           State
==========================================  ==============================  ===========
Unaligned loads and stores match a          ``formal/vmem_unaligned.sby``   built
byte-array model at every offset
MMRF row writes read back by column,        ``formal/mmrf_readback.sby``    built
and column writes by row, in every order
Decompressed template equals its pattern    ``formal/shuf_pattern.sby``     built
at every grain, for any template bits
No packet lost or duplicated across         planned                         planned
``start_l``, ``wait`` and interrupts
==========================================  ==============================  ===========
