=============================
Meilen-VDSP Front End
=============================

1 Design
========

The front end fetches, decodes and issues one SU packet per cycle and sequences
traps, interrupts, run and halt. It is built from three units that the top
instantiates side by side, as listed in the following table.

================  ==================================  ===================================================
Module            Parts                               Contents
================  ==================================  ===================================================
``mvd_fetch``     ``mvd_loop_ctl``, eight             F1 and F2, the DI register, the next unissued PC,
                  ``mvd_ram_sp`` of 256 x 256         IMEM and its external port, LP0 and LP1
``mvd_dispatch``  ``mvd_decode``                      legality of all eight slots, decode traps, ``wait``
                                                      hold, branch resolution, loop setup, CSR routing,
                                                      issue to the scalar unit and the vector issue stage
``mvd_csr``                                           core CSRs, trap and interrupt entry, ``rti``, kill,
                                                      run and halt sequencing, cycle counter
================  ==================================  ===================================================

2 Fetch
=======

2.1 Stages
----------

F1 presents a packet address to the IMEM block selected by address bits [10:8].
The block's read data is the F2 packet one cycle later, and it is registered into
DI. DI takes a new packet in every cycle in which it is empty or its packet
issues. F1 reads the IMEM once for each address it presents. When DI holds its
packet, the F2 packet is kept in a skid register and F1's packet, read in the
first held cycle, in a second register, so a hold of any length reads no further
block and resumes without a bubble.

A redirect is registered at the end of the cycle that decides it, which squashes
F2 and DI and places the target in F1. The sources and the cycle of their target
are listed in the following table, where *t* is the issue cycle of the packet
concerned.

===========================================  ================  ==========================
Source                                       Decided           Target issues
===========================================  ================  ==========================
``br``, ``jal``, ``jr``, ``rti``             *t* (DI)          *t* + 3
Trap entry (TVEC)                            end of *t* + 3    *t* + 6
Interrupt entry (IVEC + 4 x line)            end of *T* + 3    *T* + 6
Run (START_PC presented by F1 in *E* + 1)    *E* + 1           *E* + 3
===========================================  ================  ==========================

A trap or interrupt entry takes priority over a branch in DI in the same cycle.
The ``halt`` operation, a trap with CTRL.TRAP_HALT set and a debug halt stop F1
instead of redirecting it.

2.2 Loops
---------

LP0 and LP1 are held in three copies. The fetch copy is evaluated by F1, so that
the packet after END is START with no bubble, even for a one-packet body and for
two loops ending on one packet. The issue copy is evaluated when the END packet
issues without a taken branch, and it gives the next unissued PC. The committed
copy is updated at age 4 from a pipeline of the changes each packet made.
Each copy also holds its count less one and whether the count exceeds one, so
the end test of a loop only selects between registered values.

Any redirect or stop copies the issue state into the fetch state. A trap copies
the committed state into both, so the changes of cancelled packets are undone. A
``csrw`` to an LP register writes all three copies at commit, and ``csrr`` reads
the issue copy. In the commit cycle of such a ``csrw``, the issue copy forms its
end test and its count step from the write data and from the register apart,
and a ``csrr`` of the written register returns the write data, so the address
decode of the write only selects among finished results.

2.3 IMEM port
-------------

Fetch always wins its block. A request of the external port is granted in any
cycle in which fetch does not use the requested block, and read data returns
with ``o_imem_rvalid`` 2 cycles after the grant. The macros have no write mask,
so the byte enables are handled as follows:

* A write with every byte enabled is written in the grant cycle.
* Any other write reads the packet in the grant cycle, merges the enabled bytes
  one cycle later and writes the merged packet in the next cycle that fetch
  leaves the block free. No other request is granted until that write is done.

The prefetch port of the coupling control comes after fetch and before the
pending merged write and the external port in the per-block priority. It is
granted whenever fetch does not read the requested block, and its data returns
registered 2 cycles after the grant.

3 Dispatch
==========

3.1 Issue
---------

A packet in DI issues when trap control does not block issue, no decode trap
applies and no hold applies. A decode trap is reported instead of issuing, and
trap control then blocks the following three cycles. Issue is blocked from the
first cycle of an interrupt or debug halt request, during the three cycles
after a decode trap or a ``halt``, in the first running cycle after a start, and
while the core is halted or stopping.

The decode trap causes are checked in the order of the following table, and the
lowest code is reported.

=====  ===================  =====================================================
Code   Name                 Condition in dispatch
=====  ===================  =====================================================
1      ILLEGAL              any slot illegal, or an operation of a unit not built
2      HALF_CONFLICT        VL0 and VL1 both memory accesses, equal ``i_va_half``
3      MMRF_DOUBLE          two of ``mwr``, ``vld.m`` in one packet
4      ACC_DOUBLE           ``vcmac`` in V0 and V1 with equal vd[1:0]
5      LOOSE_VECTOR         a vector slot, ``bpop`` or ``csrr`` of BCQ_DATA in loose
                            mode
6      BCQ_EMPTY            the packet's pops exceed the words in the queue
7      COUPLING             deadlock reported by the coupling control
8      KERNEL_OVERWRITE     ``ibpf``, or ``start_l`` of a kernel not resident, over
                            the running or suspended kernel
9      HANDLER_COUPLING     ``start_l`` or ``vrel`` with a suspended kernel
=====  ===================  =====================================================

Every unit of the core is built, so every operation that the ISA lists
decodes as legal when its fields are. Codes 7 to 9 and the holds of ``start_l``,
``wait`` and a full push come from the coupling control, which also gives the
mode and the queue words (Meilen-VDSP Coupling Control, section 6).

3.2 Legality
------------

An operation is illegal when its opcode is not listed for its slot, a field
marked zero is not zero, or a function code is not listed. The following
readings of the ISA are applied:

* Function bits that an operation does not list must be zero. This includes
  ``fn`` of ``vsel`` and ``vmulq``, fn[4:1] of ``vcmul``, fn[4:3] of ``vcmp``,
  ``vacs``, ``vbfly``, ``vcbfly`` and ``vcmac``, and fn[4] of ``vmov.s``.
* Grain 3 is illegal in every vector compute and vector load-store operation.
  ``vbfly``, ``vcbfly``, ``vcmac``, ``vcmul``, ``vacc.rd`` and ``vmulq`` need
  grain 1, and ``vacs`` needs grain 1 or 2.
* Register fields that the ISA does not mark zero are free, for example vd[4:2]
  of ``vcmac``.
* ``vshadd``, ``vshadds`` and ``vshsubs`` are legal at grains 0 to 2 with any b
  (the template) and any fn (vb), as ``vshuf`` is.
* The shift of ``vaddsh`` and ``vsubsh`` (fn) must be below the element width,
  so fn[4:3] must be zero at grain 0 and fn[4] at grain 1. Their ``.vv`` forms
  need b[5] zero and their ``.vq`` forms need b zero, as those of ``valu`` do.
* The ``.vq`` forms of ``vaddsh`` and ``vsubsh`` pop the BCQ like the other
  ``.vq`` forms (``vq_opcode`` of the package), so they count towards
  BCQ_EMPTY and the sequencer's pop hold. Their ``.vs`` forms read the b field
  on the V read port of their slot.
* The kernel-packet and loose-mode rules treat the new operations as they treat
  ``valu`` and ``vshuf``, so none of those rules names them.
* A ``loop`` with a start offset of 0 or an end offset below 3 is illegal.

3.3 Control slot
----------------

The control slot acts only when its predicate is true. The SRF read ports are
used as listed in the following table.

====  =====================================================================
Port  Register read
====  =====================================================================
0     rs1 of ``jr``, count register of ``loop``, rs of ``csrw``, r(2 rt) of
      ``trig.arm``
1     r(2 rt + 1) of ``trig.arm``
2     b field of V0 (scalar operand of a ``.vs`` form)
3     b field of V1
====  =====================================================================

A ``csrr`` drives ``o_csr_rd_addr`` in DI and returns the OR of the other units'
read data with that of ``mvd_csr`` and ``mvd_fetch`` on the control write port,
as does the link of ``jal``. A ``csrw`` goes out on ``o_csr_wr_spec`` at age 1
and on ``o_csr_wr`` at age 4, and ``rti`` restores STATUS at age 4. Both are
dropped by a kill.

In loose mode the V0 and V1 read ports serve the ``.vs`` operands of the
sequencer's kernel packet. The literal ``trig.arm`` sends NOP in S0 and S1 to the
scalar unit and its time, {S1, S0}, to the trigger unit. A ``bpop`` goes out on
the CSR write port as a write of VA_ADDR with the popped word.

4 Trap Control
==============

4.1 Boundaries
--------------

A precise trap is accepted from ``i_trap_su`` when the SU packet of age 3 is still
valid and from ``i_trap_vmem`` when the vector operation of age 3, from either
stream, is still valid. The scalar report is taken when both units report. A
decode trap of the sequencer's kernel packet opens the same window as one of an
SU packet, and the SU's trap is taken when both occur in one cycle. Only a
precise trap pulses ``kill``, because a decode trap leaves nothing of its own in
flight.
A decode trap, a ``halt``, an interrupt request and a debug halt request each
open a window of three cycles in which nothing issues, and the boundary is taken
at the end of its last cycle. A precise trap taken during a window closes it.
The timing of each boundary is given in the following table.

===========================  =====================  ==============================================
Event                        Boundary taken         Result
===========================  =====================  ==============================================
Precise or decode trap       end of *t* + 3         kill in *t* + 4 (precise), handler issues in
                                                    *t* + 6, or ``o_halted`` from *t* + 7 with
                                                    TRAP_HALT
``halt`` issued in *t*       end of *t* + 3         ``o_halted`` from *t* + 7
Interrupt, line high in *T*  end of *T* + 3         ``o_irq_ack`` in *T* + 3, handler in *T* + 6
Debug halt in cycle *H*      end of *H* + 2         ``o_halted`` from *H* + 6
Breakpoint next to issue     end of *H* + 2         the packet does not issue, ``o_halted``
in cycle *H*                                        from *H* + 6
Watchpoint, packet issued    end of *t* + 5         request in *H* = *t* + 3, ``o_halted`` from
in *t*                                              *t* + 9
Step, first issue in *F*     end of *F* + 3         request in *H* = *F* + 1, ``o_halted`` from
                                                    *F* + 7
===========================  =====================  ==============================================

A debug halt that meets an interrupt window takes its place, and the interrupt
stays pending. A debug halt whose window is closed by a trap opens a new window
after the trap entry, so the core halts with START_PC at the handler.

4.2 Register updates
--------------------

A trap writes CAUSE, TVAL (0 for a decode trap), EPC (the faulting packet) and
ESTATUS with the faulting packet's mode, and clears IE. An interrupt writes CAUSE
(bit 31 and the line), EPC (the next unissued packet), ESTATUS and ESEQ (from
the coupling control), and clears IE. Both entries set HANDLER, except a trap
that halts with TRAP_HALT, which leaves it as the packets ahead of the boundary
left it. Both pulse ``o_flush`` or ``o_suspend`` to the coupling control, and an
interrupt entry drives ``o_trace_trap`` with ``irq`` set, EPC as its PC and ESEQ
as its TVAL. A boundary taken in the cycle of an older commit is applied after
that commit.
A ``csrw`` in its commit cycle is forwarded to ``csrr``, to the EPC and ESTATUS
that ``rti`` reads and to TVEC for a precise trap taken at the end of that cycle.

``rti`` restores IE and HANDLER from ESTATUS at age 4. Its target issues when the
``rti`` is at age 3, and a ``csrr`` of STATUS in that cycle already reads the
restored bits, also over a ``csrw`` of STATUS that commits in that cycle, because
the ``rti`` is younger. ``mvd_csr`` keeps the ``rti`` of ages 1 to 3 from
``i_rti_issue``, cleared by a kill. ``o_handler`` gives the HANDLER register,
so the trigger start decision sees the restore only from the cycle after the
commit (Meilen-VDSP Coupling Control datasheet, section 7).

Interrupt acceptance takes IE from the youngest ``csrw`` of STATUS at age 1 to 3,
and otherwise from STATUS with the ``csrw`` or ``rti`` of its commit cycle applied.
Age 1 is ``i_csr_wr_spec``, and ages 2 and 3 are held in ``mvd_csr`` and cleared
by a kill.

A decode trap, also one that halts with TRAP_HALT, and an interrupt entry are
ordered after the SU packet of age 3, which commits in the next cycle. When that
packet is an ``rti``, the entry starts from the STATUS that it restores, so
ESTATUS keeps the IE and HANDLER that it holds in the entry cycle. The handler is
taken from TVEC or IVEC with the packet's write applied. In the packet's commit
cycle its write of STATUS.IE goes to ESTATUS.IE, its ``rti`` changes nothing of
STATUS, and its writes of EPC and ESTATUS are dropped. Its write of ESEQ is
dropped after an interrupt entry and takes effect after a trap, which writes no
ESEQ. A precise trap kills the packet of age 3, so its entry takes TVEC without
that write and STATUS without that restore. The IE of ages 2 and 3 and both
vectors are registered one cycle ahead, so that ``o_block`` and ``o_entry_pc``
take them straight from flip-flops.

A precise trap also cancels the sequencer change of a packet that is the
trapping one or younger. Such a change is the kernel start of ``start_l``, the
resume or drop of a loose-mode ``rti`` and the end of a kernel at its last
packet, which the coupling control flags on ``i_seq_change``. ``mvd_csr`` keeps
the flag and the SEQ_BUSY and SUSPENDED inputs of the issue cycle for ages 1 and
2, cleared by a kill, and registers the values of the oldest change of ages 1 to
3 one cycle ahead of the boundary. ESTATUS then takes SEQ_BUSY and SUSPENDED from
them. A trigger claim is not such a change, so a confirmed trigger start shows
as the sequencer holds it at the boundary, while a late one never shows
(Meilen-VDSP Coupling Control datasheet, section 7). ``mvd_csr`` registers
``i_trig_claim`` for one cycle and clears SEQ_BUSY in three cases. The first is
a claim in the cycle before the boundary, whose start the trap cancels, when no
change of ages 1 to 3 gives the value. The second is ``i_trig_cancelled`` in the
boundary cycle with no change in flight, which only a window that blocks the
first packet's due cycle gives. The third is the state saved for a change in
the cycle after a claim, which can only be an ``rti`` that ends the claimed
kernel and so cancels the start. A change in the claim's own cycle already
holds the state that it leaves.

The core CSRs held in ``mvd_csr`` are listed in the following table. MODE,
SEQ_BUSY and SUSPENDED of STATUS come from the coupling control.

=======  ==========  =====================================  ==========
Number   Name        Fields held                            Reset
=======  ==========  =====================================  ==========
0x000    STATUS      [0] IE (RW), [2] HANDLER (RO)          0
0x001    EPC         [10:0]                                 0
0x002    ESTATUS     [4:0]                                  0
0x003    ESEQ        [29:0]                                 0
0x004    CAUSE       [31], [4:0] (RO)                       0
0x005    TVAL        [31:0] (RO)                            0
0x006    IVEC        [10:0]                                 0
0x007    TVEC        [10:0]                                 0
0x00E    CYCLE_LO    cycles since reset [31:0] (RO)         0
0x00F    CYCLE_HI    cycles since reset [63:32] (RO)        0
=======  ==========  =====================================  ==========

4.3 Run and halt
----------------

The core leaves reset halted. ``i_run_req`` or ``i_step_req`` while halted starts
fetch at ``i_start_pc`` in the same cycle. The next cycle blocks issue, so the
sequencer cannot issue before the SU's first packet reaches DI, and both streams
issue from the cycle after it (*E* + 3 for a write in *E*). An interrupt or debug
window can still open in that cycle. After a halt boundary ``o_running`` stays
asserted until ``o_halted`` rises, and ``o_halt_pc_valid`` pulses in the first
halted cycle with ``o_halt_pc``. The halt PC is the next unissued packet, or the
PC that a trap with TRAP_HALT reports, which is its EPC. The trap report ``o_trap_*`` is
registered and valid in *t* + 4, while ``o_trace_trap`` is valid in the cycle
the trap is taken.

4.4 Debug requests
------------------

The debug unit ``mvd_dbg`` (in ``rtl/sys``) holds the registers of the debug
group and drives three request inputs of trap control, each of which blocks
issue in its own cycle and opens a debug window while the core runs.
``i_halt_req`` carries CTRL.HALT and the step request, ``i_break_req`` the
breakpoints and ``i_watch_req`` the watchpoints. A HALT or step request, and a
watchpoint request whose packet does not trap in that cycle, also set a pending
flag. The flag turns an open interrupt window into a debug halt at the same
boundary, and it opens a new debug window after a trap that closed or preceded
the request. A request in the last cycle of an interrupt window acts on that
window directly. A breakpoint request never sets the flag and is dropped when a
trap closes its window.

A breakpoint compares the registered DI PC and the sequencer's registered SDI
PC with the BP registers in the cycle of the request, so that the packet does
not issue. It matches only while trap control runs with no window open from an
earlier cycle (``o_active`` and not ``o_window``). After a match, a stream
matches no breakpoint until it issues or a trap or interrupt is taken. A START_PC
write also ends this for the SU, and the end or suspension of the kernel
(SEQ_BUSY low) for the sequencer.

A watchpoint takes the DMEM access of the SAGU and the two VMEM slots at age 2
(``dbg_access_t``: valid, store, 18-bit byte address, size less one), compares
them in one stage and registers the hit. The compare forms the end of the
access minus WP_LO in carry-save form, so the stage holds one carry chain, and
the wrap inside the half is taken from the carry of the end out of bit 16. The
registered hit is the request at age 3. A kill clears the hits of ages 2 and 3.

The step request is armed by the start of a STEP and registered in the first
cycle in which the SU or the sequencer issues, so it reaches trap control one
cycle later. A halt before any issue disarms it. DBG_CAUSE is cleared by
``o_start_write`` of ``mvd_ctrl``, which decodes a RUN or STEP write that takes
effect in its access cycle.

5 Ports
=======

5.1 Fetch
---------

The ports of ``mvd_fetch`` are listed in the following table.

=======================  ===  ==============  ===================================================
Port                     Dir  Type            Description
=======================  ===  ==============  ===================================================
``i_clk``, ``i_rst_n``   in   logic           clock, synchronous active-low reset
``i_start``              in   logic           run start, F1 presents ``i_start_pc`` this cycle
``i_start_pc``           in   ``pc_t``        START_PC from control
``i_stop``               in   logic           halt boundary, squash and stop fetching
``i_entry_valid``        in   logic           trap or interrupt entry
``i_entry_pc``           in   ``pc_t``        handler address
``i_restore``            in   logic           trap taken, loops from the committed copy
``i_kill``               in   logic           kill pulse
``i_issue``              in   logic           DI packet issues
``i_branch_valid``       in   logic           taken branch, jump or ``rti`` in DI
``i_branch_pc``          in   ``pc_t``        its target
``i_halt_stop``          in   logic           ``halt`` issues
``i_setup_*``            in   see text        ``loop`` issues: valid, lid, start, end, count
``o_di_valid``           out  logic           DI holds a packet
``o_di_pc``              out  ``pc_t``        its PC
``o_di_packet``          out  256 bits        its slots
``o_di_next_pc``         out  ``pc_t``        next PC after the DI packet, loops applied
``o_next_pc``            out  ``pc_t``        next unissued PC
``i_csr_rd_addr``        in   ``csr_addr_t``  CSR read number
``o_csr_rd_data``        out  32 bits         LP0 and LP1 registers, else 0
``i_csr_wr``             in   ``csr_wr_t``    CSR write at commit
``i_pf_valid``           in   logic           prefetch read request
``i_pf_pc``              in   ``pc_t``        its packet address
``o_pf_grant``           out  logic           granted when F1 leaves the block free
``o_pf_rvalid``          out  logic           prefetch data valid, 2 cycles after the grant
``o_pf_rdata``           out  256 bits        prefetch data
``i_imem_req``           in   ``imem_req_t``  external port request
``o_imem_grant``         out  logic           request taken this cycle
``o_imem_rvalid``        out  logic           read data valid, 2 cycles after the grant
``o_imem_rdata``         out  256 bits        read data
=======================  ===  ==============  ===================================================

5.2 Dispatch
------------

The ports of ``mvd_dispatch`` are listed in the following table. The fetch
ports mirror those of ``mvd_fetch``.

==============================  ===  =================  ============================================
Port                            Dir  Type               Description
==============================  ===  =================  ============================================
``i_clk``, ``i_rst_n``          in   logic              clock, reset
``i_di_valid``, ``i_di_pc``,    in   see fetch          DI packet
``i_di_packet``
``o_issue``, ``o_branch_*``,    out  see fetch          issue, redirect, ``halt`` and ``loop`` to
``o_halt_stop``, ``o_setup_*``                          fetch (``o_halt_stop`` also to trap control)
``i_block``                     in   logic              no issue this cycle
``i_epc``                       in   ``pc_t``           target of ``rti``
``i_kill``                      in   logic              kill pulse
``o_dec_trap_valid``            out  logic              decode trap of the DI packet
``o_dec_trap_cause``            out  ``trap_cause_e``   its cause
``o_rti_commit``                out  logic              ``rti`` at age 4
``o_su_valid``, ``o_su_pc``     out  logic, ``pc_t``    issue to the scalar unit and its PC
``o_su_s0``, ``o_su_s1``,       out  32 bits            raw slot words
``o_su_sls``
``o_ctl_wr_valid``, ``_idx``,   out  1, 6, 32 bits      ``csrr`` result or ``jal`` link, age 0
``_data``
``o_rd_idx[4]``                 out  6 bits             SRF read index
``i_rd_data[4]``                in   32 bits            SRF read data with bypass
``i_pred``                      in   8 bits             scalar predicates, p0 = 1
``o_vec_issue``                 out  ``vec_issue_t``    vector slots and scalar operands, age 0
``i_va_half``                   in   8 bits             bit 17 of each VA_ADDR
``o_csr_rd_addr``               out  ``csr_addr_t``     CSR read number, age 0
``i_csr_rd_data``               in   32 bits            OR of the other units' read data
``i_core_csr_rd_data``          in   32 bits            read data of ``mvd_csr``
``i_loop_csr_rd_data``          in   32 bits            read data of ``mvd_fetch``
``o_csr_wr_spec``               out  ``csr_wr_t``       ``csrw`` at age 1
``o_csr_wr``                    out  ``csr_wr_t``       ``csrw`` at age 4, dropped by a kill
``o_di_clean``, ``o_op_*``      out  logic              DI packet's coupling operations
``o_di_kernel``                 out  ``kdesc_t``        its descriptor field
``o_di_pushes``, ``o_di_pops``  out  2, 3 bits          its pushes and pops
``i_loose``, ``i_cpl_hold``     in   logic              mode and coupling hold
``i_bcq_short``, ``i_*_trap``   in   logic              BCQ_EMPTY and codes 7 to 9
``i_bcq_word[4]``               in   32 bits            queue words from the head
``i_seq_rd_idx[2]``             in   6 bits             V-port read index of the kernel packet
``o_trig_cmd``                  out  ``trig_cmd_t``     ``trig.arm``, ``trig.dis`` at age 4
``o_trace_issue``               out  ``trace_issue_t``  SU stream issue trace
``o_trace_csr0``                out  ``trace_csr_t``    ``csrw`` and SU ``bpop`` trace
==============================  ===  =================  ============================================

5.3 Trap control
----------------

The ports of ``mvd_csr`` are listed in the following table.

==================================  ===  =================  ========================================
Port                                Dir  Type               Description
==================================  ===  =================  ========================================
``i_clk``, ``i_rst_n``              in   logic              clock, reset
``i_issue``, ``i_issue_pc``         in   logic, ``pc_t``    issue and DI PC (``o_su_pc``)
``i_dec_trap_valid``, ``_cause``    in   see dispatch       decode trap in DI
``i_halt_op``                       in   logic              ``halt`` issues
``i_rti_issue``                     in   logic              ``rti`` issues
``i_rti_commit``                    in   logic              ``rti`` at age 4
``o_block``                         out  logic              no issue this cycle
``o_epc``                           out  ``pc_t``           EPC for ``rti``
``i_csr_rd_addr``                   in   ``csr_addr_t``     CSR read number
``o_csr_rd_data``                   out  32 bits            core CSR read data
``i_csr_wr_spec``                   in   ``csr_wr_t``       CSR write at age 1, cleared by kill
``i_csr_wr``                        in   ``csr_wr_t``       CSR write at commit
``i_next_pc``                       in   ``pc_t``           next unissued PC from fetch
``o_start``, ``o_stop``,            out  see fetch          fetch commands
``o_entry_valid``, ``o_entry_pc``,
``o_restore``
``o_kill``                          out  logic              kill pulse in *t* + 4
``i_trap_su``, ``i_trap_vmem``      in   ``trap_report_t``  precise reports at age 3
``i_run_req``, ``i_step_req``       in   logic              run and step pulses from control
``i_halt_req``                      in   logic              HALT or step request
``i_break_req``                     in   logic              breakpoint request, never pending
``i_watch_req``                     in   logic              watchpoint request, dropped by a
                                                            precise trap in its cycle
``i_trap_halt``                     in   logic              CTRL.TRAP_HALT
``o_halted``, ``o_running``         out  logic              run state
``o_halt_pc_valid``, ``o_halt_pc``  out  logic, ``pc_t``    START_PC load on halt
``o_trap_valid``, ``_cause``,       out  1, 5, 11, 32       trap report to control, in *t* + 4
``_pc``, ``_tval``
``o_active``, ``o_window``          out  logic              running and not stopping, window
                                                            open
``o_precise``                       out  logic              precise trap taken this cycle
``i_irq_req``, ``i_irq_line``       in   logic, 5 bits      interrupt request from the TIU, held
                                                            until ``o_irq_ack``
``o_irq_ack``                       out  logic              interrupt entry taken
``o_irq_ack_line``                  out  5 bits             line of that entry
``i_seq_dec_trap_*``                in   valid, cause       decode trap of a kernel packet
``i_vec_issue``                     in   logic              vector issue from either stream
``i_mode``, ``i_seq_busy``,         in   logic              STATUS.MODE, SEQ_BUSY, SUSPENDED
``i_suspended``
``i_seq_change``                    in   logic              a packet issued this cycle changes
                                                            SEQ_BUSY or SUSPENDED
``i_trig_claim``                    in   logic              a trigger start claims the sequencer
``i_trig_cancelled``                in   logic              a claimed trigger start is cancelled
``i_eseq_now``                      in   30 bits            ESEQ value for an interrupt entry
``o_flush``, ``o_suspend``          out  logic              trap and interrupt boundary
``o_handler``                       out  logic              STATUS.HANDLER
``o_estatus_mode``, ``o_eseq``      out  logic, 30 bits     ESTATUS.MODE and ESEQ for ``rti``
``o_trace_trap``                    out  ``trace_trap_t``   trap or interrupt entry taken
==================================  ===  =================  ========================================

5.4 Debug unit
--------------

The ports of ``mvd_dbg`` are listed in the following table.

========================================  ===  =================  ==================================
Port                                      Dir  Type               Description
========================================  ===  =================  ==================================
``i_clk``, ``i_rst_n``                    in   logic              clock, reset
``i_apb_req``, ``o_apb_rsp``              --   ``apb_win_*_t``    debug group window from control
``i_start_write``                         in   logic              RUN or STEP taking effect, in *E*
``i_start_pc_write``                      in   logic              START_PC write, in *E*
``i_halt_req``, ``i_step_req``            in   logic              CTRL pulses in *E* + 1
``i_start``                               in   logic              start taken (``o_start``)
``i_active``, ``i_window``, ``i_halted``  in   logic              run state of trap control
``i_entry``, ``i_kill``, ``i_precise``    in   logic              trap or interrupt taken, kill
                                                                     pulse, precise trap
``i_su_next_valid``, ``i_su_next_pc``     in   logic, ``pc_t``    DI packet
``i_su_issue``, ``i_seq_issue``           in   logic              issue of each stream
``i_seq_busy``                            in   logic              sequencer runs a kernel
``i_seq_next_valid``, ``i_seq_next_pc``   in   logic, ``pc_t``    SDI kernel packet
``i_dmem_access``                         in   ``dbg_access_t``   SAGU access at age 2
``i_vmem_access[2]``                      in   ``dbg_access_t``   VL0 and VL1 accesses at age 2
``o_halt_req``, ``o_break_req``,          out  logic              requests to trap control
``o_watch_req``
========================================  ===  =================  ==================================

6 Known Limitations
===================

The following behaviour is known and not yet covered by the design:

* A ``csrw`` to an LP register overwrites the changes of up to three younger
  packets in the issue and fetch copies. F1 sees it up to two packets late,
  which the program rules of the programming model, section 4.5, exclude.
* A packet rewritten through the external port while fetch reads it may be
  fetched with its old contents.
* A partial external write takes the block for two accesses and stops grants
  until it is written.

7 Verification
==============

The unit tests are listed in the following table. Expected logs come from a
Python reference of the issue timing written from the programming model
(``dv/unit/fe/fe_ref.py``) and from a legality table of the ISA
(``dv/unit/fe/run_decode.py``). The debug unit's testbench holds its own
reference of the Interface datasheet, section 2.8, which counts the bytes of
each access one by one.

==========================  ===========================================================
Make target                 Content
==========================  ===========================================================
``test-unit_fe``            branches, loops, traps (BCQ_EMPTY of ``valu.vq``,
                            ``vaddsh.vq`` and ``vsubsh.vq`` among them), interrupts,
                            ``wait``, debug halt, run start, IMEM port under fetch
                            traffic, in the simulator
``test-unit_fe_vl``         the same in Verilator with assertions
``test-unit_fe_decode``     72,000 random packets through ``mvd_decode`` at 16 and 4
                            lanes, 6,000 of them with shuffle-add and add-shift
                            words near their legality edges
``test-unit_fe_decode_vl``  the same in Verilator
``test-unit_dbg_s1`` to     debug registers, every breakpoint and watchpoint kind, range
``_s3``                     edges, the wrap in each half, passing over, step, kill, cause,
                            against a reference of the register map, in the simulator
``test-unit_dbg_vl``        the same in Verilator with assertions
==========================  ===========================================================
