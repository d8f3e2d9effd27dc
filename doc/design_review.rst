=================================
Meilen-VDSP Design Review Record
=================================

1 Scope
=======

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
the faults below, each with its failing case. A second reading of the plan added
the cases of section 3. The fused operations and the instruction-trace encoder,
added after the release, had the same review of their plan and then a review of
their specification, given in sections 8 and 9. Each row gives the fix now in
the specification and the test or run that covers it.

2 First Review
==============

The findings of the first review are listed in the following table.

===  ==============================================  ========  ==================================================  ==================================
#    Failing case                                    Severity  Fix or outcome                                      Coverage
===  ==============================================  ========  ==================================================  ==================================
1    A store commits to a single-port memory in the  high      Delayed-store buffer per memory, written in the     ``scalar_st_ld``,
     cycle in which a load of the next packet reads            next store's slot or an idle slot, with load        ``vmem_store_load``
     it, and the core may not stall.                           merge. Loads and stores use the port at one
                                                               pipeline offset.
2    A trigger falls due while the SU issues vector  high      A trigger starts only in loose mode with the        refusal and late event in
     slots in tight mode, so two packets claim                 sequencer idle, nothing in flight and no handler    ``unit_tiu_s1``;
     vector issue.                                             active, else it is late.                            ``trig_tight_late``
3    An interrupt between a load and a reader of     high      In-flight rule, reported by the model. The          in-flight check of every program
     the old value changes what the reader sees                interrupted streams stop issuing from the cycle     test; ``irq_startl_window``,
     after ``rti``.                                            after the line is sampled, so every result lands    ``rand_irqlat``
                                                               before the handler.
4    The scalar demap reads vector memory that the   high      The SU reaches only DMEM, in two halves. The DMA    ``unit_dma_s1`` (VMEM and DMEM
     FFT keeps busy, so the chained pair takes                 moves blocks between VMEM and DMEM in idle cycles   pairs, random grants); ``rx_chain``
     about 1.7 times the longer kernel.                        (built).                                            and ``make rx-chain``
5    Producers of different latency meet on one SRF  medium    One SRF write port per producer. Every MMRF write   ``vec_mixed_latency``,
     or MMRF write port.                                       lands at issue + 6, and two MMRF writes in one      ``unit_su_s1``,
                                                               packet trap.                                        ``mmrf_trap_double_vv``,
                                                                                                                   ``mmrf_trap_double_load``
6    A kernel's parity trap lands after the          high      Traps of the interrupted context are raised by the  ``irq_parity_tight``,
     handler's first packets and cancels them, or              end of *t* + 3, before the handler issues, and      ``irq_parity_loose``
     skips the faulting packet.                                take precedence.
7    ``start_l`` and an empty pop, or a full push    high      Coupling trap when neither side can move.           ``couple_trap_deadlock_startl``,
     with nothing to pop, hang the core.                       ``start_l`` and ``vrel`` in a handler with a        ``couple_trap_deadlock_wait``,
                                                               suspended kernel trap.                              ``couple_trap_full_*``,
                                                                                                                   ``couple_trap_handler_*``
8    ``i_sys_time`` holds or steps by more than      medium    An entry is due on a crossing, and an entry         ``unit_tiu_s1`` at the unit;
     one, so an entry armed just after its time                already past at its first comparison is late.       ``trig_time_steps``
     starts late silently.
9    The FFT's use of both halves leaves the DMA no  high      Per-half slot budget, FFT scheduled at about 1.45   ``unit_dma_s1`` (line joins, one
     slots.                                                    accesses per cycle. The DMA joins beats into whole  beat a cycle each way);
                                                               64-byte lines (built).                              ``fft4096``
10   One block floating point shift for both         medium    Two scale registers, one per layer, with one        ``vec_bfly``; ``fft4096``, SQNR
     radix-2 layers misses 60 dB SQNR on some                  rounding.                                           over 30 seeds
     seeds.
11   ``start_l`` of a kernel that is not resident    medium    ``start_l`` holds at issue until the kernel is      ``couple_startl_resident``,
     cannot issue its first packet 2 cycles later.             resident.                                           ``couple_startl_partial``,
                                                                                                                   ``couple_startl_absent``
===  ==============================================  ========  ==================================================  ==================================

Four further leads were settled without a worked case. A single set of shadow
registers under nesting is safe because entry clears IE. A handler's prefetch
over a suspended kernel traps, and ``rti`` prefetches a kernel that is no longer
resident. Stale AXI responses after a reset are excluded because the SoC resets
its interconnect with the core.

3 Second Review
===============

The cases of the second reading are listed in the following table.

===  ==============================================  ========  ==================================================  ==================================
#    Failing case                                    Severity  Fix or outcome                                      Coverage
===  ==============================================  ========  ==================================================  ==================================
1    With an accumulator latency of 4 and four       high      The accumulate stage feeds back its own sum, so     ``vec_cmac``, ``unit_lane16_s1``
     accumulators, at most one ``vcmac`` per lane              ``vcmac`` may follow ``vcmac`` on one accumulator
     issues per cycle, which halves the MAC rate.              in the next cycle. The chain is exempt from the
                                                               in-flight rule.
2    A prefetch accepted before ``start_l``          high      Accepting a prefetch removes every completed        ``couple_prefetch_overlap``
     overwrites a resident kernel while it runs.               descriptor whose entries it will overwrite.
3    An interrupt between a template write or        medium    Templates and the MMRF configuration are in the     ``shuf_rewrite_4``,
     ``mcfg`` and a use within its latency changes             in-flight rule, so such a use is a program error    ``shuf_rewrite_3``,
     the result.                                               that the model reports.                             ``mmrf_mcfg_6``, ``mmrf_mcfg_5``
4    A handler that broadcasts takes the suspended   medium    BCQ_COUNT and BCQ_DATA let a handler save, empty    ``irq_bcq_save``
     kernel's queue words.                                     and refill the queue.
5    A full push traps as a deadlock although an     medium    A full push in loose mode with the sequencer idle   ``trig_push_held``
     armed trigger would start a kernel that drains            is held while any trigger entry is armed.
     the queue.
===  ==============================================  ========  ==================================================  ==================================

4 Debug Review
==============

The debug features (halt, step, breakpoints, watchpoints and their cause
register) were specified after the other units had been built, so their text
had the same review. Its cases are listed in the following table.

===  ==============================================  ========  ==================================================  ==================================
#    Failing case                                    Severity  Fix or outcome                                      Coverage
===  ==============================================  ========  ==================================================  ==================================
1    A step that never issues (a push to a full      high      RUN and STEP take effect only while halted, HALT    ``dbg_step_loose``,
     queue held by an armed trigger) cannot be                 only while the core runs, judged by STATUS.HALTED   ``dbg_err_read_running``,
     ended, because HALT was said to have no                   in the write cycle.                                 ``rand_dbg_*``
     effect while the core runs.
2    START_PC after a kernel decode trap with        high      START_PC takes the PC that the trap reports, its    ``couple_trap_kernel_illegal``,
     TRAP_HALT was given as the kernel packet, so              EPC, in both documents.                             ``dbg_step_precise``
     RUN would run kernel code on the SU.
3    A breakpoint in the cycle of an interrupt       medium    A window counts from the cycle after its request.   ``dbg_bp_irq``, ``dbg_bp_decode``,
     request, a HALT or its own packet's decode                A breakpoint wins over an interrupt request of its  ``dbg_bp_two``
     trap has no defined outcome.                              cycle, and its packet raises no decode trap.
4    Debug requests and interrupts meeting in one    medium    A HALT, STEP or watchpoint request in an interrupt  ``dbg_halt_irq``,
     window, and an interrupt pending at RUN, have             window turns it into a debug halt with the same     ``dbg_halt_irq_late``,
     no timing.                                                boundary and the line stays pending. A line         ``dbg_wp_irq``, ``dbg_wp_irq_late``,
                                                               pending at RUN is taken as if it rose in *E* + 1.   ``dbg_step_irq``
5    A debug request in a decode-trap window, or     medium    The request is raised again in the cycle after the  ``dbg_trap_meet``,
     one whose window a precise trap closes, has no            trap is taken. A breakpoint request is dropped.     ``dbg_step_trap``
     request cycle.
6    A watchpoint fires for a packet that a trap     medium    A packet cancelled by any precise trap raises no    ``dbg_wp_trap``, ``unit_dbg_s1``
     of the other stream's packet of the same                  request.
     cycle cancels.
7    "Whatever the predicate" contradicts a scalar   medium    A scalar access with a false predicate never        ``dbg_wp_dmem``
     load whose predicate is false.                            matches. The vector predicate is ignored.
8    A DBG_CAUSE bit readable in its request cycle   medium    Bits are set at the end of the request cycle, and   ``dbg_wp_timing``, ``unit_dbg_s1``
     puts the VMEM parity check on the APB read                a RUN or STEP that takes effect clears them at the
     path.                                                     end of its access cycle.
9    RUN, STEP and HALT written while the core       medium    Judged by STATUS.HALTED in the write cycle. A HALT  ``dbg_err_read_running``,
     stops or just after RUN have no defined                   that reaches a stopping core has no effect.         ``rand_dbg_*``
     effect, and an ignored RUN clears the cause.
10   A breakpoint on a triggered kernel's first      medium    Stated: the packet cannot issue on time, so the     ``dbg_trig_bp``, ``dbg_trig_halt``
     packet cancels the start.                                 trigger is late.
11   Triggers, prefetch and traps while halted are   medium    Issue is blocked from the boundary to *E* + 2, a    ``dbg_trig_halt``, ``dbg_halt_loose``
     not specified.                                            due trigger is late, the prefetch goes on and no
                                                               trap is raised.
12   An exemption after RUN skips a breakpoint of    medium    A stream matches no breakpoint after one has        ``dbg_bp_start``, ``dbg_bp_kernel``
     the other stream that never fired.                        matched its next packet, until it issues or an
                                                               entry is taken.
13   "Next to issue" during the refetch after        low       The resume packet is next to issue in the cycle in  not covered: no program puts a
     ``rti`` is ambiguous.                                     which it would issue.                               breakpoint on a refetched kernel
14   STEP leaves STATUS.TRAPPED set.                 low       RUN and STEP clear TRAPPED.                         ``dbg_step_precise``
15   WP address bits [17:16] in DMEM mode are        low       The DMEM address is zero-extended to 18 bits.       ``dbg_wp_space``
     undefined.
16   Watchpoint registers written while a matching   low       The compare uses the values of cycle *t* + 2.       ``dbg_wp_timing``
     access is in flight.
17   Overlapping debug and ``halt`` windows.         low       A later request joins the open boundary and only    ``dbg_trap_meet``, ``rand_dbg_*``
                                                               sets its bit.
18   RUN and HALT in one write while halted.         low       RUN wins, and HALT is ignored.                      ``dbg_err_read_running``
19   A trigger prefetch waiting at the queue head    high      A trigger prefetch at the head that overlaps the    ``couple_trig_pf_suspend``,
     for a suspended kernel blocks that kernel's               suspended kernel is dropped, so its entry may go    ``couple_trig_pf_wait``
     own request after ``rti``, and the sequencer              late.
     waits for ever with no trap.
===  ==============================================  ========  ==================================================  ==================================

5 Review of the DMA Timing, CSR Access and AXI Burst Specification
==================================================================

The timing section of the DMA engine, the reads of a CSR in the commit cycle of
its own write and the FIXED and WRAP bursts of the AXI subordinate had the same
review. It read the DMA Engine datasheet, the Interface (sections 1.3, 1.4, 2.6,
2.7, 3 and 4) and the Trigger and Interrupt Unit datasheet (sections 3 and 5),
and for context the Programming Model (section 6.2), the Coupling Control
(section 6.3), the Scalar Unit (section 7.2), the Vector Memory (section 6), the
Memory Map (sections 3 and 4), the Front End (section 4.2) and the Verification
document (sections 2.11 and 7.1). The RTL and the reference model were not
read. The test lists and the unit testbenches of the DMA engine and the AXI
subordinate were read only to fill the coverage column. The findings are listed
in the following table.

===  ==============================================  ========  ==================================================  ==================================
#    Failing case                                    Severity  Fix or outcome                                      Coverage
===  ==============================================  ========  ==================================================  ==================================
1    A verifier reads in the Interface, section      medium    The Interface, section 2.7, now says that the DMA   ``unit_dma_s1``, ``unit_dma_s2``
     2.7, that the cycle in which a DMA transfer               Engine datasheet, section 7, gives that cycle from  (cycles of one beat each way and
     ends is not architected, while the DMA Engine             those inputs, that a program cannot know them and   of a STOP in the check cycle)
     datasheet, section 7, now gives that cycle                relies only on the final contents, the final
     from the AXI responses and the memory grants.             STATUS and DONE, and that DONE and ERROR are set
                                                               after the last burst completes. The Verification
                                                               document, section 7.1, now gives the timed
                                                               comparison of the programs that wait for a
                                                               channel.
2    A STOP is written in cycle s, and a B response  medium    The DMA Engine datasheet, section 6.2, now says     none yet
     with SLVERR for a burst already sent reaches              that an error that reaches the channel before it
     the channel in s + 5. The DMA Engine                      finishes is kept ahead of a STOP, also of a STOP
     datasheet, section 6.2, lets the first error              written in an earlier cycle, which is the outcome
     set the cause and lists STOP as cause 5, so               of section 7.9.
     CAUSE reads 5, while its section 7.9 gives 1.
3    A STOP is written in the finish cycle F.        medium    The DMA Engine datasheet, section 7.8, now says     none yet
     STATUS reads BUSY in F and a STOP reaches a               that a STOP written in F or later has no effect,
     busy channel, but the channel finishes in F,              because every byte is in place by then, so the
     so the transfer could end with DONE or with               transfer ends with DONE unless an error reached
     ERROR and cause 5.                                        it. This is the outcome of the finish rule of
                                                               section 7.9, which reads the STOPs before F.
4    A 16-beat burst from the VMEM at 0x20 with      high      Section 1 now takes the offset from the first       none yet (the random rounds of
     ACNT 512 to an AXI address on a 4 KiB boundary            source address for a local source and from the      ``unit_dma_s1`` can draw such a
     starts at slot position 1, so its beat 15 goes            first destination address otherwise, as section     burst, but no check names the slot
     to position 16 of a 16-beat slot, which lies              7.7 did, and section 7.7 refers to section 1.       position)
     outside the slot. The DMA Engine                          Positions count modulo 16, as section 1 now says,
     datasheet, section 1, also took the offset                so the last beat takes position 0, which the burst
     from the first local address, which an                    leaves free.
     AXI-to-AXI burst lacks and a local-to-local
     burst has twice.
5    On the VMEM port the DMA reader is granted      low       Section 7.7 now says that the VMEM turn passes to   none yet
     alone in t, and in t + 1 the reader and the               the other port after every grant, also a grant to
     writer both present new requests. The turn                a lone requester. The DMEM rule of the Scalar
     passes after every grant to the requester that            Unit, section 7.2, is a different port.
     was not granted, which gives the writer if a
     lone grant passes the turn and the reader if
     it does not.
6    RREADY and BREADY in the first cycle after      low       Section 5.1 and the Interface, section 1.4, now     none yet
     reset: the DMA Engine datasheet, section 7.1,             give the second cycle after reset. No R beat or B
     gives them high from the second cycle, while              response can arrive in the first cycle, because
     its section 5.1 and the Interface, section                reset abandons every burst.
     1.4, gave every cycle after reset.
7    An INCR burst of 16 beats of 16 bytes at        low       The Interface, section 3.1, now says that a burst   ``unit_sys_axi_s1`` to ``_s3``
     0xFF80 has its first byte in the IMEM and,                of the reserved type is checked at its first byte   send both kinds with that reading
     counted with its own beat size, its last byte             and that the region check counts a beat size above
     in the DMEM. A burst of the reserved type has             8 bytes as 8 bytes, which gives SLVERR in the
     no defined last byte. The Interface, section              example, as the unit testbench of the subordinate
     3.1, names the checked bytes only for INCR,               expects.
     FIXED and WRAP, so DECERR and SLVERR both fit.
8    A WRAP write of four 8-byte beats to the IMEM   low       The Interface, section 3.2, now says that a WRAP    ``unit_sys_axi_s1`` to ``_s3`` (a
     at 0x08 wraps from 0x18 to 0x00 inside one                burst of more than 32 bytes reaches another packet  32-byte WRAP write of 2-byte beats
     packet. The Interface, section 3.2, said that             when it wraps, and that one of 32 bytes or less     on each memory, data only)
     a WRAP burst reaches another packet when it               stays inside one packet and is gathered whole, as
     wraps, so the packet could be written once                the rule on the next beat gives.
     whole or by two read-merge-writes.
===  ==============================================  ========  ==================================================  ==================================

The following cases were worked through with no finding. A done or error event
in *F* + 1 sets its pending bit and ``o_irq`` in *F* + 2, and as a line edge in
*F* + 1 it brings the handler's first packet in *F* + 7, as the Programming
Model, section 6.2, and the Trigger and Interrupt Unit datasheet, sections 3.1
and 3.3, give. The single-beat example of the DMA Engine datasheet, section
7.9, gives the stated cycles. A START of a busy channel, a START or a W1C write
in *F*, a STOP in the START or the check cycle, two channels that finish
together, a ``csrw`` and an APB write to one register, and a ``csrr`` in the
commit cycle of a ``csrw`` to a DMA, TIU or counter register all have one
stated outcome, which agrees with the forwarding of the Front End, section 4.2.
The slot, queue and credit counts hold with 16 bursts in flight, full buffers
and discards. No error of a channel can reach it after *F*, because a failed
burst is counted no earlier than the cycle in which its error reaches the
channel. Reset with bursts in flight has its outcome in the DMA Engine
datasheet, section 9, and the Interface, section 4.2. The beat addresses of
WRAP bursts of 2, 4, 8 and 16 beats at every aligned start, of narrow unaligned
FIXED bursts and of INCR bursts across a region boundary follow from the
Interface, section 3.1.

6 Review of the Resident Table and Rti Rules
============================================

The rules on when a prefetch request counts as queued, when a descriptor enters
or is refused by the resident table, and the rule that an ``rti`` issues with
IE clear had the same review. It read the Coupling Control datasheet (sections
3.2 and 3.4, and for context the rest of it), the Programming Model (section
6.2, and for context sections 4, 5 and 7), the Front End datasheet (sections
2.1, 4.1 and 4.2), the Trigger and Interrupt Unit datasheet (sections 3 and
4.1), the Interface (section 2.3 and the breakpoint rules) and the Verification
document (section 12.7). The RTL and the reference model were not read. The
test list was read only to fill the coverage column. The findings are listed in
the following table.

===  ==============================================  ========  ==================================================  ==================================
#    Failing case                                    Severity  Fix or outcome                                      Coverage
===  ==============================================  ========  ==================================================  ==================================
1    A handler arms a trigger whose kernel T         high      Fixed: a trigger prefetch at the head that has      ``couple_trig_pf_before_rti``,
     overlaps the suspended kernel R while other               read no packet is dropped while it overlaps the     ``couple_trig_pf_after_rti``,
     requests are queued, so T's acceptance removes            suspended kernel, a resumed kernel waiting for its  ``couple_trig_pf_startl``,
     R from the table and T is not yet at the head             copy or the kernel of a held ``start_l``, and a     ``couple_trig_pf_irq``,
     at the ``rti``. R's own request queues behind             resumed kernel requests its kernel again after      ``couple_trig_pf_drop_landing``,
     T. Likewise, T accepted after R's request                 every refused copy (the Coupling Control, sections  ``couple_trig_pf_drop_rti``,
     after ``rti`` is still queued when R lands, so            3.3 and 6.3). Section 3.5 states the invariant and  ``rand_couple_100`` to
     R is refused. In both cases T reaches the head            the bound of the wait for a copy.                   ``rand_couple_109``,
     while R is running and waiting for its copy,                                                                  ``rand_couple_115``, ``_119``,
     waits there until R ends, and R never becomes                                                                 ``_125``, ``_128``, ``_130``,
     resident. Nothing traps.                                                                                      ``_132``, ``_133``, ``_135``;
                                                                                                                   proofs ``couple_copy``,
                                                                                                                   ``couple_copy_wait``,
                                                                                                                   ``couple_progress``,
                                                                                                                   ``couple_order``
2    A handler clears IE with a ``csrw`` in cycle    medium    The Programming Model, section 6.2, now says that   none yet
     *c* and issues ``rti`` in *c* + 1. In program             the ``csrw`` that clears IE takes effect at its
     order IE is clear, but a line requested from              commit point and must issue 4 or more cycles
     *c* + 2 still sees IE set, and its entry is               before the ``rti``.
     taken at the end of *c* + 4, before the
     ``rti`` commits in *c* + 5.
3    A handler that has set IE restores EPC,         low       Section 6.2 now says that the clear of IE must      none yet
     ESTATUS and ESEQ and then clears IE before its            precede the restore of EPC, ESTATUS and ESEQ.
     ``rti``. A line taken between the restore and
     the clear overwrites them, so the outer
     ``rti`` returns into its own handler with the
     nested state.
4    The table holds four descriptors when a         low       The Coupling Control, section 3.4, now says that    none yet
     kernel's last packet lands under an                       the oldest leaves when a descriptor enters with
     overlapping queued request. Section 3.4 said              four held, and that a refused descriptor removes
     that with four held the oldest leaves, so the             no entry.
     oldest could leave although the kernel is
     refused.
5    The table holds four descriptors when a kernel  low       Section 3.4 now says that the removals by overlap   ``couple_resident_full_overlap``
     lands in *g* + 2 and a request accepted in the            count first, so such an entry makes room and the
     same cycle overlaps another entry, which                  oldest stays. The RTL already behaved so.
     leaves at the end of that cycle. Whether the
     oldest entry also leaves, which decides its
     residency from *g* + 3, is not stated.
6    The Programming Model, section 5.2, said that   low       Section 5.2 now names the exception and says that   ``couple_resident_landing``,
     a kernel becomes resident 3 cycles after the              a refused kernel becomes resident only through a    ``couple_resident_alias``
     read of its last packet, which the refusal of             later copy of its own.
     the Coupling Control, section 3.4, contradicts
     for the kernel K of its example.
===  ==============================================  ========  ==================================================  ==================================

The following cases were worked through with no finding. The example of the
Coupling Control, section 3.4, gives the stated cycles. A held ``start_l`` whose
kernel is refused finds it neither resident nor queued from *g* + 3, so it
presents its request again (section 2.2) and does not hold for ever. Its new
copy refuses a later overlapping request in turn. A trigger whose kernel is
refused or still queued when it falls due is late, because a trigger start
needs a resident kernel. Of two overlapping requests of one kernel back to
back, the first is refused and the second enters, and a ``start_l`` or trigger
prefetch of a queued kernel presents no request. A request accepted in *g* + 2
that does not overlap the landing kernel leaves it alone. An ``ibpf`` over the
suspended kernel or over a resumed kernel waiting for its copy is a
KERNEL_OVERWRITE decode trap, so only a trigger prefetch can be queued over a
kernel that must be copied again after ``rti``. No two table entries can
overlap. A debug halt or step between the clear of IE and the ``rti`` lets the
``csrw`` commit before ``o_halted``, so the ``rti`` issues after RUN or STEP
with IE clear. The figure of 4 cycles agrees with the Front End, section 4.2,
which forwards a ``csrw`` to IE for interrupt acceptance in its commit cycle.

The programs of findings 1 and 5, and the random programs
``rand_couple_<seed>`` from seed 100, whose handlers arm triggers over the
suspended kernel, were run on the RTL before the fix, in the simulator with the
testbench's cycle watchdog at 200,000 cycles. Both programs of finding 1,
``couple_trig_pf_before_rti`` and ``couple_trig_pf_after_rti``, hung there and
were stopped by the watchdog. In ``couple_trig_pf_startl`` that RTL copied the
trigger's kernel instead of dropping it, so the first kernel packet issued in
cycle 35 instead of 34. ``couple_resident_full_overlap`` of finding 5 passed,
because that RTL already let the entry removed by overlap make room. Of the
random seeds 100 to 139, the ten of the following table were stopped by the
watchdog as hangs, and the other 30 ran to their ``halt``. In every hang the
last packet is the handler's ``rti``, and the resumed kernel then waits for a
copy that queues behind a trigger prefetch over it.

===============================  ===========  ===================  ============
Program                          Last entry   Suspended kernel     Last packet
===============================  ===========  ===================  ============
``couple_trig_pf_before_rti``    33           0x100, 5 packets     47
``couple_trig_pf_after_rti``     33           0x100, 5 packets     50
``rand_couple_108``              425          0x400, 6 packets     446
``rand_couple_109``              596          0x400, 6 packets     619
``rand_couple_115``              470          0x460, 11 packets    491
``rand_couple_119``              616          0x400, 7 packets     643
``rand_couple_125``              353          0x460, 8 packets     384
``rand_couple_128``              757          0x440, 11 packets    782
``rand_couple_130``              176          0x440, 11 packets    180
``rand_couple_132``              636          0x400, 8 packets     656
``rand_couple_133``              552          0x400, 8 packets     574
``rand_couple_135``              687          0x440, 11 packets    711
===============================  ===========  ===================  ============

The cycles are those of the commit log. The last entry is the T event of the
interrupt that suspended the kernel, and the watchdog stopped every run at
cycle 200,000.

7 Review of the Prefetch Drop, DMA Credit and Subordinate Sharing Rules
=======================================================================

The drop of a trigger prefetch at the head of the prefetch queue, the repeated
request of a resumed kernel, the full resident table in the landing cycle and
the progress bound, the credit hold of the DMA scheduler, the sharing of free
memory cycles between the DMA and the AXI subordinate, the known outputs after
reset and the new banks of the vector memory had the same review. It read the
Coupling Control datasheet (sections 2.2, 3, 6.3 and 10, and for context the
rest of it), the Programming Model (section 6.2 and the cause table of section
6.1), the Front End datasheet (its decode trap causes), the Trigger and
Interrupt Unit datasheet (section 4.1), the DMA Engine datasheet (sections 1,
4.3, 5.3, 6.3, 7 and 10), the Interface (sections 1, 3.3 and 4.1), the Scalar
Unit datasheet (sections 7.1 and 7.2) and the Vector Memory datasheet (sections
1, 4, 5, 6 and 8). The RTL, the reference model, the testbenches and the test
lists were not read. The findings are listed in the following table.

===  ==============================================  ========  ==================================================  ==================================
#    Failing case                                    Severity  Fix or outcome                                      Coverage
===  ==============================================  ========  ==================================================  ==================================
1    A ``start_l`` of kernel S (1 to 126 packets)    low       Section 3.5 states *B* for one unbroken stretch of  ``a_copy_progress`` in every
     holds with the sequencer idle while the first             a wait, which a blocked cycle, an accepted          simulation; ``couple_copy_wait``
     copy of S is read. During that copy a trigger             ``ibpf`` or trigger prefetch, or a trigger start    (depth 33), ``couple_progress``
     start runs a resident kernel K of one packet,             ends. Section 10 names the held ``start_l`` beside  (depth 34)
     and in its cycles, in which S does not wait,              the resumed kernel as delayed without bound by
     two trigger prefetches are accepted behind S,             such events.
     T1 and then T2. T2 overlaps S. T1 overlaps
     neither S nor K, and it alternates between two
     overlapping descriptors from round to round,
     so the table keeps K. T1 is read from *g* + 1
     of the last packet of S, so T2 counts as
     queued in *g* + 2 and S is refused (the
     Coupling Control, section 3.4). T2 is then
     dropped at the head and S is requested again
     behind it. Each round of this costs S about
     125 free cycles of waiting, so seven rounds
     exceed *B* = 778, although no issue is blocked
     and no request is accepted in a cycle in which
     S waits (section 3.5). The limitation of
     section 10 names only the resumed kernel.
2    The Programming Model, section 6.2, says that   low       The Programming Model, section 6.2, now says that   none yet
     the sequencer requests a resumed kernel once              the kernel is requested again after every refused
     more if its copy is refused. The Coupling                 copy.
     Control, section 6.3, requests it after every
     refused copy. Two trigger prefetches armed
     over the APB while the kernel waits, each
     accepted behind one of its requests with a
     third request between the two, refuse two
     copies, so the kernel is requested three
     times.
3    Channel 0 copies DMEM to DMEM in one-beat       medium    One round-robin pointer per source class (AXI and   ``unit_dma_s1``, ``unit_dma_s2``,
     bursts, channel 1 copies AXI to the VMEM and              local), the classes take turns, and the holder is   ``unit_dma_vl``,
     channel 7 AXI to AXI. ARREADY is high in one              taken from the AXI pointer. Section 7.3 gives the   ``dma_axi_share``,
     cycle in ten, so the AR queue is full in the              bounds.                                             ``dma_axi_share_late``,
     other cycles, and the credits stay above 2, so                                                                ``dma_axi_share_two``,
     no hold starts. In the cycle after each AR                                                                    ``dma_class_share``
     handshake channels 1 and 7 fit with the
     pointer at 1, so channel 1 is taken and fills
     the queue again. In a later cycle only channel
     0 fits, and its burst sets the pointer back to
     1. Channel 7 is never taken while channel 1
     runs. With a hold for channel 7 and 3 or more
     credits in those cycles the sequence is the
     same, and the two held credits stay unused.
     The DMA Engine datasheet, section 4.3, says
     that every active channel gets its round-robin
     turn whatever its endpoints, while the bound
     of section 7.3 counts only consecutive cycles
     in which the holder fits, which never occur
     here.
4    An AXI write to DMEM half 0 is refused in a     medium    The AXI row reads no DMA request to this half that  ``unit_su_s1`` to ``unit_su_s3``
     free cycle *f* while the DMA writer is granted            is not held back, and a held-back DMA request
     that half, and the writer presents its next               counts as no request in the table and for the
     line write to half 0 from *f* + 1. In the next            turn.
     free cycle of half 0 the DMA row of the table
     in the Scalar Unit datasheet, section 7.2,
     excludes the held-back DMA request, and the
     AXI row excludes the AXI request because a DMA
     request to this half is present. Read as
     written, the table grants neither in that
     cycle or any later one, while the text below
     it and the Interface, section 4.1, grant the
     AXI request.
5    An AXI read of VMEM half 0 is refused in a      medium    The hold takes only the free cycle in which the     ``unit_su_s1`` to ``unit_su_s3``
     free cycle *f* while the DMA is granted half              waiting AXI request is granted.                     for the DMEM; ``a_hold_served``
     0. From *f* + 1 a kernel loads from half 0 in                                                                 and ``bus_sub_wait`` and
     every packet for *N* cycles, and the DMA                                                                      ``bus_sub_busy`` for the VMEM
     presents a request to half 1, which is free in
     each of them. Under the hold of the DMA Engine
     datasheet, section 7.1, the DMA is granted
     nothing in the *N* cycles, although the AXI
     request cannot be granted in them either. A
     waiting AXI read of a busy DMEM half holds
     back a DMA read of the other half in the same
     way. One AXI access can thus take every free
     cycle of the other half from the DMA for as
     long as the program keeps its own half busy.
6    A DMA transfer reads VMEM bytes that were       low       Section 1 names the two exempt outputs in a table.  ``a_outputs_known`` in every
     never written and sends them over AXI. If the                                                                 simulation, ``unit_sys_top``
     W register keeps that beat after its
     handshake, ``o_m_wdata`` is unknown while
     WVALID is low. The Interface, section 1, says
     that every output is 0 or 1 in every cycle
     after the first reset edge, including a
     payload whose valid is low, and in the next
     sentence that such data is undefined also in a
     payload register that keeps it. A testbench
     that checks every output for known values
     cannot tell which rule applies, and no output
     is named as exempt.
===  ==============================================  ========  ==================================================  ==================================

The following cases were worked through with no finding. A trigger prefetch over
the suspended kernel is dropped at the head before it reads a packet, whether it
is accepted in the handler, in the ``rti`` cycle or later. One directly behind
the resumed kernel's request is dropped in *g* + 1, so it no longer counts as
queued when that copy lands in *g* + 2. A trigger prefetch of exactly the
resumed or held kernel keeps that kernel's own request back while it is queued
and is dropped at the head, and the request is presented in the next cycle. No
trigger prefetch can have read a packet of a kernel that is later suspended,
resumed or held by a ``start_l``, because its acceptance removes that kernel
from the table and refuses every copy of that kernel that lands while the
prefetch counts as queued. A trigger prefetch accepted after a kernel that is
resident in *t* + 1 resumes waits at the head on a running kernel that does not
wait for its copy. A trap that cancels the ``rti`` and an interrupt during the
copy leave the kernel suspended with its request queued, and that copy lands, or
is refused by a handler's prefetch and requested again after the next ``rti``.
The landing cycle has one outcome when a request accepted in it overlaps a table
entry, the entering kernel or both. For a resumed kernel the bound of 778 free
cycles holds, because a ``start_l`` ahead of its request cannot overlap it and
no request behind it can refuse it under the conditions of section 3.5. The
credit hold keeps the holder's two credits, and a new hold goes to the next
channel from AXI to AXI at or above the pointer. A waiting AXI request is
granted in the second free cycle of its half at the latest in both memories,
also after a DMA read of the other DMEM half took the first, and a beat waits
for at most four free cycles including the request of the other side. The bank
tiling of the Vector Memory datasheet, section 1, gives the stated macro counts
at the three sizes, and an unaligned access reaches lines *L* and *L* + 1 in
different banks, also where *L* + 1 wraps to 0. The load pipeline keeps the RAM
address at age 2 and the merge and parity trap at age 3, the ports of section 2
are unchanged and each half still serves one access per cycle, so no architected
latency, port or no-stall rule changed. The buffer lookup one cycle ahead sees
the same entries as before, because no drain can use the port in the read cycle
of a load.

8 Review of the Fused Operations
================================

The shuffle-add and add-shift operations were added after the release and had
two reviews. The review of the plan, made with only the requirements and the
plan, worked finding 15. The review of the specification read the Instruction
Set (sections 5.1 to 5.8) against the Vector Issue and Lanes, Shuffle Unit,
Programming Model (sections 4 and 5), Coupling Control (sections 2.3, 2.4, 4 and
5) and Front End (section 3) datasheets of the release, and then the revised
Shuffle Unit, Vector Issue and Lanes and Front End datasheets. Parts of the RTL
of the shuffle unit, the add-shift stage and the decode, and of the reference
model, were read only to confirm what those datasheets state. The test lists and
programs were read only to fill the coverage column.

The finding of the plan review is listed in the following table.

===  ==============================================  ========  ==================================================  ==================================
#    Failing case                                    Severity  Fix or outcome                                      Coverage
===  ==============================================  ========  ==================================================  ==================================
15   ``vsubsh.b`` of 127 and -128 by 1 gives (255 +  high      The add-shift family sums one bit wider than the    ``fused_addsh`` and
     1) >> 1 = 128, which is written as -128, a                element and saturates to the element at every       ``fused_addsh_l4`` (both ends at
     sign flip. Complex halfwords fail the same                shift, as ``vbfly`` does (the Instruction Set,      every grain, shifts 0, 1, half and
     way.                                                      section 5.7).                                       the largest), the add-shift phase
                                                                                                                   of ``unit_lane4_s<n>`` and
                                                                                                                   ``unit_lane16_s<n>``, and
                                                                                                                   ``rand_vector_101`` to ``_104``
                                                                                                                   (operands leaning to both ends)
===  ==============================================  ========  ==================================================  ==================================

The findings of the review of the specification are listed in the following
table.

===  ==============================================  ========  ==================================================  ==================================
#    Failing case                                    Severity  Fix or outcome                                      Coverage
===  ==============================================  ========  ==================================================  ==================================
1    ``vaddsh.vs.h`` by 1 of a zero vector and r5 =  low       The Instruction Set, section 5.7, and the Vector    ``fused_addsh`` (``.vs`` at grain
     0x0002_0004 (4 + 2j) gives 2 + 2j in every                Issue and Lanes datasheet, section 7, now say that  1 with unequal halfwords)
     word, not the complex average 2 + 1j, because             the ``.vs`` and ``.vq`` forms at grain 1 add the
     a scalar is broadcast as its low halfword at              low halfword to both parts, so a complex scalar
     grain 1. Section 5.7 said without that limit              needs the ``.vv`` form. The lanes and the model
     that both families serve complex data at grain            already worked so.
     1. The ``.vq`` forms are the same.
2    A shuffle-add in V0 at age 1 and an AXI read    low       Fixed in the Shuffle Unit datasheet, sections 5.1   proof ``shuf_template``
     of another template meet. The Shuffle Unit                to 5.3, which now name every operation that reads   (``a_grant_rules``, with
     datasheet, section 4.1, reads templates for               a template. The RTL was unchanged.                  shuffle-adds of the tracked
     shuffle-adds as for ``vshuf``, but sections                                                                   template)
     5.1 and 5.3 name only ``vshuf`` and ``vtm.wr``
     as template readers, so section 5.3 puts the
     AXI read on read port 0, which V0 uses. The
     RTL takes the port from every reader.
===  ==============================================  ========  ==================================================  ==================================

The following cases were worked through with no finding. Opcodes 0x1C to 0x24
fit the vector format. A shuffle-add takes its template from b[5:0] and vb from
fn. An add-shift takes b as ``valu`` does and its shift from fn, and the decode
and the model both make a shift at or above the element width illegal. With the
rounding term the exact sums fit 10, 18 and 34 bits (255 + 64 at byte grain),
and ``vsubsh.b`` of 127 and -128 by 1 gives 127. Shuffle-adds in both slots use
the two read ports. A ``vtm.wr`` and a shuffle-add of one template in one packet
read the old template, and a shuffle-add 4 cycles after a template write sees
the new one. Two ``.vq`` pops in one packet take successive words in the order
CTL, V0, V1, and the new ``.vq`` forms count towards BCQ_EMPTY and the pop hold
of the sequencer. A kill at each age drops a shuffle-add in the lanes and in the
shuffle unit, and an add-shift writes no sticky magnitude, because only
butterflies do. A cross-lane sum of 16 words takes four ``vshadd`` and an
interpolation one ``vaddsh`` by 1, as the plan says.

The age-3 stage of the shuffle unit holds the crossbar and the adder. With the
whole one-hot decode in it, as first built, the unit met 425 MHz by 41 ps but
the core missed by 16 ps on that stage (``make synth``). The plan's remedy was
then taken in a smaller form. The decode moved to age 2 as two 1-of-8 halves of
each source index, 16 bits per output byte instead of 6, which adds 2 x 64 x 10
= 1,280 flip-flops at 16 lanes, as the Shuffle Unit datasheet, section 4.2,
states. The core then met with 62 ps on a path of the lanes, and the unit met
with 53 ps at a period of 2,153 ps. The unit is laid out at 4 lanes only, so the
16-lane crossbar with the adder has no layout run, which section 8 of that
datasheet states.

9 Review of the Instruction Trace Encoder
=========================================

The instruction-trace encoder was added after the release and had the same two
reviews. The review of the plan worked findings 12, 13, 14 and 16. The review of
the specification read the Instruction Trace datasheet as first written and in
its revisions, and the trace sections of the Interface and the Memory Map,
against the Front End, Coupling Control, Programming Model (sections 4 to 8),
Trigger and Interrupt Unit and Interface (sections 2.3 and 2.8) datasheets of
the release. It asked whether a decoder that holds the program image rebuilds
every issued packet of both streams through loops, predicated loops, register
targets, ``rti``, traps and interrupts in loose mode, suspended kernels, trigger
starts, debug halt, step and resume, overflow, flush, disable and reset. The
reference model and the loop control of the sequencer were read only to settle
what the core does with SLP0 and SLP1 at a kernel start and with ESEQ when an
interrupt overtakes a trigger start. The encoder RTL and the decoder were not
read, and the trace programs were read only to fill the coverage column. Every
program is traced and decoded against the commit log.

The findings of the plan review are listed in the following table.

===  ==============================================  ========  ==================================================  ==================================
#    Failing case                                    Severity  Fix or outcome                                      Coverage
===  ==============================================  ========  ==================================================  ==================================
12   A misaligned load traps in loose mode while a   high      Trap and interrupt entry packets carry the cause,   ``trace_trap_loose``,
     kernel runs. The trace holds only the cause,              each stream's next unissued packet and the          ``trace_trap_kstart``,
     so a decoder cannot tell how many kernel                  handler's first PC. Halt carries both stop points,  ``trace_irq_kstart``,
     packets issued or which SU packet faulted, and            resume the SU's start PC and the sequencer's        ``trace_dbg_resume``
     the handler starts at a vector that software              resume state.
     sets at run time. Interrupts and debug halts
     and resumes fail the same way.
13   ``(p1) loop`` with p1 false leaves its loop     high      An atom for every predicated ``loop``, a value      ``trace_loop_pred``,
     inactive, and the decoder that assumes it set             packet for every ``csrw`` to a loop register, and   ``trace_loop_restore``,
     reads the next branch atom as a loop atom and             the full kernel descriptor in every kernel start.   ``trace_trig_arm``
     misplaces every later one. Loop registers
     restored by ``csrw`` from registers, and
     trigger entries armed from registers or the
     APB, are nowhere in the program image.
14   A sync sent while an SU loop and a kernel loop  high      The sync carries all four loops' state, the         ``trace_sync_nested``,
     are active gives only the PCs. The decoder                running kernel's descriptor, a suspended kernel's   ``trace_sync_suspended``,
     reads the loop-end atom as the next branch and            descriptor and resume packet, and the handler bit,  ``trace_stall_long``
     runs past the kernel's last packet.                       and the worst-cycle FIFO width is stated with it
                                                               (29 bytes and 64 bytes in the Instruction Trace
                                                               datasheet, sections 3.9 and 8).
16   The SU polls a flag in a one-branch loop for    medium    Open atoms and the run length are written out at a  ``trace_poll_flush``,
     10,000 cycles. Its atoms sit in the run-length            fixed maximum run and before any sync, halt,        ``trace_flush_mid``
     counter, the FIFO is empty, and a flush                   disable or flush, and a flush completes when every
     completes at once without them.                           event traced before it has left the port.
===  ==============================================  ========  ==================================================  ==================================

The findings of the review of the specification are listed in the following
table. The datasheet cited is the Instruction Trace datasheet.

===  ==============================================  ========  ==================================================  ==================================
#    Failing case                                    Severity  Fix or outcome                                      Coverage
===  ==============================================  ========  ==================================================  ==================================
1    A precise trap cancels the packets issued in t  high      Fixed: the drop counts hold every traced packet     ``trace_trap_loose`` (kernel loop
     to t + 4, and ENTRY counted only those after              that the trap cancels, and every ENTRY of a         atoms inside the window),
     the last atom. When packet 14, the END of LP1,            precise trap is followed by a SYNC with the         ``cov_rti_cancel`` (a cancelled
     faults in the last iteration (N atom) and the             restored loop state, at which a decoder that        ``rti`` over a suspended kernel).
     handler returns to it, the decoder kept LP1               started inside the cancel window starts again       No trace program is built to place
     inactive and took the repeated N atom at a                (sections 3.7 and 6).                               an SU loop exit or a SYNC inside
     later branch. A cancelled ``rti`` was never                                                                   the window.
     undone, and a decoder that starts at a SYNC
     written in t + 2 holds the loop changes of
     cancelled packets.
2    With SU_EN clear and K_EN set, RETURN was       medium    Fixed: RETURN is sent while either stream is on     none yet (``trace_k_only`` takes
     suppressed, so after an ``rti`` that resumed a            (section 7.5).                                      no interrupt)
     suspended kernel at packet 0x105 the decoder
     still held it as suspended and rebuilt none of
     its later packets. A kernel dropped by the
     ``rti`` gave the same bytes.
3    END counted the packets of the disable cycle,   medium    Fixed: END counts the packets issued before its     ``trace_enable_toggle`` (disable
     whose atoms are not written, so a disable                 cycle (section 4).                                  while both streams loop)
     during ``L: (p1) br L`` made the decoder walk
     into a decision point without its atom.
4    A flush in the overflow state completed once    medium    Fixed: such a flush completes only after the next   none that checks the mark
     the bytes before the drop had left, so a sink             OVERFLOW, which is written alone as soon as one     (``trace_flush_mid`` flushes while
     that stops on the flush held a stream that                byte is free (section 7.3).                         the FIFO overflows)
     ended with no mark of the dropped cycles.
5    The SYNC header 0x0A can also be a payload      medium    Not fixed. Section 11 states as a limit that a      not applicable
     byte (a RUN of 10 atoms is 0x01 0x0A), so a               SYNC is found only by parsing from a known packet
     decoder that enters a circular sink at an                 boundary. An alignment sequence longer than the
     arbitrary byte, or a stream cut by a reset,               longest run of zero payload bytes would add about
     cannot find a SYNC.                                       30 bytes to every SYNC and take the SYNC cycle
                                                               past the 64-byte write port.
6    TS carries the low 32 bits of the time and      low       Fixed for a debug halt: a SYNC with the full time   none yet
     nothing is written during a debug halt, so                follows every RESUME, ahead of any KSTART of the
     after a halt longer than 2^32 time units the              resumed run (section 6). With SYNC.PERIOD 0 the
     next TS was off by a multiple of 2^32.                    time can still wrap over a long run, which section
                                                               11 states as a limit.
7    A flush closed only the open atoms, so 1,500    low       Fixed: a flush writes FLUSH with both positions     ``trace_poll_flush``,
     straight-line SU packets issued after the last            (sections 3.10 and 7.3).                            ``trace_flush_mid`` (every packet
     SYNC were not in the flushed stream.                                                                          issued before a request is placed
                                                                                                                   from bytes sent before
                                                                                                                   ``o_afready``)
8    The datasheet did not say whether SLP0 and      low       Fixed: section 2.2 says that SLP0 and SLP1 keep     none yet
     SLP1 keep their state across a kernel start.              their state across kernel start, kernel end and
     The core keeps them, so a kernel that starts              trap.
     inside a loop left active by a kernel that a
     trap ended loops back at its END, which a
     decoder that clears them at KSTART misses.
9    Setting SU_EN again while EN stays set gave no  medium    Fixed: setting SU_EN or K_EN while the trace runs   ``trace_stream_toggle`` (each
     new start point, so the decoder applied the               requests a SYNC, and that stream writes nothing     stream switched off and on again
     next SU atoms at the PC where the stream had              until it (sections 6 and 7.5).                      while both loop)
     been switched off.
10   A TRC_ATID write while a SYNC is leaving the    low       Fixed: TRC_ATID is written only while EN is clear   none yet
     port split the packet between two ATB IDs.                and the encoder is empty (section 9 and the
                                                               Interface, section 2.9).
11   A flush requested in the disable cycle writes   low       Fixed in the datasheet, section 3.10: in the        none yet
     FLUSH, which counts the packets of that cycle,            disable cycle FLUSH counts as END does. The RTL
     whose atoms are not written. A disable with a             already counted so.
     flush during ``L: (p1) br L`` makes the
     decoder walk into a decision point without its
     atom.
12   SYNC carries no stream enable, and a stream     low       Fixed: SYNC carries SU_EN and K_EN, every change    ``trace_stream_toggle``
     that is off has position 0. After K_EN is                 of either requests a SYNC, and a decoder takes the
     cleared while a kernel runs, a decoder still              enables from the last SYNC (sections 3.9, 6 and
     holds that kernel, and the ESEQ resume packet             7.5).
     of the next interrupt ENTRY differs from it,
     which the decoder reports as an error.
13   The Interface, section 1.5 and its conflict     low       Fixed: the Interface, section 1.5 and its conflict  none yet
     table, raised ``o_afready`` once the bytes                table, now give the completion of the datasheet,
     written before the request had left, while the            sections 7.3 and 7.4, and cite it.
     datasheet waits for the FLUSH after it, or in
     the overflow state for the next OVERFLOW. A
     flush with ``i_atready`` rising after a drop
     completes a cycle or more earlier by the
     Interface than by the datasheet.
===  ==============================================  ========  ==================================================  ==================================

The following cases were worked through with no finding. The header codes of the
packets, ADDR (0x40 to 0x7F) and ATOM (0x80 to 0xFF) are disjoint, and the stop
bit keeps every ATOM header nonzero. The order within a cycle writes every atom
before a packet that walks to a position, a ``jr``'s ADDR and an ``rti``'s
RETURN straight after their atoms, and a SYNC's state before the atoms of its
cycle. A packet that ends both SU loops gives one or two atoms in the order LP1,
LP0, and a taken branch in an END packet gives no loop atom. A kernel run
without atoms has at most 128 packets and a SYNC is requested at SU position
2,048, so the 8-bit and 12-bit positions hold. A trigger start that an
interrupt, a trap or a halt overtakes gives KSTART and then KDROP before the
ENTRY or HALT, and an interrupt in the cycle of ``start_l`` suspends the kernel
at its start packet, which ENTRY names. A running and a suspended kernel never
exist together, so one kernel field set in SYNC serves both. RETURN carries
ESTATUS.MODE and ESEQ as the ``rti`` read them, so a handler that rewrites them
is followed. Recomputed from the packet lengths, the largest cycle writes 57
bytes, a SYNC cycle 44 and an END cycle 13, which fit the 64-byte write port,
and the recovery at 128 free bytes holds a SYNC cycle. An overflow drops the
open atoms with the cycle and writes nothing until OVERFLOW and SYNC, so every
dropped event lies between the last packet before the OVERFLOW and its SYNC, as
the plan requires.

10 Review of the Loop Rule Reading
==================================

The revised loop rule of the Programming Model, section 4.5, had a review of its
own. The rule now counts the next two packets both by address and in issue
order, and it allows a ``loop`` in the last pass of the loop that it rewrites.
The review read section 4 of the Programming Model with the trap, interrupt and
halt paragraphs of sections 6 and 8, sections 2.1, 2.2 and 4.1 to 4.3 of the
Front End datasheet, the loop checks of the reference model and, for finding 2,
the loop walk of the trace decoder. It worked each case from the text before it
ran the case on the model. The RTL bodies were not read. Every legal program
named below was also run on the RTL and compared with the model and the trace
decoder, while the programs that break a rule and the rule cases run on the
model alone. The findings are listed in the following table.

===  ==============================================  ========  ==================================================  ==================================
#    Failing case                                    Severity  Fix or outcome                                      Coverage
===  ==============================================  ========  ==================================================  ==================================
1    A ``loop lp0, 3`` runs over two packets whose   medium    Fixed: the model evaluates the END of a ``halt``    ``ctl_halt_loop_end``
     END holds ``halt``. The END takes no branch,              packet, and START_PC takes the next packet in
     so by the text it is evaluated and RUN resumes            issue order. Section 4.5 states the case.
     at START, and three RUN writes give three
     passes. The model left LP0 as it was and
     resumed after the END, while the RTL resumed
     at START.
2    In the second of three passes a ``loop lp0``    medium    Fixed: the decoder takes START before it applies    ``ctl_loop_end_rewrite_pass``,
     in the END of LP0 rewrites LP0 over a body of             the ``loop`` of the END packet, for both streams.   ``couple_slp_end_rewrite``,
     three packets, which the text allows. The RTL                                                                 ``ctl_loop_shared_end_rewrite``,
     and the model branch back to the old START for                                                                ``ctl_loop_end_rewrite_irq``,
     one more pass, but the trace decoder applied                                                                  ``ctl_loop_end_rewrite_halt``
     the new setting first and expected the new
     START (0x00a in place of 0x006). SLP1 in a
     kernel, LP0 at the END that it shares with
     LP1, and an interrupt or debug halt taken
     right after that END failed the same way.
3    The same program. The text said only that such  low       Fixed: section 4.5 allows an earlier pass only for  ``ctl_loop_end_rewrite_pass``; the
     a ``loop`` is legal in the last pass, which               a body of three or more packets in issue order,     rule cases
     reads as a ban in an earlier pass, and gave no            and says that the old loop then runs one more       ``loop_rewrite_one_packet_body``,
     outcome for an earlier pass.                              pass.                                               ``loop_rewrite_three_packet_body``
                                                                                                                   and
                                                                                                                   ``slp_rewrite_three_packet_body``
                                                                                                                   of ``check_rules.py``
4    A ``(p1) loop lp0`` sits in the END of a one-   low       Fixed: section 4.5 says that such a ``loop`` is     ``ctl_loop_end_rewrite_pred``,
     packet body, with p1 false in the first two               not bound by the rule.                              rule case
     passes. The text did not say whether a                                                                        ``loop_rewrite_predicate_false``
     ``loop`` that writes nothing is bound by the
     rule. The model skips it, and the RTL runs it
     as legal.
5    A ``(p1) loop lp1`` in the END that LP1 shares  low       Fixed: section 4.5 says that a loop setup is a      ``ctl_err_loop_inner_rewrite``
     with LP0 rewrites LP1 in its last pass and                write in flight until its latency has passed, so
     keeps the loop rule. LP0 branches back, and               no second ``loop`` of that loop may issue before
     the ``loop lp1`` at its START issues one cycle            then.
     later. The model reports a write of LP1 in
     flight, but the text did not say that a loop
     setup falls under the in-flight rule.
6    A sequencer ``loop`` that breaks the rule also  low       Fixed: the model names SLP0 and SLP1.               none that checks the message
     reads and writes SLP1 in flight, and the model
     named the register LP3 in those two messages.
7    A ``(p1) loop lp0`` in the END of LP1 is taken  low       Open. The rule stays as written, because only the   none (run on the model only)
     in the second of three passes over three                  customer can ease a program rule. The model
     packets, and LP0 ends on the next address. The            reports the case.
     rule forbids it by address, although in issue
     order LP0's END follows four cycles later,
     when the setup has landed.
===  ==============================================  ========  ==================================================  ==================================

The following cases were worked through with no finding. A ``loop`` in the END
of its own loop in an earlier pass breaks the rule for a body of one or two
packets, for LP0 and for SLP1, and the model reports it (``ctl_err_loop_end``
and the rule cases). In the last pass the same ``loop`` is legal for bodies of
one, two and three packets, and the RTL ran each of them, on the SU and in a
kernel, as the model did. At an END shared by LP1 and LP0, a ``loop lp0`` breaks
the rule while LP1 branches back over two packets (``ctl_err_loop_shared_end``)
and keeps it over three, which the RTL ran as the model did. A kernel packet
holds only an unpredicated ``loop`` with an immediate count, so the predicated
case and the ``csrw`` cases have no sequencer form. A ``loop`` and a branch
share the CTL slot and cannot meet in one END packet. A misaligned load in an
END whose ``loop`` rewrites LP0 cancels the rewrite and the branch back, and
after ``rti`` the END issues again and rewrites LP0 as in a run without the trap
(``ctl_loop_end_rewrite_trap``). An interrupt or a debug halt taken after the
END, or after the first, second or third packet that follows it, names START or
the next packet in EPC and START_PC, and the old END no longer ends a loop when
it is reached again (each of the four boundaries run on the RTL for both). A
``csrw`` of LP0_COUNT in the END of LP0 over a body of four packets is fetched
again within 8 cycles and breaks the ``csrw`` rule, and a ``csrw`` of LP0_COUNT
in the packet after a ``loop lp0`` breaks the in-flight rule. The model reports
both.

11 Review of the Interrupt Entry Order and Hold Count Rules
===========================================================

The change that lets interrupt acceptance see a ``csrw`` of STATUS.IE from the
cycle after its issue, orders an entry after the packet still in flight, asks
for the clear of IE before the restores and ``rti``, and counts no hold in a
decode-trap cycle had the same review. A reviewer who had no part in the change
read the requirements, the plan, the Programming Model (all of it, with
sections 6.1 and 6.2 as changed), the Front End datasheet (section 4), the
Coupling Control datasheet (sections 5 and 6), the Interface (section 2.6) and
the Memory Map (section 4), and worked the cases below through them cycle by
cycle. For context the Front End datasheet (sections 3.1 and 3.3), the Coupling
Control datasheet (sections 2 and 4), the Trigger and Interrupt Unit datasheet
(section 3), the Instruction Trace datasheet (sections 2 and 3.7) and the
Verification document (sections 2.11, 12.2, 12.7 and 15.2) were also read. The
RTL, the reference model and the tests were not read, and no test was run. The
findings are listed in the following table.

===  ==============================================  ========  ==================================================  ==================================
#    Failing case                                    Severity  Fix or outcome                                      Coverage
===  ==============================================  ========  ==================================================  ==================================
8    A ``csrw`` of STATUS that clears IE issues in   high      Fixed: the Front End, section 4.2, gives the view   ``irq_inflight_ie_clear`` (line at
     c, and line 0 rises in c. The Programming                 of IE that acceptance takes (the youngest ``csrw``  c - 2 to c + 2),
     Model, section 6.2, takes no line from c + 1.             of STATUS in flight, else the committed IE) and     ``irq_inflight_ie_set``,
     The Front End datasheet, section 4.2, which               the order of an entry after the packet of age 3,    ``irq_inflight_nested``,
     the change left as it was, still forwards a               and the Memory Map, section 4, says that ESTATUS    ``irq_inflight_restore``,
     ``csrw`` to IE for interrupt acceptance only              takes STATUS as the packets issued before the       ``irq_inflight_epc``, each also at
     in its commit cycle and orders a boundary only            entry leave it.                                     4 lanes or in Verilator
     after an older commit. By that text the entry
     is taken at the end of c + 3, the ``csrw``
     then clears IE in the handler's STATUS and
     ESTATUS keeps IE set, so the program's clear
     is lost as it was before the change. The same
     paragraph gives ESTATUS as STATUS at the
     boundary and drops no write of EPC, ESTATUS or
     ESEQ, so a write of EPC in flight still lands
     on the value that the entry wrote.
9    IE is set and lines 0 and 1 are enabled. Line   medium    Fixed: a ``csrr`` of STATUS at the target of        ``irq_rti_csrr_status``,
     0 is taken just before a ``csrw`` of STATUS               ``rti``, in r + 3, reads the restored IE and        ``irq_rti_clear_ie``,
     that clears IE, so EPC names the ``csrw``, and            HANDLER, acceptance sees the restore from r + 4,    ``irq_rti_set_ie``
     line 1 rises in the handler, whose ``rti``                and a ``csrw`` of STATUS issued after the ``rti``
     issues in r. The ``csrw`` issues in r + 3 and             overrides it there. The clear of IE stays 4 or
     clears IE for acceptance from r + 4, the cycle            more cycles ahead of the ``rti``, because the
     in which the ``rti`` sets IE again at its                 ``rti`` writes STATUS (section 4.4).
     commit point (the Front End, section 3.3, puts
     both in that cycle). No order is given, so
     line 1 is taken at r + 4, after the clear has
     issued, or only when the program sets IE
     again. Where the ``csrw`` sets IE and the
     ``rti`` restores it clear, as after a kernel
     decode trap taken with IE clear whose EPC is
     that ``csrw``, one reading takes the pending
     line only at the next write of IE. A ``csrr``
     of STATUS at EPC in tight mode issues in r + 3
     and reads 0x4, the handler's STATUS, where it
     read 0x1 without the interrupt, although
     section 4.4 says that an interrupt never
     changes what a packet reads. Section 4.4 also
     does not say whether the restore is a write in
     flight, which decides whether the model
     reports these packets and a clear of IE 1 to 3
     packets before the ``rti``, which section 6.2
     now allows.
10   The program runs in loose mode with the         medium    Fixed: the entry starts from STATUS as the packet   ``trap_inflight_rti``
     sequencer idle and IE set. The handler of line            in flight leaves it, so ESTATUS takes the IE and
     3, entered with no kernel suspended, starts               HANDLER that the ``rti`` restores, and the commit
     kernel K with ``start_l`` and issues ``rti``              of that ``rti`` changes nothing of STATUS.
     in t beside a packet of K that is ILLEGAL,
     while line 5 is pending. The trap is taken at
     the end of t + 3 with EPC at the target of the
     ``rti``, and the ``rti`` commits in t + 4.
     Section 6.2 has the ``rti`` set IE for
     acceptance at its commit point, so line 5 is
     accepted in t + 4, and its entry at the end of
     t + 6 overwrites the trap's EPC and ESTATUS
     before the trap handler's first packet issues.
     Section 6.1 sends the IE of the ``rti`` to
     ESTATUS but does not say where its clear of
     HANDLER goes. If it reaches STATUS or is lost,
     the trap handler's ``rti`` returns to the
     program with HANDLER set from ESTATUS, and
     every later trigger entry is late.
11   IVEC holds 0x100, the packet issued in T        medium    Fixed: an entry takes IVEC or TVEC with every       ``irq_inflight_ivec``,
     writes IVEC = 0x200 and line 2 rises in T.                write up to age 3 applied, held in a register one   ``trap_inflight_tvec``, both with
     Section 6.2 now has that write select the                 cycle ahead of the boundary, so fetch,              the trace decoded
     handler, so the handler's first packet is                 ``o_entry_pc`` and the trace ENTRY carry the
     0x208 in T + 6. The write commits in T + 4,               handler of section 6.2.
     after the boundary at the end of T + 3. The
     Front End, section 4.2, forwards IVEC and TVEC
     only to an entry taken at the end of the
     commit cycle, so by it the handler is 0x108,
     and the Instruction Trace datasheet, section
     2, takes the handler PC of ENTRY from the
     boundary cycle, before the write commits. A
     write of TVEC beside a kernel decode trap is
     the same case.
12   Lines 1 and 5 are enabled. The handler of line  medium    No change. The core has no in-service priority,     ``irq_nest_enable``
     1 saves EPC, ESTATUS and ESEQ and sets IE, and            and the Programming Model, section 6.2, says that
     line 5 rises. The plan, section 4.4, has a                any enabled pending line preempts a handler that
     handler that enables nesting preempted by a               sets IE and that a handler clears the enables of
     higher-priority line, so line 5 waits for the             lower lines in IRQ_ENABLE to hold them back. The
     ``rti`` of line 1. Section 6.2 now takes line             plan's nesting by priority is listed as a
     5 at once, whatever its priority, and the                 limitation in the README.
     handler protocol names no way to hold back
     lower lines.
13   The SU packet beside a kernel decode trap       low       Fixed: a trap writes no ESEQ, so the packet's       ``trap_inflight_epc``
     writes ESEQ. Section 6.1 drops the write, but             write of ESEQ takes effect, and only EPC and
     a trap entry writes no ESEQ (section 6.1 and              ESTATUS drop its writes.
     the Front End, section 4.2), so nothing
     replaces it, against the rule of the same
     paragraph that the packet is ordered before
     the entry. A program that clears the valid bit
     of an ESEQ left by an earlier interrupt in
     that packet keeps the stale kernel, and the
     trap handler's ``rti``, with ESTATUS.MODE
     loose, resumes it (the Coupling Control
     datasheet, section 6.3).
14   CTRL.TRAP_HALT is set, its reset value, and IE  low       Fixed: section 6.1 orders the packet before the     ``trap_inflight_ie_halt``
     is clear. The SU packet beside a kernel decode            boundary whether or not TRAP_HALT is set, and a
     trap sets IE. The boundary writes ESTATUS and             boundary that halts leaves HANDLER as the packet
     clears IE but enters no handler, and section              left it.
     6.1 gives the order of the packet only against
     a trap entry. If its IE goes to ESTATUS the
     program resumes after RUN with IE clear, and
     if it goes to STATUS with IE set, so a pending
     line is taken from E + 2 or not until the
     program sets IE again.
===  ==============================================  ========  ==================================================  ==================================

The following cases were worked through with no finding. A ``csrw`` that clears
IE in c meets a line rising in c - 1 or earlier after the line is accepted, so
it does not issue and becomes the resume point, and a line rising in c or later
stays pending. A ``csrw`` that sets IE in c makes a pending line accepted in
c + 1, with the entry at the end of c + 3, the handler in c + 6 and the set in
ESTATUS. With the line rising in c + 1 the ``csrw`` commits in the boundary
cycle, and ESTATUS takes it through STATUS. A handler that clears IE 1, 2, 3 or
4 packets before its ``rti`` has IE clear for acceptance from the cycle after
the clear until the ``rti`` commits, so no line is accepted between the issue
and the commit of the ``rti``, and with the restores right behind the clear no
line is accepted once a restore has issued. A line that rises in the cycle
before the clear is taken ahead of it and returns to it, which is the case of
finding 9. A nested line accepted while the handler's set of IE is in flight
returns with IE set, because the set reaches ESTATUS. The outer handler has
saved EPC, ESTATUS and ESEQ by then under the protocol. A precise trap of the
packet that carries the ``csrw``, or of an older packet, is taken at the end of
c + 2 or c + 3, ahead of a window that an in-flight set of IE opened, and the
line stays pending. The kill drops the speculative write in its own cycle (the
Front End, section 3.3), so a cancelled set opens no window after the entry,
and a cancelled clear only moves the line to after the trap handler's ``rti``.
A HALT, a step or a breakpoint that meets a window opened by a set of IE takes
its place, the ``csrw`` commits into STATUS, and RUN takes the line as if it
rose in *E* + 1. Beside a kernel decode trap an SU ``csrw`` that clears or sets
IE reaches ESTATUS, EPC names the SU's next packet, and a window that a set
opens from *t* + 1 loses to the trap at the end of *t* + 3. In loose mode the
kernel packet of *T* writes no core CSR. Its ``bpop`` writes a VAGU register
and its ``loop`` the loops of the suspended kernel, as at any entry. For the
hold counts, the cycle in which COUPLING is raised counts no hold, the next
three are blocked, and after the boundary the kernel has ended and the SU is
redirected, so nothing is counted. A kernel decode trap while the SU waits
counts in the same way. Before a precise trap of a kernel packet the holds are
counted up to the boundary, as its issues are, and a pop that an issued push
will serve is counted as a hold until that push commits.

12 Review of the Rti Kernel Rule and the Trace Return Position
==============================================================

The rule for a kernel that still runs when ``rti`` issues, given in the
Programming Model, section 6.2, and the Coupling Control datasheet, sections
2.1 and 6.3, and the RETURN packet that carries the kernel position, given in
the Instruction Trace datasheet, sections 2, 3.6, 4, 7.5, 8 and 10, had the
same review. The requirements, the plan (sections 12 and 13) and its review
were read, with the Instruction Trace and Coupling Control datasheets in full,
the Programming Model (sections 5.3 to 7), the Memory Map (section 4), the
Front End datasheet (section 4.2), the Interface (sections 2.6 and 2.8), the
Trigger and Interrupt Unit datasheet (section 4.3), the Verification document
(sections 2.13, 15 and 16), the Test Plan and sections 9 and 11 of this
document. The cases below were worked through them cycle by cycle. The RTL,
the reference model, the decoder and the tests were not read, and no test was
run. The findings are listed in the following table.

===  ==============================================  ========  ==================================================  ==================================
#    Failing case                                    Severity  Fix or outcome                                      Coverage
===  ==============================================  ========  ==================================================  ==================================
1    A loose-mode program runs kernel S (start       medium    Fixed as proposed in the Instruction Trace          ``trace_rti_drops_suspended`` (an
     0x100, 20 packets), and line 2 suspends it at             datasheet, section 3.6. The decoder picks the       ``rti`` that drops a suspended
     0x105. The handler clears the ESEQ valid bit              column from the kernel that it holds. A suspended   kernel, also in Verilator) and
     and issues ``rti``, which gives RETURN with               kernel takes the column of a suspended kernel       ``trace_rti_nested_suspended`` (a
     *mode* loose, the valid bit clear and                     whatever the walk, and only a kernel held as        nested ``rti`` that keeps one)
     *k_pos* 0. The Instruction Trace datasheet,               running that has not ended by the end of the walk
     section 3.6, calls a kernel running when the              takes the column of a running kernel. The encoder
     walk to *k_pos* has not reached its last                  sends the same fields, so the RTL is unchanged.
     packet, which holds for S at 0x105. The
     decoder therefore takes the column of a
     running kernel and keeps S running, while the
     Coupling Control datasheet, section 6.3, drops
     it. The next KSTART walks S from 0x105 to
     0x113 as issued packets, and a SYNC in between
     fails its kernel check. A nested ``rti`` in
     tight mode over a suspended kernel ends that
     kernel in the decoder in the same way,
     although the core keeps it suspended.
2    A tight-mode program with no kernel takes line  medium    Fixed as proposed. A packet of the ended kernel     ``trap_rti_illegal_tight`` (tight
     3, so ESTATUS.MODE is tight and the ESEQ valid            that cannot issue in t, because it holds on an      row, also at 4 lanes) and
     bit is clear. The handler starts K (start                 empty pop or has a decode cause, is discarded with  ``trap_rti_illegal_eseq`` (valid
     0x140, 6 packets) with ``start_l`` in s, and              the kernel and raises no decode trap (Coupling      bit set)
     packet 0x143, which is ILLEGAL, is in SDI in              Control, section 6.3, Programming Model, sections
     s + 5, the cycle t in which the handler's                 6.1 and 6.2, Verification document, section 2.13).
     ``rti`` issues. The ``rti`` ends K. The                   The sequencer raised the trap before, and its
     Coupling Control datasheet, section 6.3,                  boundary in t + 3 then restored the sequencer to
     issues the SDI packet of an ended kernel in t             its state before the ``rti``, although the trap
     if it can, but does not say whether the decode            did not cancel the ``rti``. The sequencer now
     trap of this packet is taken. If it is, the               discards the packet.
     trap is taken at the end of t + 3 with EPC at
     the ``rti`` target and, by the Programming
     Model, section 6.1, ESTATUS.MODE loose, the
     mode in which the packet would have issued.
     The trap handler's ``rti`` then returns the
     program in loose mode, and its next vector
     packet is a LOOSE_VECTOR decode trap. With
     TRAP_HALT set, its reset value, the core halts
     there instead. If the trap is not taken, the
     program resumes in t + 3 in tight mode. The
     Verification document, section 2.13, and
     ``trap_inflight_rti`` cover only the row in
     which the kernel keeps running.
3    A loose-mode program with the sequencer idle    medium    Fixed as proposed in the Coupling Control, section  ``trace_rti_nested_loose`` (a
     takes line 3, so ESEQ is 0 and ESTATUS.MODE               6.3, and the Programming Model, section 6.2. A      nested entry over the handler's
     loose. The handler saves EPC, ESTATUS and                 nested entry takes ESTATUS.MODE from STATUS, tight  own kernel, resumed by the nested
     ESEQ, starts K (40 packets) with ``start_l``              in a handler over a suspended kernel and loose in   ``rti``)
     and sets IE, and line 1 is taken after 10                 a handler that runs a kernel of its own, which the
     packets of K, which suspends K and writes ESEQ            nested entry suspends and the nested ``rti``
     with K valid. The Programming Model, section              resumes. The trap control already wrote
     6.2, and the Memory Map, section 4, give                  STATUS.MODE into ESTATUS at every interrupt entry.
     ESTATUS the STATUS before the entry, with MODE
     loose, while the Coupling Control datasheet,
     section 6.3, has every nested entry write
     ESTATUS.MODE tight. With loose, the line-1
     ``rti`` resumes K, and the handler's ``wait``
     holds until K ends. With tight, K stays
     suspended, the ``wait`` completes at once
     (Coupling Control, section 2.3), and the
     handler's ``rti``, with the restored
     ESTATUS.MODE loose and the valid bit clear,
     drops K. Its last 30 packets never issue,
     although the handler issued ``wait`` as the
     new text of the Programming Model, section
     6.2, advises.
4    At top level in loose mode with the sequencer   low       Fixed as proposed, with a kernel claimed in t or    ``trace_rti_ends_trigger`` (D = t,
     idle and IE and HANDLER clear, a program                  t - 1 counted as running. The ``rti`` ends it       tight) and
     writes ESTATUS 0x0 (MODE tight) and EPC, and              before its first packet, ``cancelled`` pulses in    ``trace_rti_ends_trigger_before``
     trigger entry 0 falls due in D = t - 1 with               D + 2 and the entry is late (Coupling Control,      (D = t - 1). No program has the
     its kernel T resident. The start claims the               sections 6.3 and 7, Trigger and Interrupt Unit,     valid bit set.
     sequencer in D, and the ``rti`` that issues in            section 4.3, Programming Model, sections 6.2 and
     t ends T before its first packet, which is due            7), and KSTART and the RETURN are followed by no
     in t + 1. The Coupling Control datasheet,                 KDROP (Instruction Trace, sections 3.5 and 3.6).
     section 7, pulses ``started`` when that packet            The coupling control gave a claim in t priority
     is not blocked, the Trigger and Interrupt Unit            over the ``rti``, and it pulsed ``started`` for
     datasheet, section 4.3, cancels a start only              the ESEQ kernel that an ``rti`` in D + 1 resumed.
     at an interrupt or halt boundary, and neither             Both are mended.
     names an ``rti``. The start therefore gives
     either ``started`` with no packet and no late
     event, or a late event. In the trace the
     RETURN ends T with *k_pos* 0, and a KDROP in
     t + 1, which section 3.5 of the Instruction
     Trace datasheet sends for a start dropped when
     its first packet is due, finds no kernel to
     end. A claim in D = t meets the ``rti`` in its
     own cycle with the same outcome. The
     Programming Model, section 6.2, states the
     rule only for a kernel that the handler
     started.
5    A handler entered with no kernel suspended      low       Fixed as proposed in the Coupling Control, section  ``trace_rti_cancelled_resume`` and
     starts K, writes ESEQ with kernel S valid and             6.3, the Programming Model, section 6.2, and the    ``trap_rti_cancelled_swap``
     ESTATUS.MODE loose, and issues ``rti`` in t in            Verification document, section 2.13. A cancelled    (STATUS read in the trap handler,
     a packet that also holds a misaligned load.               ``rti`` returns the sequencer to its state before   also in Verilator and at 4 lanes)
     The ``rti`` ends K and resumes S, and the trap            the ``rti``, the trap ends the running kernel, and
     taken at the end of t + 3 cancels it. The                 the ESEQ kernel is not suspended. The sequencer
     Programming Model, section 6.1, cancels every             already restored that state.
     change of the packet, so K is running again
     and the trap ends it, which leaves the
     sequencer idle. The Verification document,
     section 2.13, suspends again a kernel that the
     ``rti`` resumed, so the model holds S
     suspended. STATUS.SUSPENDED read in the trap
     handler then gives 1 where the first reading
     gives 0, and a ``start_l`` there is a
     HANDLER_COUPLING decode trap. The SYNC after
     that ENTRY differs in the same way from the
     decoder, which undoes the RETURN.
6    The encoder is in the overflow state, the FIFO  low       Fixed as proposed. Section 8 says that outside the  ``unit_trace_s1`` to ``_s3`` (drop
     has 100 bytes free and the pack and write                 overflow state, and after the SYNC that follows an  and recovery)
     stages are empty. A cycle with one SU atom                enable, a cycle is always written when 58 bytes
     counts 8 bytes. The Instruction Trace                     are free. Sections 6 and 7.2 are unchanged.
     datasheet, section 8, now says that every
     cycle is written while 58 bytes are free, but
     section 7.2 drops every cycle in the overflow
     state until 128 bytes are free, and section 6
     writes no packet before the SYNC of an enable.
     A reference written from section 8 writes this
     cycle.
7    The Verification document, section 15.4, gives  low       The Verification document, sections 15.4 and 16.2,  ``unit_trace_largest_s1``,
     the largest cycle as 57 bytes with a drop                 already gave 58 and 57 and the largest cycle        ``unit_trace_s1`` to ``_s3``
     below 57 free. Section 16.2 runs the worst                measured on the 8-byte RETURN. The Test Plan now    (worst part)
     cycle at levels that include 57 and 56 and                gives 58 and 57, and the README the figures of
     fails the run unless both are reached, and the            section 15.4, which
     Test Plan gives the same levels. With RETURN              ``make sim TEST=unit_trace_largest_s1`` gave again
     at 8 bytes the boundary moves to 58 and 57, so            on this encoder.
     the level at which the largest cycle is just
     written is no longer required, and the figure
     of ``make sim TEST=unit_trace_largest_s1``
     belongs to the encoder before the change.
===  ==============================================  ========  ==================================================  ==================================

An earlier draft, in which RETURN moved the kernel reference point only when
it resumed a kernel, had a review of its own. It found that the decoder could
not tell whether a kernel that a handler started had ended before an ``rti``
that resumes another kernel, and that no document said what an ``rti`` does
to a kernel that runs when it issues. The text reviewed here answers both
with the kernel position of RETURN and the rule of the Programming Model,
section 6.2.

The following cases were worked through with no finding. The RETURN payload
of 50 bits fits 7 bytes after its header, and *k_pos* of 8 bits holds a run of
at most 128 kernel packets. The largest cycle, recomputed from the packet
lengths, is 8 + 5 + 4 + 8 + 1 + 12 + 7 + 4 + 5 + 4 = 58 bytes, below the 64-byte
write port and the 128 free bytes of a recovery, and an interrupt with its
``rti`` writes 20 bytes besides atoms. A SYNC cycle (44 bytes) and an END cycle
(13 bytes) hold no RETURN and are unchanged. In the tight row, an ``rti`` that
issues 2 cycles after ``start_l`` gives *k_pos* 1 from the KSTART and ends the
kernel after its first packet, and one that issues 1 cycle after it gives
*k_pos* 0 and ends the kernel with no packet, both of which the decoder
follows. An ``rti`` beside a last packet whose SLP0 branches back gives the E
atom in group 3 and *k_pos* 0, and the kernel ends in the tight row, while a
last packet with no branch back has ended the kernel by itself, with the same
result in every row. A precise trap that cancels the ``rti``, from a kernel
packet of *t* - 1 or *t* or with the ``rti`` in the kill cycle, where RETURN
and ENTRY share a cycle, gives ENTRY a kernel position counted from the RETURN
and a drop count that reaches back over it, which section 10, step 4, undoes.
Because the ``rti`` issues with IE clear, no line is accepted before *t* + 4,
and a later entry suspends the running or resumed kernel at a packet that the
decoder reaches. A trace enabled for the cycle of the ``rti`` writes no RETURN,
and its first SYNC, in *t* + 1, holds the state after the ``rti``. With K_EN
switched in that cycle, or the cycle dropped, the kernel stream is taken from
the next SYNC. A group 5 packet after a RETURN of its cycle has kernel
position 0, as the moved reference point gives. SLP0 and SLP1 keep the state
that the ended kernel left, which the decoder holds, and the ESEQ kernel of
the loose row with the valid bit set loops from that state. The queue keeps
its words across kernels (Programming Model, section 5.4), so words that an
ended kernel did not pop stay at the head. A kernel breakpoint on the packet in
SDI blocks issue from its own cycle (Interface, section 2.8), so the ``rti``
does not issue beside it. The rule is stated in the Programming Model,
section 6.2, the Coupling Control datasheet, section 6.3, and the Instruction
Trace datasheet, section 3.6, and the three agree in every other case worked
here.

In the loose row with the valid bit clear, a kernel that the handler leaves
running holds the interrupted program's ``start_l`` until it ends, makes a due
trigger late, and turns an ``ibpf`` over its packets into a KERNEL_OVERWRITE
decode trap. These follow from the rules as written and are not listed as
findings, but the Programming Model, section 6.2, could name them beside its
advice to issue ``wait`` before the ``rti``. The Programming Model,
section 6.2, now names them beside that advice.

13 Review of the Kernel Start and End Rules
===========================================

The rules for a trigger start, for an ``rti`` that ends a kernel and for the
due cycle of a kernel's first or resumed packet were stated in several
documents that had drifted apart. They were rewritten so that each is stated
once: the Coupling Control datasheet, section 7, gives the outcome of a
trigger start for each cause in a table, and the Programming Model (sections
5.3, 6.1, 6.2 and 7), the Trigger and Interrupt Unit datasheet (sections 2 and
4.3), the Instruction Trace datasheet (sections 2.2, 3.1, 3.5 and 3.10), the
Front End datasheet (section 4.2) and the Interface (sections 2.6 and 2.8)
refer to it. A reading of the documents alone before the rewrite listed
twelve places where they disagreed, and the rewrite answers each. Three
behaviours were decided rather than read from the earlier text. A cancelled
start is cancelled, and its late event recorded, in *D* + 2 whatever cancels
it, which the RTL gave and the reference model now gives. The start decision
reads STATUS.HANDLER from the register, so after a handler's ``rti`` issued in
*r* an entry can start only from *r* + 5, which the RTL gave and the model now
gives. At a precise trap ESTATUS.SEQ_BUSY never shows a late start, which the
model gave and trap control now gives.

The rewritten text had the review of this section. It read the changed
sections in full with the Trigger and Interrupt Unit datasheet (sections 2
and 4), the Instruction Trace datasheet (sections 2.2, 3.5 to 3.8, 3.10, 4, 5
and 10), the Front End datasheet (sections 4.1 to 4.3), the Interface
(sections 2.3, 2.6 and 2.8) and the README, the header comments of the
programs that place an ``rti``, a trap or a window against a trigger start,
and the model's trigger decision and cancel steps. It ran 58 programs of the
project with ``make sim``, all of which passed, and 15 programs of its own
against the model and the RTL. The RTL was not read, and the Verilator and
4-lane builds, the netlist, the proofs and the full test list were not run.
The findings are listed in the following table.

===  ==============================================  ========  ==================================================  ==================================
#    Failing case                                    Severity  Fix or outcome                                      Coverage
===  ==============================================  ========  ==================================================  ==================================
1    A claim in *D* whose *D* + 2 a halt or          high      Decided: a late start never shows in                ``trig_edge_trap_window``,
     interrupt window blocks, with a misaligned                SEQ_BUSY (Coupling Control datasheet, section 7,    ``trig_edge_trap_window_halt``
     ``ldw`` in *D* - 1 whose boundary falls at the            last paragraph). Trap control clears SEQ_BUSY for   (also in Verilator and at 4 lanes)
     end of *D* + 2. The start is cancelled and                a cancel in the boundary cycle and for the state
     late, but ESTATUS reads 0xa in the RTL and 0x2            saved for an ``rti`` in the cycle after a claim
     in the model, and the text gives no single                (Front End datasheet, section 4.2), laid out again
     answer.                                                   and proved equal. The model kept 0x2.
2    A tight ``rti`` in *D* that ends the claim,     high      The same rule gives 0x2 in every such case. The     ``trig_edge_rti_d0_trap_d1``,
     cancelled by a precise trap at the end of                 model was mended, and with the ``rti`` in *D* + 1   ``trig_edge_rti_d0_trap_d2``,
     *D* + 2. ESTATUS reads 0x2 in the RTL and 0xa             the RTL was (finding 1). Section 7 now says that    ``trig_edge_rti_d1_trap_d1``,
     in the model, while with the ``rti`` one cycle            the late event stands when the trap cancels the     ``trig_edge_rti_d1_trap_d2``,
     later both read 0xa.                                      ``rti``.                                            ``trap_precise_seq_rti_trigger``
3    An ``rti`` in *D* or *D* + 1 that ends the      medium    The table of section 7 is ordered by precedence,    ``trig_edge_rti_d0_halt_d1``,
     claim beside a halt window that blocks                    the first row that applies decides, and KDROP is    ``trig_edge_rti_d1_halt_d2``
     *D* + 2. Two rows of the table apply with                 sent only for a cancel by a window, with an
     different trace packets.                                  example.
4    The Programming Model, section 7, cancels a     low       Section 7 names the window that blocks the          ``trig_edge_irq``,
     start when issue is stopped in the due cycle,             decision cycle as a refusal and the window that     ``trig_edge_halt``
     which a window with its boundary at the end of            first blocks the due cycle as a cancel.
     *D* + 1 also does, while the Coupling Control
     datasheet refuses it.
5    Rules stated twice: the breakpoint cancel in    low       The Interface, section 2.8, refers the breakpoint   documents only
     the Coupling Control datasheet and the                    case to the Coupling Control datasheet. The
     Interface, the 4-cycle figure in two                      4-cycle figure stays in the Programming Model for
     documents, and the KDROP rule in the Trace                the program's view and in the Trigger and
     datasheet and the table.                                  Interrupt Unit datasheet for the port, and the
                                                               Trace datasheet gives the KDROP rule with a
                                                               reference to the table.
6    "Issues" where a first packet is only due       low       Sections 2.2 and 3.4 say "due", and the section 9   documents only
     (Coupling Control, sections 2.2 and 3.4), and             row gives the excuses of ``a_resume_after_copy``.
     the section 9 row of ``a_resume_after_copy``.
7    Cases the text gets right that no program       low       Each is now a program of the project.               ``trig_edge_first_decode``,
     covered: a triggered first packet with a                                                                      ``dbg_wp_trig_d0`` to ``_d2``,
     decode cause, a watchpoint request in *D* to                                                                  ``couple_rti_due_startl_issue``,
     *D* + 2, and a ``start_l`` whose first packet                                                                 ``couple_rti_due_startl_hold``
     issues or holds beside an ``rti`` in *s* + 2.
8    A confirmed start whose kernel never keeps a    low       The Programming Model, section 7, has a note on     ``trig_rti_held_d2``,
     packet records no late event, a ``csrr`` of               both points, and the Coupling Control datasheet,    ``trap_precise_trig_d2``,
     STATUS reads HANDLER clear from *r* + 3 while             section 10, lists the breakpoint on a triggered     ``trig_edge_rti_r4``,
     entries due in *r* + 3 and *r* + 4 are                    kernel's first packet.                              ``trig_edge_bp``
     refused, and a breakpoint on a triggered
     kernel's first packet makes the entry late.
9    A misaligned ``stw`` in *D* - 1 that matches a  low       The Interface, section 2.8, says that a             ``dbg_wp_trap`` (a watched
     watchpoint: the first packet issues in                    misaligned or out-of-range scalar access is never   misaligned ``ldw``)
     *D* + 2, although section 2.8 says that a                 performed and matches no watchpoint, as the
     match cancelled by its own precise trap still             scalar unit gives.
     blocks *t* + 3.
===  ==============================================  ========  ==================================================  ==================================

The runs behind the decided rows found two faults of the model that the
documents settle without a decision. A late event recorded at a trap boundary
lost its pending line 31, and an interrupt request behind an older trap did
not refuse or cancel a trigger start as its window does. Both were mended.
The simulation checks stopped three legal runs on the way: the issue-order
check's start latency and return checks and the sequencer's
``a_resume_after_copy``, each now excusing only the packet or ``rti`` that
the documents discard (Verification document, section 12.5).
