=================================
Meilen-VDSP Programming Model
=================================

1 Overview
==========

Meilen-VDSP is a statically scheduled VLIW core. A 256-bit packet holds eight
32-bit slots, and every operation has a fixed, architected latency. The core has
no data interlock and never stalls on a data hazard or a bank conflict. Issue is
held only by the architectural waits of section 5.3, and a hold inserts bubbles
while every operation already in flight completes on its own schedule. A program
therefore retires every packet in the same cycle on every run, and the reference
model predicts it exactly.

The core runs on one clock (``i_clk``) with one synchronous active-low reset
(``i_rst_n``). The lane count ``LANES`` is 16 in the product and 4 in the proofs
and in the reduced-size layout. The vector width is 32 x ``LANES`` bits (64 bytes
at 16 lanes). Operation encodings are given in the ISA document and addresses in
the memory map.

2 Architectural State
=====================

The architectural state is listed in the following table.

==================  ======================================================  ============
State               Contents                                                Reset
==================  ======================================================  ============
PC                  11-bit packet address of the scalar unit (SU)           START_PC
r0 to r63           32-bit scalar registers, r0 reads as zero               undefined
p0 to p7            1-bit scalar predicates, p0 reads as 1                  p1 to p7 = 0
LP0, LP1            SU loops: start, end, 16-bit count, active bit          inactive
v0 to v31           vector registers, 32 bits per lane                      undefined
vp0 to vp7          vector predicates, 1 bit per byte, vp0 reads all ones   vp1 to vp7 = 0
acc0 to acc3        complex accumulators, 2 x 40 bits per lane              undefined
SC0, SC1            block floating point scale registers, 2 bits each       0
BEXP                32-bit block exponent                                   0
sticky magnitude    15 bits per lane, written by butterflies                0
MMRF                16 x 16 words of 32 bits, row and column access         undefined
MCFG                MMRF order: 16x16, 8x8 or 4x4                           16x16
templates           64 shuffle templates of 384 bits                        undefined
va0 to va7          VAGU registers: ADDR, STEP, BASE, LEN, MODE             0
BCQ                 broadcast queue of 16 words and its count               empty
mode                tight or loose coupling                                 tight
sequencer           kernel descriptor, resume packet, SLP0 and SLP1 loops   idle
CSRs                control and status registers of the memory map          see map
DMEM, VMEM, IMEM    memories                                                undefined
==================  ======================================================  ============

A program must write a register before it reads it. The model reports a read of
an undefined scalar or vector register as an error.

A VMEM byte has undefined parity until it is first written. A core load whose
access size covers such a byte can raise VMEM_PARITY whatever its predicate, a
DMA read of it can end the channel with cause PARITY, and an AXI read of it can
answer SLVERR. Software must write every VMEM byte that a load, a DMA read or
an AXI read can reach before that access.

3 Packets and Slots
===================

A packet holds eight slots in fixed positions. Slot *n* occupies bits
``[32n+31:32n]`` of the packet, as listed in the following table.

====  =====  ==========================================================
n     Slot   Operations
====  =====  ==========================================================
0     S0     scalar ALU, compare, predicate logic, 32-bit MAC
1     S1     scalar ALU, compare, predicate logic, broadcast push
2     SLS    scalar load and store through the SAGU
3     CTL    branch, loop, CSR access, coupling, trigger, halt
4     V0     vector compute
5     V1     vector compute
6     VL0    vector load and store, VAGU update
7     VL1    vector load and store, VAGU update
====  =====  ==========================================================

An unused slot holds the all-zero word, which is the NOP of every slot. All slots
of a packet read their operands in the issue cycle before any of the packet's
results is written, so a packet may read a register that another of its slots
overwrites.

4 Timing
========

4.1 Front end
-------------

The front end has three stages. F1 drives the IMEM address, F2 receives the
packet and DI decodes and issues it. The cycle in which a packet is in DI and
issues is its issue cycle *t*. Sequential packets issue in consecutive cycles. A
taken branch, jump or call in cycle *t* issues its target in cycle *t* + 3, and
there are no delay slots.

4.2 Latencies
-------------

A result may be read by a packet that issues the listed number of cycles after
its producer, as given in the following table. A packet that issues earlier
breaks the in-flight rule of section 4.4.

==================================================================  =========
Operation                                                           Latency
==================================================================  =========
Scalar ALU, ``movi``, ``movhi``, compare, predicate logic           1
``jal`` link register                                               1
SAGU base update (post-modify), ``csrr``                            1
VAGU register update (post-modify, ``vaadd``, CSR write)            1
Scalar MAC (``mul``, ``mac``, ``msu``, ``mulh``, ``mulhu``)         3
Scalar load (DMEM)                                                  3
Store, seen by a load of the same bytes                             3
Loop setup, seen by the loop end of section 4.5                     3
V-slot result: VRF, accumulator, vector predicate, SRF              4
``vbfp`` write of SC0, SC1, BEXP or sticky magnitude, to a V slot   4
SC0, SC1, BEXP (``vbfp`` or ``csrw``), to ``csrr``                  5
Template write, seen by ``vshuf``                                   4
MMRF write (V slot or vector load)                                  6
MMRF configuration (``mcfg``)                                       6
Vector load to the VRF                                              6
``start_l`` to first kernel packet issue                            2
``i_irq`` rise to first handler packet issue                        6
``i_sys_time`` reaching an armed time to first kernel issue         4
Taken branch to target issue                                        3
==================================================================  =========

Consecutive ``vcmac`` operations into one accumulator are exempt from the
latency. A ``vcmac`` may issue in any cycle after an earlier ``vcmac`` to the same
accumulator, and its sum includes the earlier product, because the accumulate
stage feeds its own result back. A ``vacc.rd`` of the accumulator must still
issue 4 or more cycles after the last ``vcmac``.

4.3 Commit point
----------------

Every state change of a packet issued in cycle *t* takes effect in cycle *t* + 4,
or in cycle *t* + *L* for a latency *L* above 4. This is the commit point. Shorter
latencies are delivered to younger packets by bypass from the result pipelines.
The architectural write of a store, of a loop counter, of a VAGU register and of
the broadcast queue also commits at *t* + 4. A store is then held in the
delayed-store buffer of its memory and written to the RAM in a later port slot,
and loads merge the bytes that the buffer holds.

4.4 In-flight rule
------------------

A program never reads, and never writes again, a scalar or vector register, a
predicate, an accumulator, SC0, SC1, BEXP, an MMRF word, the MMRF configuration, a
template, a VAGU register, a CSR or a memory byte while a write to it is still in
flight, meaning before the producer's latency has passed. The one exception is
the ``vcmac`` chain of section 4.2. Under this rule a hold, an interrupt or a debug
step never changes what a packet reads. The model reports every breach as an
error, and the assembler rejects those that it can see inside one straight-line
block.

Two slots of one packet that write the same register in the same cycle breach the
rule too. The hardware then keeps the write of the port listed first in the
following order: SLS load, MAC, S0, S1, SAGU base update, vector-to-scalar move,
``csrr``, ``jal``.

4.5 Zero-overhead loops
-----------------------

The SU has two nested loops, LP0 and LP1, and the sequencer has its own pair,
SLP0 and SLP1. A ``loop`` operation sets START, END and COUNT of one loop and
makes it active. START must lie at least 1 and END at least 3 packets after the
``loop`` packet. A count of 0 runs the body once.

When the packet at END of an active loop issues and the packet takes no branch,
the loop is evaluated. LP1 (the inner loop) is evaluated first. If its COUNT is
above 1, COUNT is decremented and the next packet is START, with no bubble.
Otherwise LP1 becomes inactive and, if LP0 is active with the same END, LP0 is
evaluated in the same way. A taken branch, jump or trap in the END packet takes
precedence and leaves the loop state unchanged. A ``halt`` in the END packet
takes no branch. Its END is evaluated, and RUN resumes at START while passes
remain. A loop state change by a packet that a precise trap cancels is undone.

Fetch evaluates a loop END two cycles ahead of issue, so two program rules
apply. A ``loop`` must not rewrite an active loop whose END lies in the next two
packets, and a ``csrw`` of an LP register must issue 6 or more cycles before the
END it affects is fetched, which is 8 or more cycles before that END issues.
The sequencer evaluates the ENDs of SLP0 and SLP1 two cycles ahead of issue in
the same way, so the first rule applies to them too. The next two packets of the
first rule are both the next two addresses and the next two packets in issue
order. A ``loop`` in the END packet of the loop that it rewrites leaves the
evaluation of that END unchanged, because the END is evaluated before the packet
issues. In the last pass such a ``loop`` is legal. In an earlier pass it is
legal only when the body holds three or more packets in issue order. The END
then branches back to START once more and is evaluated with the new setting when
it is next reached, so the old loop runs one more pass. A ``loop`` whose
predicate is false writes nothing and is not bound by the rule. A loop setup is
a write in flight under the rule of section 4.4 until its latency of section 4.2
has passed, so no second ``loop`` of the same loop may issue within that time.
The model reports a breach of either rule as a program error.

5 Coupling
==========

5.1 Modes
---------

In tight mode the V0, V1, VL0 and VL1 slots of each SU packet issue to the SIMD
unit in the same cycle as its scalar slots. In loose mode the SIMD unit belongs to
the sequencer, which issues kernel packets from the instruction buffer (I-Buff),
and the SU runs packets whose vector slots are NOP. A vector slot in an SU packet
in loose mode is a decode trap.

``start_l`` enters loose mode with a kernel, and ``vrel`` enters loose mode with
the sequencer idle, which is how a program waits for triggered kernels. A kernel
ends when its last packet issues and no loop of the sequencer branches back, and
the core stays in loose mode with the sequencer idle. ``wait`` holds the SU until
the sequencer is idle and no vector operation is in flight, and then returns the
core to tight mode. ``wait`` in tight mode holds until no vector operation is in
flight, so it issues 6 or more cycles after the last packet that carried a vector
slot.

A kernel packet has NOP in S0, S1 and SLS. Its CTL slot may hold only ``loop``
(for SLP0 and SLP1) with an immediate count and ``bpop``, both with the predicate
p0. V0 and V1 must not hold ``vmov.s`` or ``vred``. Any other kernel packet is an
illegal encoding. A ``.vs`` operand of a kernel packet reads the SRF in the
packet's issue cycle with the same bypass as an SU packet issued then, so the
scalar latencies of section 4.2 hold from SU producers to kernel packets.

5.2 I-Buff and prefetch
-----------------------

The I-Buff holds 128 packets, direct-mapped by IMEM packet address modulo 128. A
kernel descriptor is a start packet and a count of 1 to 128 packets. ``ibpf``
hands a descriptor to the prefetch engine, which copies the packets in IMEM
cycles that fetch leaves free. A table of four completed descriptors tells which
kernels are wholly resident. When a prefetch is accepted, every completed
descriptor whose entries it will overwrite is removed at once, so a kernel is
never started while its packets are being replaced. A prefetch that would
overwrite a packet of the running or suspended kernel is a decode trap. Prefetch
requests queue in order, up to four, and a request that finds four queued is
dropped. The prefetch engine reads one packet per cycle in the IMEM blocks that
fetch does not read in that cycle. Fetch reads a block only for a packet that it
has not read yet, so while the SU is held it leaves the IMEM to the engine after
the first held cycle. A kernel becomes resident 3 cycles after the read of its
last packet, unless another request that overlaps it is queued or accepted when
that packet lands. The kernel is then refused and becomes resident only
through a later copy of its own. The exact timing is given in the Meilen-VDSP
Coupling Control datasheet, section 3. An AXI write to the IMEM does not update
the I-Buff.

5.3 Start_L, Wait and holds
---------------------------

``start_l`` takes a kernel descriptor. It queues a prefetch unless the kernel is
resident, holds at issue until the sequencer is idle and the kernel is resident,
and its first kernel packet is due 2 cycles after ``start_l`` issues. The packet
issues when due unless it holds on an empty pop, has a decode cause or issue is
stopped, and an interrupt, a trap, a halt or an ``rti`` (section 6.2) acts on
the kernel as on every running kernel, also before that packet has issued. The
cycles are given in the Meilen-VDSP Coupling Control datasheet, section 2.2. A
``start_l`` issues 1 cycle or more after the last packet of the previous kernel.

The SU is held only by ``wait``, by ``start_l``, by a broadcast push with the
queue full and by a debug halt. The sequencer is held only by a ``bpop`` or a
vector operation that pops an empty queue, and after ``rti`` by a suspended kernel
that must be prefetched again.

Neither side can move again when the SU is held on ``wait`` or ``start_l`` while
the sequencer is held on an empty pop that no push already issued will serve, or
when the SU is held on a full push while the sequencer is idle or suspended and
no trigger entry is armed. The core then raises the coupling trap for the held SU
packet in the cycle in which the condition first holds. A full
push in loose mode with the sequencer idle is held, not trapped, while any
trigger entry is armed, because that trigger may start a kernel that drains the
queue.

5.4 Broadcast queue
-------------------

The broadcast queue (BCQ) carries up to 16 words from the SU to the SIMD side.
``bpush`` in S1 pushes a word at commit. A vector operation of the ``.vq`` form
pops the head as its scalar operand, and ``bpop`` in the CTL slot pops the head
into a VAGU address register. A pop with the queue empty is a decode trap in tight
mode and holds the sequencer in loose mode. The queue keeps its words across
kernels. A push and a pop in one cycle are both served, and a pop issued in the
commit cycle of a push takes the pushed word. The pops of one packet take
successive words in the order CTL, V0, V1. A full queue holds a push while the
words present and the pushes in flight reach 16.

The CSRs BCQ_COUNT and BCQ_DATA give a handler access to the queue. Reading
BCQ_DATA pops the head and writing it pushes, so a handler that broadcasts saves
and empties the queue first and refills it before ``rti``. A read of BCQ_DATA
with the queue empty is a BCQ_EMPTY decode trap. In loose mode the head belongs
to the sequencer, so a ``bpop`` or a read of BCQ_DATA in an SU packet is a
LOOSE_VECTOR decode trap like a vector slot.

6 Traps and Interrupts
======================

6.1 Traps
---------

A decode trap stops its packet before it issues. Nothing of the packet takes
effect, and no packet issues in the following three cycles. A precise trap is
raised for a packet that has issued. It cancels every state change of that packet
and of every packet issued after it, in either stream. Both kinds are taken at
the end of cycle *t* + 3, where *t* is the issue cycle of the packet (for a
decode trap, the cycle in which it would have issued). An older trap is taken
first. A packet with several decode causes reports the lowest code, and a decode
trap takes precedence over a ``wait`` or ``start_l`` hold of the same packet. For
one packet a scalar unit trap takes precedence over a vector memory trap, and VL0
over VL1. An access that is both misaligned and out of range reports
DMEM_ALIGN. The cause codes are listed in the following table.

=====  ===================  =========  ==============================================
Code   Name                 Kind       Case
=====  ===================  =========  ==============================================
1      ILLEGAL              decode     reserved opcode, field or slot placement
2      HALF_CONFLICT        decode     VL0 and VL1 address the same VMEM half
3      MMRF_DOUBLE          decode     two MMRF writes in one packet
4      ACC_DOUBLE           decode     V0 and V1 ``vcmac`` into one accumulator
5      LOOSE_VECTOR         decode     vector slot in an SU packet in loose mode
6      BCQ_EMPTY            decode     pop of an empty queue in tight mode
7      COUPLING             decode     the deadlock of section 5.3
8      KERNEL_OVERWRITE     decode     ``ibpf`` over the running or suspended kernel
9      HANDLER_COUPLING     decode     ``start_l`` or ``vrel`` with a suspended kernel
10     DMEM_ALIGN           precise    misaligned scalar access
11     DMEM_RANGE           precise    scalar access outside the DMEM
12     VMEM_PARITY          precise    core read of a VMEM byte with bad parity
=====  ===================  =========  ==============================================

When a trap is taken, CAUSE and TVAL (the faulting address, or 0) are written, EPC
takes the PC of the faulting packet (the SU PC, or for a kernel packet the SU's
next unissued PC), ESTATUS takes STATUS, and IE is cleared. If CTRL.TRAP_HALT is
set (its reset value) the core halts at that boundary instead of entering the
handler, and START_PC takes the PC of the faulting packet. Otherwise the trap handler at TVEC issues its first packet in cycle
*t* + 6. A trap ends the running kernel, and the sequencer is idle in the
handler, while a suspended kernel stays suspended. ESTATUS.MODE holds the mode in
which the faulting packet issued. For a precise trap, SEQ_BUSY and SUSPENDED of
ESTATUS hold the sequencer as the packets before the faulting packet left it, so
the kernel start of a ``start_l``, the resume or drop of an ``rti`` and the end of
a kernel at its last packet, in the faulting packet or a later one, do not show in
them. A trigger start shows in them once it is confirmed, also while its first
packet holds, and never when it is late (Meilen-VDSP Coupling Control
datasheet, section 7).

A decode trap cancels nothing but its own packet, so a packet that the other stream
issued in the same cycle completes. A kernel packet that an ``rti`` of the same
cycle discards (section 6.2) raises no decode trap. When that packet is the SU's
beside a kernel decode trap, it commits in *t* + 4, after the boundary, and is ordered before it as
section 6.2 gives for a packet in flight at an interrupt entry, whether or not
CTRL.TRAP_HALT is set. Its write of TVEC selects the handler, and its write of ESEQ
takes effect, because a trap writes no ESEQ. A precise trap cancels the packets of
both streams issued in cycle *t* and later. For a kernel packet EPC is the SU's next
unissued PC, taken at the boundary for a decode trap and in cycle *t* for a precise
trap, so that the cancelled SU packet of cycle *t* is the one named.

6.2 Interrupts
--------------

A line of ``i_irq`` that is low in cycle *T* - 1 and high in cycle *T* sets its
pending bit at the end of cycle *T*. Lines 29, 30 and 31 are also set by the
internal DMA done, DMA error and late-trigger events. An enabled pending line is
taken when IE is set, with line 0 the highest priority. For this decision a
``csrw`` of STATUS sets or clears IE from the cycle after its issue, ahead of its
commit point, while ``rti`` restores IE at its commit point. From cycle *T* + 1
neither stream issues a packet of the interrupted context. The first unissued
packet of each stream becomes its resume point, and nothing that has issued is
cancelled. EPC, ESTATUS and ESEQ are written, CAUSE takes bit 31 and the line
number (TVAL is unchanged), IE is cleared, and the handler's first packet, at
IVEC + 4 x line, issues in cycle *T* + 6. The figure holds in every state,
including holds, loops, ``wait`` and the cycle in which ``start_l`` issues. A trap
taken at the end of *T* + 3 or earlier takes precedence, and the line stays
pending.

The entry is ordered after every packet that issued before it. The last of them
issues in the cycle before the line is taken (*T* for a line taken as it rises) and
commits 4 cycles later, after the entry has written its registers. The entry
therefore starts from STATUS as that packet leaves it, with the IE of its ``csrw``
of STATUS or the IE and HANDLER that its ``rti`` restores. ESTATUS takes that
STATUS, and the entry then clears IE and sets HANDLER in it (a trap that halts the
core leaves HANDLER as it is). The packet's commit changes neither STATUS nor a
register that the entry writes (EPC, ESTATUS and ESEQ), its write of IVEC selects
the handler, and its other writes take effect as usual.

The handler runs in tight mode. While a kernel is suspended, ``wait`` completes once
the handler's own vector operations drain, and ``start_l`` or ``vrel`` is a decode
trap. A handler saves EPC, ESTATUS and ESEQ before it sets IE, after which any
enabled pending line can preempt it, whatever its priority. A handler that must not
be preempted by lower lines clears their enables with a ``csrw`` of IRQ_ENABLE that
issues 4 or more cycles before the ``csrw`` that sets IE, because interrupt
acceptance sees IRQ_ENABLE from the commit of that ``csrw``. ``rti`` restores PC,
STATUS and the suspended kernel, which resumes at its saved packet. If the kernel is
no longer resident, the sequencer prefetches it again and holds until it arrives,
and it requests the kernel again after every copy that is refused. A trigger
prefetch that would overwrite a kernel waiting for its copy is dropped, so its entry
is late unless the kernel is made resident again.

An ``rti`` must issue with IE clear as interrupt acceptance sees it, so a handler
that has set IE clears it again with a ``csrw`` that issues 4 or more cycles before
the ``rti``, which itself writes STATUS (section 4.4). This is because a line taken
between the issue and the commit of the ``rti`` writes ESTATUS before the ``rti``
copies it into STATUS, and the new handler would then run with IE set and HANDLER
clear. The clear must also issue before the restore of EPC, ESTATUS and ESEQ, so
that no line is taken once the restore has issued. The reference model reports an
``rti`` issued with IE set as a program error.

``rti`` restores IE and HANDLER from ESTATUS at its commit point, *r* + 4 for an
``rti`` issued in *r*. Its target issues in *r* + 3 and a ``csrr`` of STATUS there
already reads the restored bits, so the restore is never a write in flight for
the packets after the ``rti``. Interrupt acceptance sees the restore from *r* + 4,
and a ``csrw`` of STATUS issued after the ``rti`` overrides it.

The kernel resumes when ESTATUS.MODE is loose and the valid bit of ESEQ is set.
Its resume packet is then due 3 cycles after ``rti``, together with the SU's
target, or 2 cycles after it becomes resident again, and it issues when due
unless it holds on an empty pop, has a decode cause or issue is stopped
(Meilen-VDSP Coupling Control datasheet, section 6.3). SLP0 and SLP1 keep their
state while the kernel is suspended. With ESTATUS.MODE loose and the valid bit
clear, a suspended kernel is dropped, and with ESTATUS.MODE tight it stays
suspended.

An interrupt entry takes ESTATUS from STATUS, a nested one included. A nested
entry from a handler over a suspended kernel therefore writes ESTATUS.MODE
tight, and its ``rti`` leaves that kernel suspended. A nested entry from a
handler that runs a kernel of its own writes ESTATUS.MODE loose and suspends
that kernel into ESEQ, and its ``rti`` resumes it.

A kernel that still runs when the ``rti`` issues keeps running only when
ESTATUS.MODE is loose and the valid bit of ESEQ is clear, and the interrupted
program then continues in loose mode beside it. With ESTATUS.MODE tight, or with
the valid bit set, the ``rti`` ends that kernel. Its packets issued up to and
including the cycle of the ``rti`` complete, and no later packet of it issues. A
packet of it that cannot issue in that cycle, because it holds on an empty pop
or has a decode cause, is discarded and raises no trap. SLP0 and SLP1 keep the
state that the issued packets left. The sequencer then resumes the kernel of
ESEQ as above, or is idle in tight mode. The rule holds for every running
kernel, whether the handler, a trigger at top level or an earlier ``rti``
started it, also in the cycle in which its first or resume packet is due and
while it waits for its copy. A kernel that a trigger claims in the cycle of the
``rti`` or the cycle before is ended before its first packet, and the start is
cancelled (section 7).

A handler whose kernel must run to its end issues ``wait`` before the ``rti``. A
kernel that the handler leaves running holds the interrupted program's
``start_l`` until it ends, makes a trigger that falls due meanwhile late, and
turns an ``ibpf`` over its packets into a KERNEL_OVERWRITE decode trap.

A precise trap that cancels the ``rti`` returns the sequencer to its state before
the ``rti`` and then ends a running kernel as every trap does. A kernel that the
``rti`` resumed from ESEQ beside a running kernel is then not suspended, and the
sequencer is idle in the trap handler.

7 Triggers
==========

``trig.arm`` writes one of 8 trigger entries with a 64-bit time and a kernel
descriptor. An entry is due in the first cycle in which the registered
``i_sys_time`` crosses its time, meaning the previous value is below it and the
current value is at or above it. An entry whose first comparison after arming
already finds the previous value at or above its time is late at once.

A due entry starts only if the core is in loose mode, the sequencer is idle with
nothing in flight, no handler is active, the kernel is resident, no window of
an interrupt, halt, debug halt or decode trap blocks issue in that cycle, and no
trap is taken at its end. The decision
claims the sequencer at once, and the kernel's first packet is due 4 cycles
after the cycle in which ``i_sys_time`` reached the armed value. The start is
cancelled when such a window first blocks issue in the cycle in which the
packet is due (a breakpoint on that first packet included), when a precise trap
is taken at the end of the cycle before it, and when an ``rti`` in the cycle of
the claim or the cycle after it ends the kernel (section 6.2). An
entry that does not start, or whose start is cancelled, records a late event
with its index and time, raises line 31, and is disarmed. Of several entries due
in one cycle, the lowest index starts and the others are late.

A start that is not cancelled is never late. Its first packet issues when due
unless it holds on an empty pop or has a decode cause, and a later ``rti``,
trap, interrupt or halt acts on the kernel as on every running kernel (sections
6.1, 6.2 and 8), also before that packet has issued. The cycles of each case,
and the cycle from which an entry can start after a handler's ``rti``, are given
in the Meilen-VDSP Coupling Control datasheet, section 7.

Note that an on-time start tells nothing of what its kernel later did. A
confirmed start whose kernel a trap or an ``rti`` ends before any packet issued
records no late event, and only ESTATUS.SEQ_BUSY at a trap shows it. A handler
that must not make an entry late issues its ``rti`` 5 or more cycles before the
entry is due, because the decision reads STATUS.HANDLER from the register. The
``rti`` issued in *r* restores it there at the end of *r* + 4, two cycles after
a ``csrr`` of STATUS at the ``rti``'s target already reads it clear.

The literal form of ``trig.arm`` takes the time from its packet's S0 and S1
slot words (Meilen-VDSP Instruction Set, section 4). The cycle rules of arming,
the compare and the late event are given in the Meilen-VDSP Trigger and
Interrupt Unit datasheet, section 4.

8 Reset, Run and Halt
=====================

``i_rst_n`` resets every control register. The core leaves reset halted with PC
at START_PC (0), and both bus ports accept transfers from the first cycle after
reset. Writing 1 to CTRL.RUN starts the core at START_PC. If the APB access
phase of that write is in cycle *E*, the first packet issues in cycle *E* + 3.

The ``halt`` operation stops both streams after its own packet, and no later
packet issues. A halt keeps the sequencer's state, so RUN resumes a running
kernel together with the SU. ``o_halted`` is asserted from cycle *t* + 7, when every operation
in flight has landed, and the delayed-store buffers then drain in idle cycles.
A write of 1 to CTRL.HALT whose access phase is in cycle *H* stops issue from
cycle *H* + 1, and ``o_halted`` is asserted from cycle *H* + 7.
A trap with CTRL.TRAP_HALT set halts in the same way at the trap boundary, with
``o_halted`` from cycle *t* + 7 where *t* is the faulting packet's issue cycle.
