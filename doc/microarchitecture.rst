=================================
Meilen-VDSP Microarchitecture
=================================

1 Units
=======

The core is split into the units of the following table. Each unit owns its
state, and the signals between units are the packed types of ``mvd_pkg``.

================  ==============================  =================================================
Unit              Modules                         Contents
================  ==============================  =================================================
Fetch             ``mvd_fetch``                   PC, F1 and F2, IMEM (eight ``mvd_ram_sp`` blocks of
                                                  256 x 256), LP0 and LP1, IMEM port arbitration
Dispatch          ``mvd_dispatch``                DI stage, decode of all slots, decode traps, holds,
                                                  branch resolution, CSR read and write routing
Trap control      ``mvd_csr``                     core CSRs, trap and interrupt entry, ``rti``,
                                                  kill, run and halt sequencing, cycle counter
Scalar unit       ``mvd_scalar``, ``mvd_srf``,    SRF and predicates with bypass, ALUs in S0 and S1,
                  ``mvd_salu``, ``mvd_smac``,     MAC, SAGU, result pipeline, DMEM and its
                  ``mvd_dmem``                    delayed-store buffer
Coupling control  ``mvd_couple``, ``mvd_seq``,    mode, holds and coupling traps, sequencer with
                  ``mvd_ibuf``, ``mvd_bcq``       SLP0 and SLP1, I-Buff, prefetch engine, resident
                                                  table, broadcast queue, trigger start decision
Vector issue      ``mvd_vissue``                  register stage from dispatch or sequencer to lanes
Lane array        ``mvd_lane_array``,             ``LANES`` lanes, VRF, ALU, CMACs, accumulators,
                  ``mvd_lane`` and its parts      compare-select, BFP, reductions
MMRF              ``mvd_mmrf``,                   ``LANES`` x ``LANES`` words with one row or column
                  ``mvd_mmrf_array``              write port and two read ports, MCFG
Shuffle           ``mvd_shuf`` and its parts      64 templates in four banks with a live-value
                                                  table, decompression, byte crossbar, AXI port
Vector memory     ``mvd_vagu``, ``mvd_vmem``      VAGU registers, two halves, rotators, parity,
                  and its parts                   store buffers, per-half arbitration
AXI subordinate   ``mvd_axi_sub``                 64-bit AXI4 port to IMEM, DMEM, VMEM, templates
Control           ``mvd_ctrl``                    APB4 registers, run, halt and step requests,
                                                  parity injection
Debug             ``mvd_dbg``                     breakpoints, watchpoints, DBG_CAUSE, step and
                                                  debug halt requests
Top               ``mvd_top``                     ports, unit instances
================  ==============================  =================================================

2 Pipeline
==========

2.1 Issue and age
-----------------

An operation issued in cycle *t* has age *c* - *t* in cycle *c*. The stages of
each operation class are given below by age. A write "in cycle *c*" has its write
enable asserted during cycle *c* and is seen from cycle *c* + 1, and a unit that
owns a register file forwards a write of cycle *c* to a reader in the same cycle
where the latency requires it.

==========================  ===========================================================
Age                         Work
==========================  ===========================================================
-2                          F1: IMEM address presented (registered by the macro)
-1                          F2: packet from the IMEM, registered into DI
0                           DI: decode, hold and trap checks, SRF and predicate read with
                            bypass, branch resolution, CSR read, issue
1                           scalar execute (ALU, SAGU address, MAC partial products);
                            vector issue register output, VRF read, VAGU address
2                           DMEM bank access (address to the macro); VMEM bank select and
                            address to the macros; store data from the lanes to the VMEM
3                           DMEM and VMEM data out of the macros, parity check, precise
                            trap report
4                           commit: SRF, predicates, DMEM store into the store buffer, VRF,
                            accumulators, vector predicates, VMEM store into the store
                            buffer, CSR writes
5                           VMEM read rotate
6                           vector load data into the VRF or MMRF, MMRF writes
==========================  ===========================================================

2.2 Kill
--------

``mvd_csr`` takes a trap at the end of cycle *t* + 3 and, for a precise trap,
pulses ``kill`` in cycle *t* + 4. A decode trap leaves nothing of its own in
flight and pulses no kill. During a kill cycle every unit drops every operation of age 0 to 4,
including the commits of age 4 in that cycle, and keeps operations of age 5 and
6. State that younger packets see before the commit point (loop counters, VAGU
registers, the BCQ pointers, SLP0 and SLP1) is kept as a committed copy and a
speculative copy, and a kill restores the speculative copy from the committed
one. The kill is common to both streams, so a precise trap also cancels the
other stream's packet of the faulting packet's issue cycle. Units report a
precise trap in the cycle in which the faulting operation has age 3.

2.3 Holds
---------

Dispatch holds issue for ``wait``, ``start_l``, a full ``bpush``, a debug halt and
the interrupt or trap window. The sequencer holds on an empty pop, on the
re-prefetch after ``rti`` and in the same windows. A held cycle issues nothing,
and F1 and F2 keep their packets. Operations in flight are never held.

3 Interfaces
============

3.1 Memory ports
----------------

Every memory offers external ports of one form to the AXI subordinate and the
DMA. A request is presented with ``valid`` and is taken in a cycle in which the
owner asserts ``grant``. Read data returns with ``rvalid`` exactly the memory's
read latency after the grant, in request order. The latencies are IMEM 2, DMEM
3 and VMEM 4 cycles. The memories serve the core first, then the store buffer,
then the DMA and then the AXI subordinate.

3.2 CSR bus
-----------

Dispatch drives the CSR number of a ``csrr`` in DI, and every unit returns its
data combinationally for the numbers it owns (zero otherwise), ORed in
dispatch. A ``csrw`` is broadcast as a ``csr_wr_t`` in its commit cycle, and the
owning unit takes it. VAGU registers also take the value at age 1 as a
speculative write, so that a VL operation one packet later sees it.

3.3 Trace
---------

``mvd_top`` carries a set of trace nets, which the testbench reads by
hierarchical name. They have no effect on the design, and synthesis removes
them. Each net is valid in the cycle in which its write commits, and carries
nothing in a kill cycle for an operation that the kill drops. They are listed in
the following table.

======================  =====================  ===================================================
Net                     Type                   Content
======================  =====================  ===================================================
``trace_issue[2]``      ``trace_issue_t``      packet issue per stream (0 SU, 1 sequencer), PC
``trace_srf[8]``        ``trace_srf_t``        SRF writes, one per write port
``trace_pred[2]``       ``trace_pred_t``       scalar predicate writes of S0 and S1
``trace_dmem``          ``trace_dmem_t``       committed scalar store: address, size, data
``trace_vrf[6]``        ``trace_vrf_t``        VRF writes: V0 pair, V1 pair, VL0, VL1
``trace_vpred[2]``      ``trace_vpred_t``      vector predicate writes of V0 and V1
``trace_acc[2]``        ``trace_acc_t``        accumulator writes of V0 and V1
``trace_vmem[2]``       ``trace_vmem_t``       committed vector stores of VL0 and VL1
``trace_csr[7]``        ``trace_csr_t``        ``csrw`` and SU ``bpop``, VAGU updates of VL0 and
                                               VL1, scale register and BEXP of ``vbfp``, MCFG of
                                               ``mcfg``, kernel ``bpop``
``trace_csr_sc_v1``     ``trace_csr_t``        scale register write of V1 when V0 and V1 both reduce
``trace_mmrf``          ``trace_mmrf_t``       MMRF write: column bit, matrix, index, data
``trace_tmem[2]``       ``trace_tmem_t``       template writes of V0 and V1: template, data
``trace_trap``          ``trace_trap_t``       trap taken: cause, PC, TVAL, or interrupt entry:
                                               line, EPC, ESEQ
======================  =====================  ===================================================

A VRF write that a predicate masks completely is not traced. The byte mask of
``trace_vrf`` and ``trace_vmem`` is in register order, and so is the data, with
masked bytes zero.
