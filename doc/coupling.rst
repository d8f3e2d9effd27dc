===============================
Meilen-VDSP Coupling Control
===============================

1 Design
========

The coupling control lets the SIMD side run from either of two streams. In
tight mode the vector slots of each SU packet go to vector issue. In loose mode
the micro-control sequencer issues kernel packets from the instruction buffer
(I-Buff), and the SU runs scalar packets beside it. The scheme follows the
Start_L and Wait coordination of "FT-Matrix: A Coordination-Aware Architecture
for Signal Processing", section "Dynamic coupling execution". A ``start_l`` hands a kernel to the
sequencer, ``wait`` takes the SIMD side back, and a broadcast queue carries
scalar values from the SU to the kernel.

The control is built from the modules of the following table. ``mvd_couple``
is instantiated once in ``mvd_top`` beside dispatch and trap control.

================  ========================================================================
Module            Contents
================  ========================================================================
``mvd_couple``    mode register, hold and coupling-trap decisions for dispatch, trigger
                  start decision, vector activity window, instances below
``mvd_seq``       sequencer state, its fetch stages SF1, SF2 and SDI, SLP0 and SLP1 (an
                  ``mvd_loop_ctl`` without CSRs), kernel-packet decode (``mvd_decode``),
                  ``bpop`` write pipeline, trigger start confirmation
``mvd_ibuf``      I-Buff data (``mvd_ram_1r1w``, 128 x 256), valid bit and tag per entry,
                  prefetch queue of four requests, resident table of four kernels
``mvd_bcq``       broadcast queue of 16 words with committed and speculative pointers
================  ========================================================================

Fetch gives the prefetch engine an IMEM port of its own, and vector issue
(``mvd_vissue``) takes the sequencer's packet in place of dispatch's. Both
streams pass through the one vector issue register, so every latency of the
Meilen-VDSP Programming Model, section 4.2, holds in both modes. Trap control
(``mvd_csr``) blocks both streams with one signal and takes every boundary for
both.

2 Modes and Coupling Operations
===============================

2.1 Mode changes
----------------

The mode register changes at the end of the issue cycle of the operation that
changes it, so the next SU packet is checked against the new mode. The changes
are listed in the following table, where *t* is the issue cycle.

=======================  ==================  =============================================
Event                    New mode            Notes
=======================  ==================  =============================================
``start_l`` issues       loose from *t* + 1  kernel's first packet due in *t* + 2
``vrel`` issues          loose from *t* + 1  sequencer stays idle
``wait`` issues          tight from *t* + 1  issues only with the SIMD side idle
``rti`` issues           ESTATUS.MODE        resumes, drops or ends a kernel, section 6.3
trap or interrupt entry  tight               at the boundary, for the handler
=======================  ==================  =============================================

A kernel that ends leaves the core in loose mode with the sequencer idle. A
trap that cancels one of these operations enters the handler in tight mode, so
no mode change needs undoing.

2.2 Start_L
-----------

A ``start_l`` in DI holds while the sequencer is running or suspended, while a
trigger start claims the sequencer in the same cycle, or while its kernel is not
resident. It issues in the first cycle *s* in which none of these holds, and
the sequencer presents the kernel's start packet to the I-Buff in that same
cycle, so the first kernel packet is due in *s* + 2. That packet issues when
due unless it holds (section 4.1) or has a decode cause. A boundary or an
``rti`` can suspend or end the kernel before it issues, as for every running
kernel, and an ``rti`` in *s* + 2 that ends the kernel discards the packet when
it cannot issue beside the ``rti`` (section 6.3). A kernel whose last packet
issues in cycle *k* leaves the sequencer idle from *k* + 1, so a held
``start_l`` issues in *k* + 1 at the earliest and the next kernel's first
packet is due in *k* + 3.

While it is held and its kernel is neither resident nor queued, the ``start_l``
presents a prefetch request in every cycle (section 3.2). A ``start_l`` whose
kernel is not resident and overlaps the running or suspended kernel is a
KERNEL_OVERWRITE decode trap, and a ``start_l`` with a suspended kernel is a
HANDLER_COUPLING decode trap.

2.3 Wait and Vrel
-----------------

A ``wait`` holds while the sequencer is running (or claimed by a trigger in the
same cycle) and while a packet with a vector slot issued, from either stream, in
any of the 5 previous cycles. It therefore issues 6 or more cycles after the
last packet with a vector slot and 1 or more cycles after the last kernel
packet. A kernel packet that carries only ``loop`` or ``bpop`` has no vector
slot. A suspended kernel does not hold ``wait``, so in a handler ``wait``
completes once the handler's own vector operations drain.

``vrel`` enters loose mode and is a HANDLER_COUPLING decode trap while a kernel
is suspended.

2.4 Vector-side operations of the SU in loose mode
--------------------------------------------------

In loose mode an SU packet with a vector slot, a ``bpop`` or a ``csrr`` of
BCQ_DATA is a LOOSE_VECTOR decode trap, because the vector side and the queue
head belong to the sequencer. A ``csrw`` of a VAGU register by the SU while a
kernel runs is a program error. When it commits in the same cycle as a kernel
``bpop``, the ``bpop`` takes the VAGU's write port and the ``csrw`` is lost.

3 I-Buff and Prefetch
=====================

3.1 I-Buff
----------

The I-Buff holds 128 packets, direct-mapped by IMEM packet address modulo 128.
Each entry has a valid bit and the tag (address bits [10:7]) in flip-flops, and
the data sits in a 1R1W RAM with one cycle of read latency. The sequencer reads
one entry per cycle. The prefetch engine writes one entry per cycle through the
other port. An AXI write to the IMEM does not update the I-Buff.

3.2 Requests and the queue
--------------------------

Requests come from three sources, served in this order in one cycle:

* dispatch: an ``ibpf`` in its issue cycle, or a held ``start_l`` (section 2.2),
* the sequencer: a resumed kernel that is neither resident nor queued (section 6.3),
* the trigger unit: ``trig_prefetch``, unless the kernel is resident or queued.

A request is accepted in the cycle in which it is presented if the queue held
fewer than four requests at the start of that cycle, counting the one being
copied. A request that finds the queue full is dropped. For an ``ibpf`` this is
a program error, since four requests must not be outstanding when it issues.
The ``start_l``, the sequencer and the trigger unit present their requests
again in later cycles, except that a trigger prefetch is a single pulse.

A request takes a place in the queue from its acceptance to the IMEM read of its
last packet. It counts as queued for longer, from its acceptance to the end of
cycle *g* + 2 of its last packet, when its descriptor enters the resident table
or is refused (section 3.4). This holds for every source. A trigger prefetch
that is dropped at the head (section 3.3) counts as queued up to the end of its
drop cycle. An ``ibpf`` always copies its kernel, even when it is resident, so
that a kernel can be refreshed after an AXI write to the IMEM.

3.3 Copy timing
---------------

The engine copies the requests in order, one packet per cycle, from the start
packet upwards. Packet *p* is read from the IMEM in a cycle *g* in which fetch
does not read the IMEM block of *p* (address bits [10:8]), and it is written
into the I-Buff in *g* + 2. The engine's first read of a request is in the
cycle after its acceptance at the earliest, and the next request follows in the
cycle after the last read of the one before. Fetch reads a block in every cycle
in which F1 presents an address that it has not read before, which is
every cycle of straight-line issue, the cycle of a redirect target and the
first cycle of a hold. While DI holds its packet, F1 keeps its own packet in a
register and reads no further block until DI issues.

A trigger prefetch at the head of the queue that overlaps the running kernel
waits there until that kernel has ended, and it blocks the requests behind it.
It is dropped instead in every cycle in which it is at the head, has read no
packet and overlaps one of the following kernels:

* the suspended kernel, which is suspended up to and including the issue
  cycle *t* of the ``rti`` that resumes it,
* the running kernel while it waits for its copy after ``rti``, from *t* + 1
  (section 6.3), also in cycles in which trap control blocks issue,
* the kernel of a ``start_l`` that holds in DI while that kernel is not
  resident (section 2.2), only in cycles in which trap control does not block
  issue.

Each of these kernels needs a copy of its own, which would queue behind the
waiting prefetch, and neither could move again. A request accepted in cycle *c*
is at the head from *c* + 1 at the earliest, so a prefetch accepted into an
empty queue in *c* can be dropped in *c* + 1 and not in *c*. A prefetch dropped
in cycle *c* reads no packet in *c* and leaves the queue at the end of *c*, so
the request behind it is at the head in *c* + 1. Its trigger entry is late when
it falls due, unless the kernel has been made resident again. A prefetch that
has read a packet is never dropped. The invariant that no request waits at the
head on a kernel that waits for its copy is given in section 3.5.

3.4 Resident table
------------------

The table holds up to four descriptors, oldest first. A descriptor enters the
table at the end of cycle *g* + 2 of its last packet, so it is resident from
*g* + 3. It is refused instead when another request that overlaps it counts as
queued in cycle *g* + 2 (section 3.2) or is accepted in that cycle. Such a
request can be waiting, being copied, dropped at the head in that cycle, or have
all of its packets read with one still on its way into the I-Buff. A refused
kernel becomes resident only through a later copy of its own. When a request is
accepted, every table entry that it overlaps leaves at the end of that cycle.
Two kernels overlap when they share an I-Buff entry, counted modulo 128.

In cycle *g* + 2 the entries that leave by overlap with a request accepted in
that cycle are removed first. The entering descriptor then takes a free place,
and only when the four remaining entries fill the table does the oldest of them
leave. An entry that leaves by overlap in the landing cycle therefore makes
room, and the oldest entry stays. A refused descriptor removes no entry.

As an example, a kernel K (start 0x106, 3 packets) is read in cycles 2 to 4,
and an ``ibpf`` of (0x106, 1 packet) is accepted in cycle 4 and read in cycle 5.
In cycle 6 the last packet of K lands while the ``ibpf`` still counts as
queued, so K is refused and is not resident in cycle 7 or later. The descriptor
(0x106, 1) enters the table at the end of cycle 7.

A kernel is resident when a table entry holds exactly its descriptor, start
and count. A held ``start_l`` whose last packet is read in cycle *g* therefore
issues in *g* + 3 at the earliest, and its first packet is due in *g* + 5.

3.5 Progress
------------

No request waits at the head of the queue on a kernel that itself waits for a
copy. The head waits only on the running kernel while that kernel does not wait
for its copy (section 3.3), and such a kernel ends without help from the engine.

A stall cycle is a cycle in which the engine presents a read and fetch reads the
IMEM block of that packet, so the read is not granted. Every other cycle is a
free cycle. In a free cycle with a request at the head that does not wait, the
engine reads a packet or drops the head. A kernel waits for its copy in the
cycles listed in the following table.

=================  ==============================================================
Kernel             Waits for its copy
=================  ==============================================================
held ``start_l``   the ``start_l`` holds in DI and its kernel is not resident,
                   while the sequencer is idle and no trigger start claims it
resumed kernel     from *t* + 1 of the ``rti`` (section 6.3) to the cycle before
                   the first cycle in which the kernel is resident, or up to
                   the cycle of a boundary or an ``rti`` that suspends or ends
                   it first
=================  ==============================================================

With *Q* = 4 places in the queue and *M* = 128 packets in the largest request,
such a kernel waits in at most *B* = (*Q* + 2) *M* + *Q* + 6 = 778 free cycles
of one unbroken stretch of its wait. A stretch ends in every cycle in which trap
control blocks issue (an interrupt, debug halt or trap), an ``ibpf`` or trigger
prefetch is accepted, or a trigger start claims the sequencer, and the count
begins again at zero in the next cycle of the wait. The bound allows for the *Q*
requests queued when the stretch begins, one ``start_l`` request, a first copy
of the kernel that is refused and a second one, *Q* dropped heads, and 3 cycles
without a read for each copy of the kernel. A held ``start_l`` issues in the
first cycle in which its kernel is resident. Its first packet is due 2 cycles
after that cycle, and so is the next packet of a resumed kernel (sections 2.2
and 6.3).

4 Sequencer
===========

4.1 Stages
----------

The sequencer has three stages like fetch. SF1 presents an I-Buff address, SF2
receives the packet and SDI decodes and issues it. SF1 starts at the kernel's
start packet in the claim cycle itself and steps through the kernel with SLP0
and SLP1 applied, and it stops after presenting the last packet when no loop
branches back from it. A kernel packet in SDI holds on an empty pop and while
trap control blocks issue. SF1 repeats its access during a hold, and a skid
register keeps the SF2 packet, so a hold ends without a bubble.

The sequencer states are listed in the following table.

=========  ==========================================================================
State      Meaning
=========  ==========================================================================
idle       no kernel
running    a kernel claimed by ``start_l``, a trigger or ``rti``, including its holds
           and the wait for a re-prefetch (STATUS.SEQ_BUSY)
suspended  a kernel interrupted at a boundary, kept for ``rti`` (STATUS.SUSPENDED)
=========  ==========================================================================

4.2 Kernel packets
------------------

A kernel packet is checked by the decode of an SU packet and by the rules
below, and a failure is a decode trap with the lowest cause code. ILLEGAL is
raised when

* S0, S1 or SLS is not NOP,
* the CTL slot holds an operation other than ``loop`` with an immediate count
  or ``bpop``, or either carries a predicate other than p0,
* V0 or V1 holds ``vmov.s`` or ``vred``.

HALF_CONFLICT, MMRF_DOUBLE and ACC_DOUBLE apply as in an SU packet. A pop of
an empty queue holds the sequencer instead of trapping. The register count of
``loop`` is not available to a kernel, because the CTL read ports belong to the
SU.

4.3 Operands and bpop
---------------------

A ``.vs`` operand of a kernel packet is read in its issue cycle through the V0
and V1 SRF read ports of dispatch, which SU packets leave unused in loose mode.
The read sees the SRF with the bypass of an SU packet issued in the same cycle,
so the scalar latencies of section 4.2 of the programming model hold between
the SU and the kernel.

A ``bpop`` writes the popped word to VA_ADDR[va] as a CSR write, speculatively
at age 1 and committed at age 4, so it has the latency of a VAGU register write
and a kill undoes it. It is logged as a C event of VA_ADDR.

4.4 Kernel end
--------------

A kernel ends when its last packet (start + count - 1) issues and no sequencer
loop branches back from it. The loops SLP0 and SLP1 follow the rules of LP0 and
LP1, including the two program rules of the programming model, section 4.5: a
``loop`` must not rewrite an active loop whose END lies in the next two
packets. A loop must lie inside its kernel.

5 Broadcast Queue
=================

The queue holds 16 words. A ``bpush`` (S1) and a ``csrw`` of BCQ_DATA (CTL) push
at their commit point *t* + 4, in that order when one packet has both. A push is
forwarded, so a pop issued in the commit cycle already takes the word. A pop
takes the head at the issue of the popping packet, and the pops of one packet
take successive words in the order CTL (``bpop`` or ``csrr`` of BCQ_DATA), V0,
V1. A ``csrr`` of BCQ_DATA returns the head and pops it, and a ``csrr`` of
BCQ_COUNT returns the words present for a pop at the start of its issue cycle,
with a push that commits in that cycle and without the pops of that cycle.

The pointers and counts are listed in the following table.

===============  ===================================================================
Count            Meaning
===============  ===================================================================
present          words pushed at commit, less the pops issued (BCQ_COUNT)
fill             present plus the pushes issued and not yet committed
committed        words pushed, less the pops committed at age 4
===============  ===================================================================

A packet whose pops exceed the present count holds the sequencer in loose mode
and is a BCQ_EMPTY decode trap in tight mode. A packet whose pushes would raise
the fill count above 16 holds the SU. A kill restores the head and the present
and fill counts from the committed copy, so the pops and pushes of cancelled
packets are undone.

6 Traps, Interrupts and Rti
===========================

6.1 Holds and coupling traps
----------------------------

The SU is held by ``start_l``, ``wait`` and a full push, and the sequencer by
an empty pop and by the re-prefetch after ``rti``. The coupling trap is raised
as a decode trap of the SU packet in DI in the first cycle in which one of the
conditions of the following table holds.

=====================================  =============================================
SU held on                             Sequencer
=====================================  =============================================
``start_l`` or ``wait``                held on a pop that no push in flight can
                                       serve (pops above the fill count)
a full push                            idle or suspended, and not (loose mode, idle
                                       and ``trig_armed``)
=====================================  =============================================

A pop that a push already issued will serve is not a deadlock, so the trap
waits until that push has committed and the pop has either issued or still
lacks words.

6.2 Trap entry
--------------

A trap is taken at the end of *t* + 3 for a packet of either stream. The kill in
*t* + 4 cancels every packet of both streams issued in *t* to *t* + 4. For a
kernel packet this includes the SU packet of the same cycle, which is younger
by convention, and EPC names the SU's next unissued packet of cycle *t*, which
is that SU packet when one issued. Of an SU trap and a kernel trap in one cycle
the SU trap is taken. ESTATUS.MODE takes the mode in which the faulting packet
issued. A trap ends the running kernel, so the sequencer is idle in the handler
and the core is in tight mode, with or without CTRL.TRAP_HALT. A suspended
kernel stays suspended. A debug or ``halt`` boundary keeps the sequencer's
state, and RUN resumes both streams.

6.3 Interrupt entry and rti
---------------------------

An interrupt request blocks both streams from its first cycle *T* + 1, and the
entry is taken at the end of *T* + 3 with the handler's first packet in *T* + 6,
whatever either stream was doing. At the entry the running kernel is suspended
at its next unissued packet, which is its start packet if ``start_l`` issued
in *T* or *T* + 1. ESEQ takes the resume packet, the valid bit and the
descriptor of the running or suspended kernel, or 0 when there is none. The
entry is logged as a T event with cause 0x20 plus the line, EPC as its PC and
ESEQ as its TVAL, and ``o_irq_ack`` with ``o_irq_ack_line`` names the line. A
trap taken at the end of *T* + 3 or earlier takes precedence, and the line stays
pending.

``rti`` restores MODE from ESTATUS in its issue cycle *t*. With ESTATUS.MODE
loose and the ESEQ valid bit set, the sequencer resumes the ESEQ kernel at the
ESEQ packet, keeping SLP0 and SLP1 as the suspension left them. For a kernel
that is resident in *t* + 1 the resume packet is due in *t* + 3, together with
the SU's first packet after ``rti``. Otherwise the sequencer presents a request
for the kernel in *t* + 1 and in every later cycle in which the kernel is
neither resident nor queued, as a held ``start_l`` does. Unlike the ``start_l``,
it does so also in cycles in which trap control blocks issue, up to the end of
*T* + 3 of an interrupt entry that suspends the kernel again. A copy that is
refused (section 3.4) is therefore requested again in cycle *g* + 3 of its last
packet. The resume packet is then due 2 cycles after the first cycle in which
the kernel is resident, which is *g* + 5 for a copy whose last packet is read in
*g*. A due resume packet issues unless it holds (section 4.1) or has a decode
cause. With ESTATUS.MODE loose and the valid bit clear, a suspended kernel is
dropped. With ESTATUS.MODE tight, as after a nested entry from a handler that
runs no kernel of its own, a suspended kernel stays suspended.

A kernel can still be running when the ``rti`` issues, one that the handler
started, one that an earlier ``rti`` resumed or, at top level, one that a
trigger started. A kernel that a trigger claims in the cycle of the ``rti``
counts as running. The sequencer's action for each ESTATUS.MODE and ESEQ valid
bit is listed in the following table, where the sequencer holds either a
running kernel or a suspended one, never both.

============  =========  ================================  ==============================
MODE          Valid bit  Suspended kernel or none          Running kernel
============  =========  ================================  ==============================
loose         set        the ESEQ kernel resumes           ended, and the ESEQ kernel
                                                           resumes
loose         clear      a suspended kernel is dropped     keeps running
tight         either     a suspended kernel stays          ended
                         suspended
============  =========  ================================  ==============================

An ended kernel's packet in SDI issues in *t* if it can, the fetch stages are
cleared at the end of *t*, and no packet of that kernel issues from *t* + 1.
A packet in SDI that cannot issue in *t*, because it holds on an empty pop or
has a decode cause, is discarded with the kernel and raises no decode trap.
SLP0 and SLP1 keep the state that the issued packets left. The ESEQ kernel
then resumes with the timing above. This holds also in the cycle in which a
first packet or a resume packet is due (sections 2.2 and 7). A trigger start
whose kernel the ``rti`` ends before its first packet is due is cancelled
(section 7).

An ``rti`` that ends a resumed kernel while that kernel waits for its copy
stops its requests after *t*. A request that was accepted stays in the queue
and is copied, and the kernel becomes resident unless the copy is refused
(section 3.4). The wait of section 3.5 ends with *t*, and CNT_HOLD_REFILL,
which counts the cycles of that wait, counts *t* as its last (Meilen-VDSP
Interface, section 2.6).

The sequencer keeps its state from before the ``rti`` until the ``rti`` commits
in *t* + 4. A trap that cancels the ``rti`` returns the sequencer to that state
and then acts as every trap does (section 6.2), so a suspended kernel stays
suspended and a running kernel, which the ``rti`` had ended, ends. A kernel that
the ``rti`` resumed from ESEQ beside a running kernel is then not suspended, and
the sequencer is idle in the trap handler. Every trap boundary up to the commit
cancels the ``rti``. After an ``rti`` that resumes, drops or ends a kernel no
packet of either stream issues in *t* + 1 or *t* + 2, and the discarded packet
of *t* raises no trap, so the boundary of a younger packet comes no earlier than
*t* + 6.

A handler nests once it has saved EPC, ESTATUS and ESEQ and set IE. A nested
entry writes ESEQ and ESTATUS as every interrupt entry does, so ESTATUS.MODE
takes the mode of STATUS. The mode is tight in a handler over a suspended
kernel, whose nested ``rti`` leaves that kernel suspended. It is loose in a
handler that runs a kernel of its own, which the nested entry suspends into ESEQ
and the nested ``rti`` resumes.

7 Trigger Starts
================

The trigger unit presents ``trig_req`` in its decision cycle *D*. ``start_ok``
is combinational in *D* and true when all of the following hold:

* the core is in loose mode with the sequencer idle,
* no packet with a vector slot issued in the 5 previous cycles,
* STATUS.HANDLER is clear in the register,
* the kernel is resident,
* trap control blocks no issue in *D* and takes no trap boundary at its end.

HANDLER is read from the register, not as a ``csrr`` sees it. An ``rti``
issued in *r* restores HANDLER at the end of its commit cycle *r* + 4, so after
a handler's ``rti`` a due entry is refused up to *r* + 4 and can start from
*r* + 5. Trap control blocks issue in the three cycles that end with the
boundary of an interrupt, a ``halt``, a debug halt (breakpoints and watchpoints
included) or a decode trap, and while the core is halted or starting
(Meilen-VDSP Front End datasheet, sections 4.1 and 4.3). A precise trap opens
no window, so only its boundary acts on a start.

An accepted start claims the sequencer in *D*, so a ``start_l`` or ``wait`` in
DI holds, and KSTART is traced. The first packet is due in *D* + 2, when the
coupling control closes the start with ``trig_rsp.started`` (confirmed) or
``trig_rsp.cancelled``, never both and in no other cycle. The outcome of a due
entry for each cause, the cycle of that outcome, the late event and the trace
packets are listed in the following table. A refused or cancelled entry is late,
and the trigger unit records the late event at the end of the cycle that the
table gives (Meilen-VDSP Trigger and Interrupt Unit datasheet, section 4.3).

===============================  =========  ==========  ==========  ===============================
Cause                            Cycle      Outcome     Late event  Trace
===============================  =========  ==========  ==========  ===============================
a ``start_ok`` condition fails,  *D*        refused     end of *D*  none
among them a window whose
boundary is at the end of *D*
to *D* + 2 and a precise trap
boundary at the end of *D*
a precise trap boundary at the   *D* + 2    cancelled   end of      KSTART, then ENTRY (*k_pos* 0,
end of *D* + 1                                          *D* + 2     *k_drop* 0)
an ``rti`` in *D* or *D* + 1     *D* + 2    cancelled   end of      KSTART, then RETURN that ends
that ends the claimed kernel                            *D* + 2     the kernel
a window whose boundary is at    *D* + 2    cancelled   end of      KSTART, KDROP in *D* + 2, then
the end of *D* + 3 or *D* + 4                           *D* + 2     ENTRY or HALT (*k_run* 0)
none of these                    *D* + 2    confirmed   none        KSTART
===============================  =========  ==========  ==========  ===============================

When several causes apply to one start, the first row of the table that applies
gives the outcome. A precise trap at the end of *D* + 1 comes before an
``rti``, and an ``rti`` before a window, so KDROP is sent only for a cancel by
a window. For example, an ``rti`` in *D* + 1
that ends the kernel beside a halt window that blocks *D* + 2 gives KSTART,
RETURN and HALT, and no KDROP.

An SU decode trap in cycle *t* has its boundary at the end of *t* + 3, so one
in *D* - 1 refuses the start and one in *D* or *D* + 1 cancels it. A breakpoint
on the first packet matches in *D* + 2 and cancels the start, also when the
packet would hold. The core then halts with the sequencer idle, so RUN resumes
the SU alone and the kernel never runs. When a precise trap closes such a
window at the end of *D* + 2, its ENTRY ends the kernel and no KDROP is sent.

A cancel by a window returns the sequencer to idle at the end of *D* + 2. After
a cancel by a precise trap or an ``rti`` the sequencer is as the trap or the
``rti`` left it, idle or running the ESEQ kernel. The first packet does not
issue in the kill cycle *D* + 2 of a precise trap at the end of *D* + 1. An
``rti`` that keeps the claimed kernel running leaves the start to complete.

A confirmed start is never late, whatever later happens to its kernel. Its
first packet issues in *D* + 2 unless it holds on an empty pop or has a decode
cause, and the kernel is then treated as every running kernel, also while that
packet holds:

* An ``rti`` in *D* + 2 or later that ends the kernel discards a first packet
  that holds or has a decode cause, and no trap is raised (section 6.3).
* A precise trap whose boundary is at the end of *D* + 2 or later, or a decode
  trap whose boundary is at the end of *D* + 5 or later, ends the kernel
  (section 6.2). A first packet that still holds never issues. An SU decode
  trap in *D* + 2 lets the first packet issue beside it.
* An interrupt, ``halt`` or debug halt whose boundary is at the end of *D* + 5
  or later suspends or halts the kernel, at its start packet while that packet
  holds. ESEQ then holds the start packet with the valid bit set, or HALT has
  *k_run* set and *k_next* at the start packet, and ``rti`` or RUN resumes the
  kernel there.

At a precise trap ESTATUS.SEQ_BUSY shows a confirmed trigger start, also while
its first packet holds, because a claim is not a change of a packet. It never
shows a start that is late. This holds for a start that the trap itself cancels
at the end of *D* + 1, for one that a window cancels in the cycle of the
boundary, and for one that an ``rti`` cancelled when the trap then cancels that
``rti``. The late event stands in the last case, because the trap restores the
sequencer but not the trigger entry.

8 Ports
=======

The ports of ``mvd_couple`` are listed in the following table.

==============================  ===  ===================  ==============================================
Port                            Dir  Type                 Description
==============================  ===  ===================  ==============================================
``i_clk``, ``i_rst_n``          in   logic                clock, reset
``i_di_clean``                  in   logic                DI packet eligible, no decode cause up to 6
``i_op_*``                      in   logic                ``start_l``, ``wait``, ``vrel``, ``ibpf``,
                                                          ``rti`` in DI with a true predicate
``i_di_kernel``                 in   ``kdesc_t``          descriptor field of the DI packet
``i_di_pushes``, ``i_di_pops``  in   2, 3 bits            pushes and pops of the DI packet
``i_su_issue``                  in   logic                SU packet issues
``i_su_vec_issue``              in   logic                SU packet with a vector slot issues
``i_su_dec_trap``               in   logic                decode trap of the DI packet, any cause
``o_loose``                     out  logic                mode (STATUS.MODE, APB STATUS.MODE)
``o_hold``                      out  logic                SU hold for ``start_l``, ``wait``, full push
``o_bcq_short``                 out  logic                DI pops exceed the present count
``o_coupling_trap``             out  logic                COUPLING for the DI packet
``o_overwrite_trap``            out  logic                KERNEL_OVERWRITE for the DI packet
``o_handler_trap``              out  logic                HANDLER_COUPLING for the DI packet
``o_bcq_word[4]``               out  32 bits              queue words from the head
``o_seq_rd_idx[2]``             out  6 bits               SRF index of the V0 and V1 ``.vs`` operands
``i_seq_rd_data[2]``            in   32 bits              their data from ports 2 and 3
``i_va_half``, ``i_mcfg``       in   see dispatch         decode inputs of kernel packets
``i_bpush_valid``, ``_data``    in   logic, 32 bits       ``bpush`` at commit
``i_csr_wr``                    in   ``csr_wr_t``         ``csrw`` at commit (BCQ_DATA push)
``i_csr_rd_addr``               in   ``csr_addr_t``       CSR read number
``o_csr_rd_data``               out  32 bits              BCQ_COUNT and BCQ_DATA
``i_block``                     in   logic                trap control blocks issue
``i_flush``, ``i_suspend``      in   logic                trap and interrupt boundary
``i_kill``, ``i_rti_commit``    in   logic                kill pulse, ``rti`` at age 4
``i_handler``                   in   logic                STATUS.HANDLER
``i_estatus_mode``, ``i_eseq``  in   logic, 30 bits       ESTATUS.MODE and ESEQ for ``rti``
``o_seq_dec_trap_*``            out  valid, cause         decode trap of the SDI kernel packet
``o_running``, ``o_suspended``  out  logic                STATUS.SEQ_BUSY and STATUS.SUSPENDED
``o_seq_change``                out  logic                ``start_l``, resume, drop or kernel end
                                                          issues, for ESTATUS at a precise trap
``o_eseq_now``                  out  30 bits              ESEQ value for an interrupt entry
``o_seq_vec``                   out  ``vec_issue_t``      kernel packet to vector issue, stream 1
``o_bpop_wr_spec``, ``_wr``     out  ``csr_wr_t``         ``bpop`` at age 1 and age 4
``o_trace_issue``               out  ``trace_issue_t``    ``trace_issue[1]``
``o_imem_*``, ``i_imem_*``      --   see fetch            prefetch port of ``mvd_fetch``
``i_trig_req``                  in   ``trig_req_t``       due trigger entry in *D*
``o_trig_rsp``                  out  ``trig_rsp_t``       ``start_ok``, ``started``, ``cancelled``
``i_trig_armed``                in   logic                an entry is armed
``i_trig_prefetch``             in   ``trig_req_t``       prefetch pulse of an armed entry
``o_hold_cause``                out  6 bits               hold causes for the counters
==============================  ===  ===================  ==============================================

The prefetch port of ``mvd_fetch`` is listed in the following table.

================  ===  ==========  ===============================================
Port              Dir  Type        Description
================  ===  ==========  ===============================================
``i_pf_valid``    in   logic       the engine asks for packet ``i_pf_pc``
``i_pf_pc``       in   ``pc_t``    packet address
``o_pf_grant``    out  logic       granted when F1 does not read that block
``o_pf_rvalid``   out  logic       registered data, 2 cycles after the grant
``o_pf_rdata``    out  256 bits    packet
================  ===  ==========  ===============================================

9 Verification
==============

The checks of the coupling control are listed in the following table.

===============================  ==================================================================
Check                            Content
===============================  ==================================================================
``make prove`` (couple_order,    bounded proofs of the front end and coupling control: every SU
couple_resume)                   packet and every kernel packet issues once and in order across
                                 ``start_l``, ``wait``, ``vrel``, ``ibpf``, loops, the queue,
                                 trigger starts, interrupts and ``rti``, a resumed kernel at the
                                 ESEQ packet, with ``start_l`` to first kernel packet 2 cycles and
                                 interrupt entry to handler 3 cycles
``make test``, coupling list     programs of the coupling, interrupt and queue cases against the
                                 reference model
``mvd_issue_order_check``        the proof's property as concurrent assertions, bound into
                                 ``mvd_top`` in every top-level simulation: kernel packets in
                                 order from the claim up to a kernel's first sequencer loop or a
                                 write of ESEQ, the resume packet after ``rti``, a claim to its
                                 first packet 2 cycles unless that packet holds, is blocked or
                                 traps, or a trap boundary or an ``rti`` ends the kernel by then,
                                 and the SU's return to EPC unless EPC was written
``unit_couple``                  the coupling control alone against a reference of sections 3 to 6
                                 (prefetch addresses and residency every cycle, kernel order,
                                 queue words, suspend and resume), three seeds
``test-unit_fe``                 front end with the coupling control in tight mode
``make prove`` (couple_copy)     unbounded proof on the I-Buff alone, with free request sources and
                                 sequencer state: no request at the head waits on a kernel that
                                 waits for its copy (section 3.5)
``make prove``                   bounded proof, depth 33, same harness: a held ``start_l`` or a
(couple_copy_wait)               resumed kernel waits for its copy in at most *B* free cycles
``make prove``                   bounded proof, depth 34, on the coupling control alone under free
(couple_progress)                dispatch, trap control, fetch and triggers: the same bound, and a
                                 held ``start_l`` or resumed kernel that has its copy issues
``make prove``                   cover: waits of 8 free cycles (I-Buff harness) and of 4 free
(couple_copy_cover,              cycles (coupling harness) are reached for both kinds of kernel
couple_progress_cover)
``mvd_couple`` assertions        in every simulation: the head of the queue waits only on a
                                 running kernel that has its copy (``a_head_waits_on_running``),
                                 and a stretch of a wait lasts at most *B* = 778 free cycles
                                 (``a_copy_progress``)
``mvd_seq`` assertions           in every simulation: a resumed kernel issues its packet 2 cycles
                                 after it becomes resident unless the packet holds, has a decode
                                 cause, is blocked, or is discarded by an ``rti`` of that cycle
                                 (``a_resume_after_copy``), a kernel
                                 that an ``rti`` ends issues nothing after the ``rti``'s cycle
                                 (``a_rti_ends_kernel``), a trigger start is confirmed only with
                                 its first packet in SDI (``a_started_with_first_packet``), and
                                 a trap boundary that restores the sequencer's state from before
                                 an ``rti`` cancels that ``rti`` (``a_restore_cancels_rti``)
===============================  ==================================================================

``couple_order`` covers every program of a 16-packet IMEM whose packet kinds
the solver chooses, and ``couple_resume`` a program of fixed shape that reaches a
kernel's suspension and resume. No packet of either program writes ESEQ, which
the harness asserts, so a resumed kernel starts at the packet after the last one
issued. Their assumptions, depths and the two issues that they found are given
in the Verification document, section Proofs.
``couple_order`` also checks the invariant of the head of the queue over any
program to its depth of 11.

The harnesses of ``couple_copy`` and ``couple_progress`` take kernels of 1 or 2
packets that start in the first eight I-Buff entries, so that requests overlap
often, and they check *B* with *M* = 2, which is 22 free cycles. The bound for
*M* = 128 is checked only by ``a_copy_progress`` in simulation. The coupling
harness leaves out traps, nested interrupts and debug halts, and it reads every
kernel packet as a NOP packet. At the depths given, a wait that begins over a
full queue can run past the bound in the I-Buff harness for both kinds of
kernel, and in the coupling harness for a held ``start_l``. A resumed kernel of
the coupling harness needs about 15 cycles for its claim, suspension and ``rti``
before its wait begins, so that proof covers only the start of its wait.

10 Known Limitations
====================

The following behaviour is known and not yet covered by the design:

* A ``loop`` with a register count is illegal in a kernel packet.
* A breakpoint on the first packet of a triggered kernel makes its entry late,
  and the kernel never runs (section 7).
* An ``ibpf`` that finds four requests queued is dropped without a trap.
* A trigger prefetch that overlaps the running kernel blocks the requests
  behind it until that kernel ends.
* The bound of section 3.5 limits one stretch of a wait for a copy, not the
  whole wait. Trigger starts, ``ibpf`` requests and trigger prefetches,
  including those of triggers armed over the APB, can delay a held ``start_l``
  or a resumed kernel without bound, because every such request can be copied
  ahead of the kernel or refuse its copy.
