=================================
Meilen-VDSP Verification
=================================

1 Flow
======

A test is an assembly program in ``dv/tests/cases``. The assembler turns it into
a load image, a check list and an optional stimulus file. The reference model
runs the program from these files and writes a commit log and a memory image.
The testbench loads the same image through the AXI subordinate, starts the core
through APB, drives the stimulus, writes its own commit log from the trace nets,
and after the last halt (section 2.4) reads the checked regions back through the
AXI subordinate. A test passes when both logs and both images are identical and
neither side reported an error.

In every test the assertions ``a_outputs_known``, ``a_read_data_known`` and
``a_write_data_known`` of ``tb_top`` require every output of ``mvd_top`` to be 0
or 1 in every cycle after the first clock edge in reset (Meilen-VDSP
Interface, section 1). The simulator's RAM models start unknown, so two data
payloads are exempt while they may carry bytes that the test never wrote:
``o_s_rdata`` while ``o_s_rvalid`` is high, and ``o_m_wdata`` from the first
cycle with ``o_m_wvalid`` high after the latest reset. Only the simulator's
four-state runs check these assertions, because Verilator has no unknown value.

2 Files
=======

2.1 Load image
--------------

The load image (``.load``) has one line per 64-bit word, as an AXI subordinate
byte address and the word, both in hexadecimal (``00010008 0123456789abcdef``).
Addresses are 8-byte aligned and follow the AXI subordinate map. Words at
0x8000_0000 to 0x8FFF_FFFF belong to the testbench memory on the AXI manager
port (section 5) and are written into it directly.

2.2 Check list
--------------

The check list (``.check``) has one line per region, as a start address and a
length in bytes, both in hexadecimal and 8-byte aligned. The assembler fills
every checked byte that the program does not initialise with zero in the load
image, so every checked byte is defined. A region in the testbench memory is read
back directly from it.

2.3 APB set-up
--------------

The APB set-up file (``.apb``) has one write per line, as a register offset and
a value in hexadecimal. The testbench performs the writes in order before it
writes CTRL.RUN, and the model applies them at the start. It is used to clear
CTRL.TRAP_HALT and to set START_PC. A set-up write to the counter window has no
lasting effect, because the testbench clears the counters after the set-up
(section 2.11).

2.4 Stimulus
------------

The stimulus file (``.stim``) has one event per line, at a cycle counted from
the run cycle *E* of the programming model. The events are listed in the
following table.

==============================  ==========================================================
Event                           Meaning
==============================  ==========================================================
``<c> irq <line> <0|1>``        drive ``i_irq[line]`` from cycle c
``<c> time <value> <step>``     from cycle c, ``i_sys_time`` starts at value and adds step
                                every cycle (hexadecimal value, decimal step)
``<c> axiw <address> <words>``  AXI subordinate write burst of the 64-bit words to the
                                template region, started after cycle c (hexadecimal)
``<c> axir <address> <beats>``  AXI subordinate read burst of the template region, started
                                after cycle c (hexadecimal address, decimal beats)
``<c> apb <offset> <value>``    APB write whose access phase is cycle c (hexadecimal
                                offset and value without a prefix). An optional last
                                field gives the byte strobes as one hexadecimal digit
                                (``e`` leaves byte 0 out), and all four are set without it.
``<c> apbr <offset>``           APB read whose access phase is cycle c, logged as a B
                                event (hexadecimal offset)
``<c> atready <0|1>``           hold ``i_atready`` low from cycle c, or release it to the
                                sink's default (section 15.1)
``<c> flush``                   raise ``i_afvalid`` in cycle c and hold it until
                                ``o_afready``
==============================  ==========================================================

Without a ``time`` event ``i_sys_time`` is 0 in cycle *E* and counts up by 1.
An ``apb`` or ``apbr`` event needs c of 3 or more, and two of them must lie at
least 2 cycles apart. The model follows writes to CTRL, START_PC,
PARITY_INJECT, PARITY_INJ_HI, the debug group, the DMA window and CNT_CTRL, and
any other offset is a program error. A write with a strobe clear is followed
only for CTRL, whose fields all lie in byte 0, so that such a write without
strobe 0 has no effect. It answers reads of ID, CTRL, STATUS, TRAP_CAUSE,
TRAP_PC, START_PC, TRAP_TVAL, PARITY_INJECT, PARITY_INJ_HI, the debug group
and the trace registers (section 15.1).

A run can halt several times, because a stimulus write of RUN or STEP starts the
core again. Every rise of ``o_halted`` is logged as an H event. The test ends at
the first H after the last stimulus write to CTRL with RUN or STEP set, once
every ``apb`` and ``apbr`` event has been performed, so a program may read and
write registers after its last halt. A program without such writes ends at its
first halt. The testbench then reads the registers of the S, G and K lines and
the checked regions, and logs those lines at the cycle of that final H.

An AXI event has no fixed cycle at the memory, so it owns a window of 64 cycles
from c. The testbench starts each event after its cycle, with an ID of its own,
and fails the test when a burst gets a response other than OKAY or has not
completed by cycle c + 64. The
model applies a write in cycle c and reads the templates for a read in cycle c.
It reports a program error when a ``vshuf`` of a template that an AXI write
covers, or a ``vtm.wr`` of a template that any AXI event covers, falls inside the
window (from issue to commit for ``vtm.wr``).

2.5 Commit log
--------------

The commit log has one line per event. Each line starts with the cycle relative
to *E* as eight decimal digits, followed by a kind letter and its fields, all
hexadecimal and zero-padded to the field width. Both sides sort their log with
the C locale before comparing. The kinds are listed in the following table.

=====  ===========================================  ==========================================
Kind   Fields                                       Event
=====  ===========================================  ==========================================
I      stream (1 digit), PC (3)                     packet issue
R      register (2), data (8)                       SRF write
P      predicate (1), value (1)                     scalar predicate write
D      address (4), size in bytes (1), data (8)     scalar store commit
V      register (2), byte mask (16), data (128)     VRF write
Q      predicate (1), byte mask (16), value (16)    vector predicate write
A      accumulator (1), data (20 per lane)          accumulator write, lane ``LANES`` - 1 first
M      address (5), byte mask (16), data (128)      vector store commit
C      CSR number (3), data (8)                     CSR write, VAGU update, ``vbfp`` result
                                                    (SC0 or SC1, and BEXP), ``mcfg`` (MCFG)
X      column (1), matrix (1), index (1),           MMRF write by ``mwr`` or ``vld.m``
       data (128)
W      template (2), data (96)                      template write by ``vtm.wr``
O      level (1)                                    ``o_irq`` changed, logged only in a test
                                                    whose DMA the model times (section 7.4)
Y      address (8), data (16)                       AXI read beat of an ``axir`` event, logged
                                                    at the event's cycle
T      cause (2), PC (3), TVAL (8)                  trap taken, or interrupt entry
H      (none)                                       ``o_halted`` rises, at every halt
S      STATUS (2), TRAP_CAUSE (2), TRAP_PC (3),     APB registers read after the final halt,
       TRAP_TVAL (8), START_PC (3)                  logged at the cycle of the final H
B      offset (3), data (8)                         APB read of an ``apbr`` event, logged at
                                                    the event's cycle
G      channel (1), STATUS (2)                      DMA channel status read once every channel
                                                    is idle after the halt, logged at the
                                                    cycle of H
K      CSR number (3), value (8)                    debug counter read after the halt, logged
                                                    at the cycle of H (section 2.11)
=====  ===========================================  ==========================================

An interrupt entry is logged as a T event whose cause is 0x20 plus the line,
with EPC as its PC and ESEQ as its TVAL. An MMRF write and an ``mcfg`` are logged
in the cycle in which they land (issue + 6), and an X event gives the operation's
own matrix and index, not the physical words. Wide data is written most
significant byte first. A register written with the
same value is still an event. A write that loses to a higher-priority port in the
same cycle (Programming Model, section 4.4) is not an event, and a D event shows
zero above the store's size. Writes to r0 and p0 are not events.

2.6 Memory image
----------------

The memory image has the format of the load image and holds every checked region
in address order.

2.7 Expected program errors
---------------------------

A program that breaks a rule on purpose names the error in a comment line of
its source, as ``; expect error: in-flight read of template 5``. Such a test
passes only when the model exits with a program error and reports exactly one
message, which contains the given text. The simulation is not run, because the
specification gives the RTL no defined result for such a program.

2.8 Test options
----------------

A program line that starts with ``;!`` gives an option to the test runner. The
options are listed in the following table.

==============================  ==========================================================
Option                          Meaning
==============================  ==========================================================
``;! background off``           run without the background DMA of section 6
``;! plusargs <plusargs>``      add simulator plusargs, ahead of those of the runner
``;! reference dma <args>``     check the DMA results with ``dv/dma_reference.py``
``;! dma timing``               time the DMA in the model (section 7.4), which needs
                                ``background off``
``;! trace off <reason>``       run with the trace off and without its decode
``;! decode off <reason>``      trace the program but do not decode the capture
``;! trace expect NAME=N``      fail the decode unless it counts at least N of NAME
                                (section 15.2)
``;! trace expect NAME==N``     fail the decode unless it counts exactly N of NAME
``;! kb_fft data D scratch S``  D and S of one ``kb_fft`` call, one line for each call
                                in call order (section 8.4)
==============================  ==========================================================

2.9 Parity in the model
-----------------------

The model keeps the parity of every VMEM byte and the delayed-store buffer of
each half as the Vector Memory document, sections 4 and 5, describes them. A
committed store can drain from the cycle after its commit, in the first cycle
whose port slot is idle or is taken by a store. A store that takes over every
byte of an older entry leaves that entry empty, and an empty entry is dropped.
The model takes a vector load's parity trap when a byte of its access size
comes from the RAM with bad parity. A checked byte with bad parity is a program
error, because its read-back would be answered with SLVERR.

2.10 Debug in the model
-----------------------

The model follows run, halt, step, breakpoints and watchpoints as the
Meilen-VDSP Interface, sections 2.3 and 2.8, gives them. A write of RUN or STEP
takes effect when the core is halted in its access cycle, from the cycle of H
on, and a write of HALT when it is not. A debug register write takes effect in
the cycle after its access cycle. Watchpoints compare the bytes of every access
that reaches its memory with the registers of cycle *t* + 2, and a match raises
its request in *t* + 3 unless a precise trap of *t* or older is pending or has
cancelled the packet.

The model does not follow the cases of the following table, which the
specification leaves open or which the testbench cannot time. It reports each
as a program error, so a test must keep them out.

=================================================  ===========================================
Case                                               Reason
=================================================  ===========================================
``apbr`` of CTRL, STATUS, TRAP_CAUSE, TRAP_PC,     the cycle in which these change at a halt
TRAP_TVAL or START_PC before the cycle after H,    or a start is not architected
or while the core runs
START_PC written while the core runs               the halt PC load has no top-level cycle
CTRL.HALT or CTRL.STEP in the APB set-up           the set-up precedes the first RUN
an access to a reserved word of the debug group    answered with ``o_pslverr``, which the
                                                   testbench counts as an error
=================================================  ===========================================

The random programs ``rand_dbg_<seed>`` take a program of the ``rand_couple``
generator with the same seed, with its interrupts, and add a breakpoint on one
packet of the main program and one on a kernel packet, and watchpoints on one
word and one line of the stores that end the program. A HALT write at a random
cycle stops the core first. After every debug halt the program reads DBG_CAUSE
and START_PC and then writes STEP or RUN, and after a RUN usually a HALT at a
random later cycle. The generator places each halt on the model's timeline, so
it needs the model built, and it retries a HALT that the model cannot follow.
After 14 halts it clears the breakpoints and watchpoints and lets the program
run to its end.

The programs ``rand_dbgmem_<seed>`` are built the same way from kernels that
also load and store. Each kernel stores one source vector into a slice of its
own at VMEM 0x1000 and loads at most once from VMEM 0x21000 into a register of
its own, and WP1 watches a byte of one of these accesses.

2.11 Debug counters
-------------------

The testbench writes CNT_CTRL with RUN and CLEAR set in an APB access whose
access phase is cycle *E* - 3, after the set-up writes and just before the RUN
write, and it fails the test when the two are not exactly 3 cycles apart. Every
counter therefore starts from zero at a cycle that the model knows, and
CNT_HOLD_DEBUG reads 5 from *E* + 3 on.

After the last halt (H), and before it waits for the DMA, the testbench reads
CNT_CTRL, CNT_CYCLE_LO, CNT_CYCLE_HI and CNT_ISSUE_SU to CNT_LATE_TRIG through
APB and logs one K event for each, with the value that the register holds in
cycle H + 1. From H + 1 on, while RUN is set, CNT_CYCLE and CNT_HOLD_DEBUG of the
halted core gain exactly one a cycle and no other counter moves. A read whose
access phase is in cycle *r* is therefore logged less *r* - H - 1 for these
two counters and as read for the others. The model counts the events of the
following table with the rules of the Meilen-VDSP Interface, section 2.6, and
logs the values that it holds in H + 1.

==================  ==============================================================
Counter             Event of cycle *t* in the model
==================  ==============================================================
CNT_ISSUE_SU        an SU packet issues (an I event of stream 0)
CNT_ISSUE_SEQ       a kernel packet issues (an I event of stream 1)
CNT_HOLD_WAIT       the SU packet is held by ``wait``
CNT_HOLD_START      the SU packet is held by ``start_l``
CNT_HOLD_PUSH       the SU packet is held by a push to a full queue
CNT_HOLD_DEBUG      ``o_halted`` is high
CNT_HOLD_POP        the kernel packet is held by an empty pop
CNT_HOLD_REFILL     the kernel that an ``rti`` resumes is not yet resident, from the
                    cycle after the ``rti``
CNT_LATE_TRIG       one event for each trigger entry with a late event
==================  ==============================================================

Three programs check that no hold is counted in a cycle in which either
stream reports a decode trap. ``cnt_coupling_pop`` reads the counters in a
handler after COUPLING traps of ``wait`` and ``start_l`` beside an empty pop,
and ``cnt_coupling_pop_halt`` reads them after the halt of such a trap with
TRAP_HALT set. ``cnt_hold_decode_trap`` reads them after kernel decode traps
beside each hold of the SU and after an SU decode trap beside an empty pop.

A ``csrr`` of a counter returns the value held in its issue cycle and is
compared through its R event. A ``csrw`` of CNT_CTRL takes effect at the end of
its commit cycle and wins over an APB write of the same cycle. A stimulus
``apb`` write of CNT_CTRL takes effect at the end of its access cycle.

Once every channel is idle after the halt, the testbench reads CNT_DMA_BEATS,
requires it to equal the beats that it saw on the manager port since reset,
counted with the same rules for RUN, CLEAR and the delay of one cycle, and
logs it as a K event. The model gives the value in three cases, and the
runner compares the K event wherever the model gives one:

* a program whose DMA the model times (section 7.4) counts every beat of the
  model's engine;
* a program without the background DMA and without that timing counts ACNT /
  32 x BCNT x CCNT beats for each AXI side of every transfer that ended with
  DONE (none for an invalid descriptor), and the model reports a program error
  when the total is not fixed (a transfer that ends with an AXI or parity
  error, a channel started in the APB set-up, or a CNT_CTRL write while a
  program channel may run);
* a program beside the background DMA counts the beats of the background
  channels, which the model times from the STARTs that the testbench records
  (section 6), unless the program starts a channel of its own or the manager
  port has random delays, because neither is timed beside the background.

A ``csrr`` of CNT_DMA_BEATS is a program error while any channel may move beats
and the model does not time the DMA, which includes every program with the
background DMA.

A ``csrr`` of CNT_CTRL in the commit cycle of a ``csrw`` to it returns the
written RUN bit, and a ``csrr`` of a counter in the commit cycle of a CLEAR
still returns its count, which is cleared from the next cycle.

The following are not compared. The
carry of CNT_CYCLE into its upper word and the wrap of the 32-bit counters need
2^32 cycles, and they are checked by the counter unit test only. A late trigger event between H and the reads would be
counted by the RTL but not by the model, so a program must not leave an entry
armed at the halt whose time is reached before the reads.

2.12 Model checks
-----------------

The test ``model_check`` of ``make test`` runs the model's own checks of the
following table after the shared model build. It fails when any of them fails
or cannot run.

====================  ===============================================================
Script                Check
====================  ===============================================================
``check_numeric.py``  element arithmetic of the model's self-test against NumPy
``check_mmrf.py``     every row and column of every MMRF order and one shuffle at
                      every grain against NumPy, and the lane limit of ``vmov.s``,
                      at 16 and 4 lanes
``check_rules.py``    the loop program rules of the Programming Model, section 4.5,
                      on programs that keep them and on programs that break them
====================  ===============================================================

At 4 lanes ``check_mmrf.py`` places its VMEM data and reads its results
through the line map of section 9.2, as the generators do.

The model reports a ``loop`` that rewrites an active loop whose END is one of
the next two addresses or one of the next two packets in issue order. The two
differ when the ``loop`` packet is itself an END that branches back, as in
``ctl_err_loop_end`` (its own loop over a two-packet body) and
``ctl_err_loop_shared_end`` (the outer loop of an END that an inner loop of two
packets shares). The model evaluates an END without the loop write of the END
packet itself, because fetch evaluates the END before that packet issues, so a
``loop`` in the last pass of the loop that it rewrites is legal
(``ctl_loop_end_rewrite``).
A ``loop`` in the END of its own loop in an earlier pass is legal over a body of
three packets (``ctl_loop_end_rewrite_pass``, ``couple_slp_end_rewrite``), and
so is one at an END that LP1 shares (``ctl_loop_shared_end_rewrite``), one whose
END packet traps (``ctl_loop_end_rewrite_trap``), one followed at once by an
interrupt or a debug halt (``ctl_loop_end_rewrite_irq``,
``ctl_loop_end_rewrite_halt``) and one with a false predicate in a one-packet
body (``ctl_loop_end_rewrite_pred``). These programs are compared with the RTL.
A second ``loop`` of a loop whose setup is still in flight is an in-flight write
(``ctl_err_loop_inner_rewrite``), and a ``halt`` in an END packet has its END
evaluated (``ctl_halt_loop_end``).

2.13 Entry order in the model
-----------------------------

The model decides an interrupt in the cycle after its line is sampled, and no
packet of the interrupted context issues from that cycle on. For the decision
it takes IE from the youngest ``csrw`` of STATUS that issued in an earlier cycle
and has not yet committed, and otherwise from the committed STATUS. An ``rti``
issued in *r* restores IE and HANDLER for acceptance at its commit in *r* + 4,
while a ``csrr`` of STATUS in its target packet (*r* + 3) already reads them
and is no in-flight read. A ``csrw`` of STATUS in the target packet is younger
than the restore and wins (Programming Model, section 6.2).

The packet issued in the cycle before the decision commits after the entry.
The model writes the entry's EPC, ESTATUS, ESEQ and STATUS in the cycle after
that commit, so the entry's values replace those that the packet wrote. It sets
ESTATUS.IE, because the entry is taken only with IE set as acceptance sees it,
and it reads the handler address from IVEC after the commit.

A kernel decode trap is taken in the commit cycle of the SU packet issued beside
it, after that commit. ESTATUS therefore takes STATUS with the IE of the
packet's ``csrw`` or the IE and HANDLER that its ``rti`` restores, the trap
writes EPC and ESTATUS over the packet's writes, the packet's write of ESEQ
stays, and the handler address is read from TVEC (Programming Model, section
6.1). With TRAP_HALT set the boundary is the same, and HANDLER keeps the value
that the packet left. A packet in flight at either entry still logs its C
events in its commit cycle with the values that it wrote.

A precise trap cancels an ``rti`` of its own packet or a later one, whose
restore the model's visible STATUS holds from *r* + 1. The trap therefore takes
ESTATUS from the committed STATUS and returns the sequencer to its state before
the ``rti`` issued. A kernel that was suspended then is suspended again. A
kernel that was running, which the ``rti`` ended, runs again and the trap ends
it, so a kernel that the ``rti`` resumed from ESEQ beside it is not suspended
(Programming Model, section 6.2). A ``csrw`` of STATUS in a cancelled packet still counts for
acceptance until the trap is taken. When the faulting packet, issued in *c*,
sets IE with a line pending, both streams stop from *c* + 1 and the trap takes
the boundary, leaving the line pending. When it clears IE, the packets of
*c* + 1 to *c* + 3 issue and are cancelled.

An ``rti`` with ESTATUS.MODE loose and the ESEQ valid bit clear drops only a
suspended kernel, so a kernel that the handler started runs on, and its packet
beside the ``rti`` still issues or traps. An ``rti`` that ends a running kernel
discards that kernel's packet in SDI when it cannot issue beside the ``rti``,
and no decode trap is taken for it. A kernel that a trigger claims in *r* or
*r* - 1 counts as running, and the ``rti`` that ends it makes the trigger entry
late with no kernel packet. An ``rti`` issued with IE set as
acceptance sees it is a program error.

The programs of the following table place a line, a kernel decode trap or a
precise trap against a packet in flight. In the table, *c* is the issue cycle
of the ``csrw`` named and *r* that of the ``rti``.

============================  ==============================================================
Program                       Cases
============================  ==============================================================
``irq_inflight_ie_clear``     a ``csrw`` that clears STATUS.IE in *c*, with line 0 rising in
                              *c* - 2, *c* - 1, *c*, *c* + 1 and *c* + 2, and STATUS read 12
                              packets after *c*
``irq_inflight_ie_set``       a ``csrw`` that sets IE while it is set, with line 0 rising in
                              *c* - 1, *c* and *c* + 1 and line 1 rising 7 cycles after
                              line 0, as the handler starts
``irq_inflight_nested``       a line-1 handler that saves its state, sets IE, clears it in
                              *c* as line 0 rises, and restores ESEQ, ESTATUS and EPC before
                              its ``rti``, with line 2 rising in *r* - 1
``irq_inflight_restore``      a line-1 handler that clears IE in *c* and restores EPC,
                              ESTATUS and ESEQ in *c* + 1 to *c* + 3, with line 0 rising in
                              *c* + 1 at one entry and *c* + 2 at the next. Its ``rti``
                              issues in *c* + 7, the first cycle in which it may read the
                              restored ESEQ.
``irq_inflight_ivec``         a ``csrw`` of IVEC in *c*, with line 2 rising in *c* - 1, *c*
                              and *c* + 1
``irq_inflight_epc``          a ``csrw`` of ESEQ, ESTATUS or EPC in *c* as line 0 rises
``irq_rti_csrr_status``       a ``csrr`` of STATUS at which line 0 is taken, read in *r* + 3
                              after the handler's ``rti``, and the same for line 1, whose
                              handler clears ESTATUS.IE
``irq_rti_clear_ie``          a ``csrw`` that clears IE at which line 0 is taken, with line 1
                              rising in the handler, so that the clear issues in *r* + 3 and
                              line 1 waits for the program's next set of IE
``irq_rti_set_ie``            a kernel decode trap taken with IE clear whose EPC is a
                              ``csrw`` that sets IE, with line 1 pending, which is accepted
                              in *r* + 4
``irq_nest_enable``           a line-1 handler that sets IE as line 5 rises, with line 5
                              enabled and, on the second entry, with its enable cleared in
                              IRQ_ENABLE until the handler has cleared IE again
``trap_inflight_ie``          an SU ``csrw`` that sets IE, and one that clears it, beside a
                              kernel packet with a reserved encoding
``trap_inflight_ie_halt``     an SU ``csrw`` that sets IE beside that kernel packet with
                              TRAP_HALT set and line 2 pending, and STATUS, ESTATUS, EPC and
                              IRQ_PENDING read after RUN
``trap_inflight_tvec``        an SU ``csrw`` of TVEC beside that kernel packet and in the
                              cycle after it
``trap_inflight_epc``         an SU ``csrw`` of ESEQ, ESTATUS or EPC beside that kernel
                              packet, the ESEQ naming a packet of the kernel that the trap
                              handler's ``rti`` resumes
``trap_inflight_rti``         in loose mode with the sequencer idle, a line-3 handler that
                              starts a kernel and issues its ``rti`` beside that kernel's
                              ILLEGAL packet, with line 5 pending, and EPC, ESTATUS and
                              STATUS read in the trap handler, in line 5's handler and at the
                              end
``trap_precise_rti``          an ``rti`` beside a misaligned load at top level with ESTATUS
                              0x5, one beside a misaligned store in a line-0 handler, a
                              ``csrw`` that clears IE beside a misaligned load as line 1
                              becomes pending, and one that sets IE beside a misaligned store
                              with line 1 pending, with STATUS, ESTATUS, EPC, CAUSE, TVAL and
                              IRQ_PENDING read in the trap handler
``trap_precise_rti_kernel``   in loose mode, the ``rti`` of a line-4 handler that would resume
                              the suspended kernel and that of a line-5 handler that would
                              drop it (ESEQ valid clear), each beside a misaligned access,
                              with STATUS, ESTATUS, EPC and ESEQ read in the trap handler
``trap_precise_seq_*``        ten programs of a precise trap beside a sequencer change: the
                              loose-mode ``rti`` that would resume or drop the suspended
                              kernel in the faulting packet (``rti_keep``, ``rti_drop``) and
                              one and two packets after it (``younger_keep``,
                              ``younger_drop``), ``start_l`` (``startl``), ``vrel``,
                              ``wait``, a kernel's VMEM_PARITY trap beside an SU ``rti`` and
                              in its last packet (``kernel``), trigger starts around the
                              boundary (``trigger``) and an interrupt entry as a loose-mode
                              ``rti`` commits (``irq_rti``), with ESTATUS, STATUS, ESEQ and
                              CAUSE read in the trap handler
``trap_precise_kernel_end``   the last packet of a kernel issued beside a misaligned load in
                              loose mode, and one and two packets after it, and the kernel
                              ended one packet before it, with ESTATUS read in the trap
                              handler
``trap_rti_illegal_tight``    from tight mode with no kernel, a line-3 handler whose ``rti``
                              to tight mode ends its kernel with an ILLEGAL packet in SDI,
                              which is discarded with no decode trap
``trap_rti_illegal_eseq``     the same with ESTATUS.MODE loose and the ESEQ valid bit set,
                              so the ``rti`` resumes a kernel that the handler's own kernel
                              overwrote in the I-Buff
``trap_rti_cancelled_swap``   a line-3 handler's ``rti`` that would end its kernel and resume
                              the ESEQ kernel, cancelled by a misaligned load in its packet,
                              with STATUS read in the trap handler (SEQ_BUSY and SUSPENDED
                              clear)
============================  ==============================================================

``dv/tests/lists/couple.txt`` and ``couple_verilator.txt`` list every one of
them, and ``lanes4.txt`` lists the first four, ``irq_rti_csrr_status``,
``trap_inflight_rti``, the ``trap_precise_seq_*`` programs, ``trap_rti_illegal_tight``
and ``trap_rti_cancelled_swap`` as ``<name>_l4``. Those that fail on the present RTL are
listed, each with its reason, in ``dv/tests/known_failures.txt``.

2.14 Kernel packets at an ``rti`` or a boundary
-----------------------------------------------

The programs of the following table place an ``rti``, a trap, an interrupt, a
debug halt or a breakpoint in the cycles around the due cycle of a kernel's
first packet or of a resumed kernel's next packet. The first or resumed packet
is one that can issue, one that holds on an empty pop, or one with a reserved V0
opcode (0x25). In the table, *D* is the claim cycle of a trigger start, *s* the
issue cycle of a ``start_l`` and *r* that of an ``rti``. Each program's comment
gives the cycles as the model's commit log places them. The ``trig_edge``
programs set IRQ_OUT_EN bit 31 and run with ``;! dma timing``, so the model and
the testbench log every change of ``o_irq`` and the cycle of each late event is
compared.

=================================  ==========================================================
Program                            Cases
=================================  ==========================================================
``couple_rti_due_startl``          a handler's ``start_l`` in *s* and its ``rti`` to tight
                                   mode in *s* + 2, beside a first packet with a decode cause
``couple_rti_due_eseq``            the same with ESTATUS.MODE loose and an ESEQ that names
                                   another resident kernel at its packet 3
``couple_rti_due_trigger``         a top-level ``rti`` to tight mode in *D* + 2 of a trigger
                                   start, beside a first packet with a decode cause
``couple_rti_due_trigger_issue``   the same with a first packet that issues beside the
                                   ``rti``
``couple_rti_due_refetch``         a top-level ``rti`` in the due cycle of a resume packet
                                   with a decode cause, after the kernel's copy
``couple_rti_resume_*``            an ``rti`` that ends a resumed kernel in the due cycle of
                                   its resume packet, the cycle before and the cycle after,
                                   with the kernel resident (``issue``, ``hold``, ``decode``,
                                   ``again_*``) or waiting for its copy (``copy_*``), and a
                                   handler's ``csrw`` of EPC that commits in the cycle of its
                                   ``rti`` (``epc``)
``trig_rti_held_d*``               an ``rti`` to tight mode in *D* to *D* + 3 of a trigger start
                                   whose first packet holds on an empty pop, with TRIG_LATE,
                                   IRQ_PENDING and BCQ_COUNT read after it
``trig_rti_held_nopop_d*``         the same with a first packet that can issue
``trap_precise_trig_d*``           a misaligned ``ldw`` whose boundary falls at the end of
                                   *D* + 1 to *D* + 4, with ESTATUS, STATUS, CAUSE, TRIG_LATE
                                   and EPC read in the trap handler
``trig_edge_trap_d*``, ``_held``   a precise trap boundary at the end of *D* and *D* + 1, and
                                   at the end of *D* + 2 to *D* + 4 with the first packet held
``trig_edge_trap_window``          a precise trap boundary at the end of *D* + 2 while an
                                   interrupt window blocks *D* + 2, with a free and a held
                                   first packet, and a window that blocks *D* itself
``trig_edge_trap_window_halt``     the same for a debug halt requested over the APB, with RUN
                                   after each halt
``trig_edge_dec``                  an SU decode trap in *D* - 1 to *D* + 2, and in *D* + 2
                                   with the first packet held
``trig_edge_irq*``                 an interrupt boundary at the end of *D* to *D* + 6, with a
                                   free and a held first packet
``trig_edge_halt*``                the same for a debug halt requested over the APB, with RUN
                                   after each halt
``trig_edge_bp``                   a breakpoint on the first packet, free and held
``trig_edge_rti``, ``_rti_r4``     an entry due in *r* - 1 to *r* + 6 of a handler's ``rti``
``trig_edge_rti_d*_trap_d*``       an ``rti`` to tight mode in *D* or *D* + 1 that ends the
                                   claim, cancelled by a misaligned ``ldw`` whose boundary falls
                                   at the end of *D* + 1 or *D* + 2
``trig_edge_rti_d*_halt_d*``       an ``rti`` to tight mode in *D* or *D* + 1 that ends the
                                   claim, beside a debug halt whose window blocks *D* + 2
``trig_edge_first_decode``         a first packet with a decode cause and no ``rti``
``dbg_wp_trig_d*``                 a watched ``stw`` whose request comes in *D*, *D* + 1 or
                                   *D* + 2, with DBG_CAUSE and START_PC read while halted
``couple_rti_due_startl_*``        as ``couple_rti_due_startl``, with a first packet that issues
                                   beside the ``rti`` (``issue``) or holds (``hold``)
``couple_rti_cancel_estatus``      a tight ``rti`` that ends a ``start_l`` kernel, cancelled by a
                                   precise trap boundary in its own cycle
``couple_rti_refill_end``          a top-level ``rti`` to tight mode that ends a resumed kernel
                                   waiting for its copy before its request is accepted, with
                                   CNT_HOLD_REFILL read and the resident table seen in the hold
                                   of a later ``start_l``
``couple_rti_refill_end_late``     the same after the request is accepted, so the copy still
                                   lands and pushes out the oldest kernel
``couple_rti_startl_s1_*``         a handler's ``start_l`` in *s* and its ``rti`` to tight mode
                                   in *s* + 1, with a first packet that would hold on an empty
                                   pop or has a decode cause
=================================  ==========================================================

Each program is listed in ``couple.txt``, ``trig.txt`` or ``dbg.txt``
(``trap_precise_trig`` in ``trace.txt``), some of them also in the Verilator lists and in
``lanes4.txt``. The decoder's exact counts (``KDROP==0``) check that no KDROP
follows a start that a precise trap or an ``rti`` ends. The testbench prints the
simulation time of the clock edge that ends cycle *E*, so that an assertion
message, which gives only a time, can be placed on a cycle of the commit log at
2 ns a cycle.

3 Test Programs
===============

A test program is written for the test assembler ``dv/asm/mvdasm.py``. Beside
packets, one per line with the slots joined by ``||``, it takes the directives
of the following table.

========================  ==============================================================
Directive                 Meaning
========================  ==============================================================
``.org A``                the next packet is placed at packet address A
``.equ NAME V``           NAME stands for the value V
``.kernel NAME``          NAME labels the next packet and opens a kernel
``.endkernel``            closes the kernel, whose count is the number of packets since
                          ``.kernel``
``.data A``               the next ``.word``, ``.half``, ``.byte`` or ``.space`` is
                          placed at AXI subordinate byte address A
``.check A L``            region of L bytes at A in the check list and the memory image
``.apb OFFSET V``         APB set-up write
``.stim C EVENT ...``     stimulus event of section 2.4 at cycle C
========================  ==============================================================

A kernel named without a count in ``start_l``, ``ibpf`` or ``trig.arm`` takes
the count of its ``.kernel`` block. A vector operation may name its form as
``.vv``, ``.vs`` or ``.vq``, and the assembler then checks it against the last
operand, where ``bcq`` stands for the broadcast queue.

The random programs ``rand_couple_<seed>`` mix tight blocks, queue blocks and
kernels started by ``start_l`` with interrupts at random cycles. From seed 100
the interrupt handlers also arm triggers over the kernels' I-Buff entries. A
handler reads the suspended kernel from ESEQ and arms the trigger over it,
either behind other trigger prefetches so that it reaches the head of the queue
after the ``rti``, or a second time just before the ``rti`` so that it is
accepted after the resumed kernel's own request and refuses its copy. Both
orders hang a design that lets such a prefetch wait at the head, and the
program then stops at the testbench's cycle watchdog. The interrupts of these
seeds fall from cycle 100 on, after the ``ibpf`` requests of the program's
head, so that the handlers' prefetches never meet a full queue there. Before
its halt such a program clears IRQ_ENABLE and disarms every trigger entry,
because a handler's trigger could otherwise fall due between the halt and the
counter reads (section 2.11).

The random programs ``rand_rti_<seed>`` (``dv/gen/rand_rti.py``) hold 40 trials
each. A trial ends or resumes a kernel with an ``rti`` from 2 cycles before to
4 cycles after the due cycle of its first or resumed packet. The kernel is
claimed by ``start_l`` in a handler or at top level or by a trigger entry armed
over the APB, or it is resumed from ESEQ, and the ``rti`` returns to tight or
loose mode with the ESEQ valid bit set or clear. The packet can issue, hold on
an empty pop, have a decode cause or set up a loop, and some trials add an
interrupt line or a precise trap near the ``rti``. The generator places every
interrupt and trigger on the model's timeline, and it fails unless a final
model run places every ``rti`` at its drawn offset. At most 8 trials of a
program use triggers, because entries are armed before RUN. The seeds of
``couple.txt`` (1, 2, 3, 6, 7, 8, 9 and 11) each cover every draw.

4 Latency Trials
================

The interrupt and trigger latencies are measured on the simulator's commit log,
not on the model's. ``make irq-latency`` runs the programs ``rand_irqlat_1`` to
``rand_irqlat_5``, 200 trials each, in which a random line rises at a random
offset into one of five states: tight mode, a kernel running, ``wait`` held, a
``start_l`` held and a kernel held on an empty pop. For every rising edge of the
stimulus the checker ``dv/check_latency.py`` finds the first packet that issues
after the rise and requires it to be the handler of that line, 6 cycles after
the rise, with the interrupt entry logged between. ``make trig-latency`` runs
``rand_triglat_1`` to ``rand_triglat_5`` in the same way. Their system time steps
by one, by a fixed step of 2 to 5, or in segments of mixed steps and holds, and
the checker requires every armed kernel's first packet 4 cycles after the cycle
in which ``i_sys_time`` first reaches the armed value. Both generators place each
trial on the model's timeline, so they need the model built. Either target fails
when fewer than 1,000 trials are found or any trial is off.

``make startl-latency`` runs the coupling programs that start kernels without
interrupts and without a first packet that pops an empty queue, finds every
``start_l`` in their load images and requires the next
kernel packet in the simulator's log exactly 2 cycles after the ``start_l``
issues, for resident, partly resident and absent kernels alike.

A program that has a result and a commit log newer than every source is not
run again, so after ``make test`` the trials read the logs of that step's runs
and run only the seeds that are not in the test lists.

5 Testbench Memory on the AXI Manager Port
==========================================

5.1 Map and responses
---------------------

``tb_axi_memory`` answers the 256-bit AXI manager port. Its address map is
listed in the following table. A burst gets one response for all of its beats.

==========================  =============  ==================================================
Address                     Response       Contents
==========================  =============  ==================================================
0x8000_0000 to 0x8FFF_FFFF  OKAY           sparse byte memory, unwritten bytes read as zero
0x9000_0000 to 0x9FFF_FFFF  SLVERR         nothing is written, read data is zero
any other address           DECERR         nothing is written, read data is zero
==========================  =============  ==================================================

A burst that reaches beyond its region is answered with DECERR. The memory
accepts write data ahead of its address. It answers at full rate by default:
every ready is high, the first read beat follows the address handshake by one
cycle, and a write response follows the last data beat by one cycle. The
plusarg ``+axi_delay=N`` draws every ready, every read beat gap and every
response latency from 0 to N cycles with the seed, and ``+axi_reorder=1``
returns responses of different IDs out of order and interleaves their read
beats. Responses of one ID always keep their order. With ``+axi_ar_period=N``
ARREADY is high only in cycles *E* + *kN*, after its random draw.

5.2 Checks
----------

The checker in ``tb_axi_memory`` counts an error when:

* AWVALID, WVALID or ARVALID falls, or its payload changes, before the
  handshake;
* a burst is not INCR, has a beat size other than 32 bytes, has more than 16
  beats or crosses a 4 KiB boundary;
* a burst has an ID above 7, or a write beat has a strobe low;
* WLAST is wrong for the beat count of its burst;
* more than 16 bursts, reads and writes together, are in flight, counted from
  the address handshake to the last read beat or the write response;
* RREADY is low in a cycle in which a read burst is outstanding.

At the end of a run the memory prints its burst and beat counts, the peak
number of bursts in flight, the longest run of cycles with a read beat and a
write beat in each cycle, and the longest run of cycles with any beat. Plusargs
turn these figures into checks for the tests that measure them.

With ``+axi_share_id=I`` the memory also counts the read bursts of other IDs
whose address handshake falls between two of ID *I*, and between cycle
``+axi_share_from=C`` of the run and the first of ID *I*. It prints the largest
count, and ``+axi_share_limit=N`` fails a run in which it exceeds *N* or in
which ID *I* has fewer than two read bursts.

6 Background DMA
================

Every program test runs beside DMA traffic on regions that no program touches,
unless the program opts out. After loading the image and ahead of the APB
set-up, so that no parity injection reaches the sources, the testbench fills
the background sources, fills the targets with the inverted pattern, and
programs and starts channels 4 to 7 through APB. Each channel moves its whole region in one row,
eight times over with frame strides of zero. Between RUN and the halt the
testbench polls the DMA SUMMARY register every 16 cycles and starts again each
background channel that has finished, in APB cycles that no stimulus write
needs. After the halt it stops re-arming, waits until every channel is idle,
and checks that each background channel ended with DONE and that every target
holds its source pattern. A VMEM target read back with SLVERR is accepted only
in a test that injects parity, because the injection also inverts the parity
of background writes. The channels and regions are listed in the following
table.

=======  =========================  =========================  =======
Channel  Source                     Target                     Bytes
=======  =========================  =========================  =======
4        AXI 0x8E00_0000            VMEM 0x38000 (half 1)      4,096
5        VMEM 0x18000 (half 0)      AXI 0x8E01_0000            4,096
6        AXI 0x8E02_0000            DMEM 0xD000 (half 1)       2,048
7        DMEM 0x5000 (half 0)       AXI 0x8E03_0000            2,048
=======  =========================  =========================  =======

The model reports as a program error any program access to VMEM 0x18000 to
0x18FFF or 0x38000 to 0x38FFF, to DMEM 0x5000 to 0x57FF or 0xD000 to 0xD7FF,
a load image word in these regions or in AXI 0x8E00_0000 to 0x8EFF_FFFF, any
write to channels 4 to 7, and a program DMA transfer that writes a background
region. A program transfer may read one, and the bytes it takes from there are
unknown to the model. The G lines then cover channels 0 to 3 only.

The testbench writes the APB access cycle and the channel of every
background START, before *E* and during the run, to a file named with
``+bg_starts=F``. The runner passes it to a second model run after the
simulation, which times the background channels from these cycles with the
engine of section 7.4 and compares CNT_DMA_BEATS (section 2.11). The record is
stimulus, like ``i_irq``: the model computes every beat and the end of every
background transfer from it. The testbench starts a channel again only after
it has read the channel's end, so a recorded START of a channel that the
model's engine still runs fails the test.

7 DMA Results
=============

7.1 What is compared
--------------------

The cycle of every change of STATUS, SUMMARY, CTRL.START, the done and error
events and ``o_irq`` follows from the manager-port handshakes and the free
port cycles of the VMEM and DMEM (Meilen-VDSP DMA Engine datasheet, section 7).
A program that waits for a channel, by polling or by taking line 29 or 30,
carries ``;! dma timing`` and ``;! background off``, and the model times its
transfers cycle by cycle (section 7.4). Its commit log, memory image, G lines,
K events and ``o_irq`` changes are then compared like those of any program.

A program beside the background DMA does not wait for its own transfers. The
model moves their data at the halt (section 7.2), and the test compares the
commit log, the memory image and the G lines. In that mode a program that
reads STATUS, CTRL or SUMMARY of a channel that may still run, writes a
register of such a channel, or writes STOP is reported as a program error by
the model.

7.2 Model without timing
------------------------

The model follows every write of the DMA window, from the APB set-up, from
stimulus ``apb`` events and from ``csrw`` at its commit. In one cycle the core's
write of a register wins over the APB write of the same register, and
descriptor writes come before a START. A started channel holds its source and
destination bytes until the halt, and the model reports a program access to a
destination byte, a program write to a source byte, two started channels that
share a byte, and a channel whose source and destination meet. At the halt
every started channel runs to its end in start order. A channel whose first
failing chunk is a read (AXI error response or a VMEM byte with bad parity)
or a write (AXI error response) ends with that cause, and its destination
bytes become unknown, so a test must not check them. When a write error comes
ahead of the first read error, the cause depends on timing, and the model
reports a program error. Bytes that a channel writes into the VMEM take the
parity injection that was set when the first channel started.

7.3 Python reference
--------------------

``dv/dma_reference.py`` replays the DMA register writes of the APB set-up, the
stimulus and the C events of the simulation's commit log, with the same
same-cycle rule. For every START it computes the expected status and, for a
channel that ends with DONE, every destination byte from the load image. It
compares the status with the G lines and every checked destination byte with
the simulation's memory image, and it fails when it compared nothing. Sources
written by the program before the START are outside its reach, so the
programs that it checks take their sources from the load image.

7.4 Timed programs
------------------

With ``;! dma timing`` the model runs an engine written from the DMA datasheet,
section 7: the scheduler with the round-robin pointers of its two source
classes and their turn, the slot, queue and credit counts, the AR queue and
register, the local reader, the two sink queues of each buffer, the AXI write
engine with its W queue and register, the local writer with its line writes,
the turns on the buffer read ports, the VMEM port and the DMEM halves, error
arrival, discards, STOP and the finish cycle *F*. The scheduler holds the
credits for a channel from AXI to AXI under the rules of the Meilen-VDSP DMA
Engine datasheet, section 7.3, and picks the holder from the pointer of the AXI
class. STATUS and SUMMARY read BUSY from the cycle after the START to *F*, and
the end from *F* + 1. The event sets its pending bit for *F* + 2, and ``o_irq``
follows. The data of a burst are moved when the burst completes, and the
destination of a channel that ends with an error becomes unknown. The source
and destination bytes of a channel belong to it from its START to *F*, under
the rules of section 7.2.

The engine takes the free port halves from the model's own pipeline. A VMEM
half is free in a cycle without a vector load or store at age 2 on it and with
an empty store buffer. A DMEM half is free in a cycle without a scalar load at
age 2 on it and with an empty store buffer, where a committed store waits from
the cycle after its commit and drains in the next cycle without a load at age
2 on its half.

The manager-port handshakes come from a model of ``tb_axi_memory`` inside the
model, which follows the memory's process edge by edge, with the latency, delay
and reorder settings that the program's plusargs give and the test's seed. Its
random draws restart from the seed at the edge that ends cycle *E* - 1, in the
memory and in the model alike, so a program with ``+axi_delay`` must not start
a channel in the APB set-up, which the model reports. The set-up writes take
their APB access cycles, 3 cycles apart with the last in *E* - 12, so a channel
started by the set-up runs from there.

A ``csrr`` of a DMA register in the commit cycle of a ``csrw`` to it returns the
register with that write applied (Meilen-VDSP DMA Engine datasheet, section 8).
After the halt the engine runs until every channel has ended, with every port
half free, and the G lines give the final status.

7.5 Limits of the comparison
----------------------------

The engine is timed only without the background DMA, so a program that waits
for a channel runs without it. Beside the background DMA the program's own
transfers are untimed and their beats are not compared with the model. The
background channels share the manager port with the program's channels, so
plusargs that slow the manager port slow both.

The model does not time the AXI subordinate, so it never holds a memory against
the DMA (Meilen-VDSP DMA Engine datasheet, section 7.1), and the bus tests
``bus_sub_wait`` and ``bus_sub_busy`` check that hold at the ports. The
subordinate reaches only the templates during a run, which the model enforces
for ``axiw`` and ``axir`` events, and the load and read-back wait until every
channel is idle. Before *E*, the testbench writes the local regions of
background channels 5 to 7 through the subordinate while the background
channels started before them already run, so those writes can take VMEM and
DMEM cycles from these channels that the model's background timing gives to
them.

7.6 Credit share
----------------

The programs of the following table start four one-sided channels at full
rate (AXI to VMEM half 1, VMEM half 0 to AXI, AXI to DMEM half 1 and DMEM half
0 to AXI, 32 KiB each) and 48 cycles later a copy of 16 bursts from AXI to AXI
on channel 0, then poll the copy and every channel to its end. The model times
every channel, so every STATUS read and the end of each channel are compared
cycle by cycle. The testbench memory counts the read bursts of other channels
between two of channel 0, and before its first from the cycle in which it first
offers a burst, and allows at most 14, two rounds of the seven other channels.

==========================  ================================================  ===========
Test                        Setting                                           Most seen
==========================  ================================================  ===========
``dma_axi_share``           memory at full rate                               0
``dma_axi_share_slow``      ``+axi_delay=4 +axi_reorder=1``                   0
``dma_axi_share_late``      ``+axi_latency=128``, so that the credits run     0
                            out
``dma_axi_share_two``       a second copy on channel 5                        1
==========================  ================================================  ===========

The column Most seen gives the largest count of ``make test-<name>`` with the
RTL that holds the credits. With the RTL from before the hold, the same runs of
``dma_axi_share`` and ``dma_axi_share_late`` counted 113 and 44.

``dma_axi_share_stop`` runs the same channels with ``+axi_latency=128``, stops
the copy 24 packets after its START, while the credits are held for it, and
starts it again once ERROR reads 1. The model ends the hold in the cycle in
which the stopped copy no longer offers a burst, and a new hold starts for the
second transfer.

7.7 Source classes
------------------

``dma_class_share`` starts three channels at once: a DMEM copy in 2,048
one-beat bursts on channel 0 (half 0 to half 1), 32 KiB from AXI to VMEM half 1
on channel 1 and a copy of 16 bursts from AXI to AXI on channel 7, with
``+axi_ar_period=10``, so that after each address handshake channels 1 and 7
can fit in the same cycle, while channel 0 takes the cycles between. The model times every channel, and the testbench memory counts
the read bursts of channel 1 between two of channel 7 with a limit of 2. Channel
1 passes once on the pointer of the AXI class while channel 7 fits, and once
more at most in a cycle with one credit left and no hold, which starts the hold
for channel 7 (Meilen-VDSP DMA Engine datasheet, section 7.3).

The result of ``make test-dma_class_share`` is listed in the following table.

=====================  ====================================  ===========
Test                   Setting                               Most seen
=====================  ====================================  ===========
``dma_class_share``    ``+axi_ar_period=10``                 1
=====================  ====================================  ===========

The column Most seen gives the largest count with the RTL that has a pointer
per class. With the RTL of a single pointer shared by both classes, the same
run counted 32.

8 FFT Benchmark
===============

8.1 Kernel
----------

The program ``fft4096`` computes a 4096-point radix-4 FFT with block floating
point as one kernel, ``kb_fft``, of 92 packets. The SU sets the address
registers and the scales, pushes the first 16 of the 19 pointer words to the
BCQ and issues ``start_l kb_fft, 92``. The queue holds 16 words, so the SU
pushes the last three after the ``start_l``, while the kernel pops its first
six. The sequencer runs the whole transform from the I-Buff with its two loops,
and the SU holds in ``wait`` until the kernel ends and then stores BEXP. The
program runs beside the background DMA and is compared with the model like any
program test. The generator ``dv/gen/fft4096.py`` writes the program, its input
and its twiddle tables, and its output ``dv/tests/cases/fft4096.s`` is
committed beside it.

Samples are complex 16-bit words with the real part in bits [15:0]. The
transform is computed in place in a buffer D in one VMEM half, with a scratch
buffer S in the other half, both 16 KiB and aligned to 16 KiB. The output is
the transform in natural order times 2 to the power -BEXP. ``fft4096`` places D
in half 0, and ``fft4096_h1``, written by the same generator with
``--data-half 1``, places it in half 1.

The two vector memory slots of a packet must address different halves, or the
packet raises HALF_CONFLICT. The plain stages pair a load from one buffer with
a store to the other, and the load of a first-layer twiddle with the load of a
second-layer one, so the tables TA and TB lie in different halves in either
placement. Stage 4 pairs its first-layer twiddle load with a row load from D
and its second-layer load with a store to S, so its own tables TA4 and TB4 lie
in the halves of S and D. The kernel pops their pointers before stage 4, and
after it the pointers of the stage 5 part of TA and TB. A program that places
D in both halves keeps a copy of TA4 and TB4 in each.

The program uses the memory regions of the following table. The addresses of
D and S are those of ``fft4096``, and ``fft4096_h1`` exchanges them.

==========  ==========================  ============================================
Region      Address                     Contents
==========  ==========================  ============================================
D           VMEM 0x00000, 16 KiB        input in natural order, then the output
S           VMEM 0x20000, 16 KiB        results of stages 0, 2 and 4
TB          VMEM 0x04000, 340 vectors   second-layer twiddles of stages 0 to 3
                                        and 5 in the order of loading
TA          VMEM 0x24000, 341 vectors   a zero vector, then the first-layer
                                        twiddles of stages 0 to 3 and 5
TA4         VMEM 0x09800 in the half    first-layer twiddles of stage 4, then a
            of S, 17 vectors            zero vector
TB4         VMEM 0x09C80 in the half    second-layer twiddles of stage 4, then a
            of D, 17 vectors            zero vector
BEXP        DMEM 0x0000                 BEXP after the kernel
==========  ==========================  ============================================

The state that a caller sets before ``start_l`` is listed in the following
table. The pointer words give the input and output pointers of each stage and
the table pointers of stages 4 and 5, so another buffer pair needs only other
words. The twiddle pointers end past their tables, so they are set again for
every call.

==================  ====================================  ==========================
State               Value                                 Use
==================  ====================================  ==========================
VA_MODE0, VA_MODE1  3 (bit-reverse), STEP 0x2000          input and output pointers
VA_MODE2, VA_MODE3  0 (linear), ADDR TB and TA            twiddle pointers
VA_MODE4 to 7       0 (linear)                            output pointers of stage 5
SC0, SC1, BEXP      1, 1 and 7                            scales of section 8.3
BCQ                 D, S|0x37FF, D - 0x100, D + 0x0F00,   pointer words, in order
                    D + 0x1F00, D + 0x2EC0, S, D|0x37FF,
                    D, S|0x37FF, S, D|0x37FF, D,
                    S|0x0FFF, TB4, TA4, S, TB + 0x4400,
                    TA + 0x4440
==================  ====================================  ==========================

D - 0x100 wraps inside the half of D, and S|0x37FF keeps the half of S. The
kernel writes v0 to v27, vp1 to vp7, SC0, BEXP, the sticky magnitudes, every
MMRF word, MCFG (16x16) and VA_ADDR0 to VA_ADDR7. It reads r0 and no other
scalar register.

8.2 Stages
----------

The sample index has the radix-4 digits n5 to n0 and the transform index the
digits k5 to k0. Stage t combines n(5 - t) into k(t) with the twiddle
W(4^(t+1))^(m K), where m is the combined digit and K the part of the transform
index that the earlier stages produced. Each radix-4 butterfly is two layers of
``vcbfly``. The first pairs x0 with x2 and x1 with x3 under W^(2K), and two
``vmov`` in one packet exchange the middle results, because a butterfly writes
an even register pair. The second layer uses W^K and, through the -j option,
-jW^K. The twiddles are loaded as vectors, one pair for each group, or for
each block in stage 4.

A vector holds 16 samples, and n1 and n0 select the lane. Stages 0 to 3 run one
loop of 20 packets, which they repeat under SLP0. A group is four vectors 4 KiB
apart, read through a bit-reverse pointer, and its results are stored as four
neighbouring vectors, so every stage moves the index digits one place down.
Stage 4 loads 16 vectors into the MMRF as rows and reads them back as columns,
which puts k1 and k0 into the lanes and n1 and n0 into the register number. The
four groups of such a block then combine n1. Stage 5 repeats the loop of stages
0 to 3 with its four results stored 4 KiB apart through one linear pointer
each, which leaves the transform in natural order.

The loops are modulo schedules. Stages 0 to 3 and 5 start a group every 5
packets, with four groups in flight, and stage 4 starts a block every 29
packets, which the MMRF needs between the first row write of a block and the
next block. A stage runs 68 passes for its 64 groups (17 windows for 16 blocks)
and has no separate prologue or epilogue. Every butterfly and exchange carries
the predicate of its group or block, which ``vcmp`` sets from the first-layer
twiddle. That twiddle is zero after the last group, and the predicates start
clear, so the groups before the first and after the last write no register and
leave the sticky magnitudes alone. Their loads read inside the buffer. Each
output pointer starts as many groups back as it is advanced before the first
group's store, which gives the pointer words S|0x37FF, S|0x0FFF and the offsets
of the stage 5 words.

In stages 0 to 3 and 5 the stores carry the group predicate too, so they write
nothing outside the groups. In stage 4 the 16 stores of block *b* issue in
window *b* + 1, at offsets 12 to 27, while vp5 is written for block *b* + 1,
so they carry predicates of their own. One predicate for all 16 stores would
have to be set between offset 27 of one window and offset 8 of the next, where
every packet fills both V slots. The four stores of the first group read vp7,
which a ``vcmp`` sets from the block's first-layer twiddle at offset 16 of
window *b*. The other twelve read vp6, which a ``vcmp`` sets from the block's
second-layer twiddle (v26) at offset 12 of window *b* + 1. The kernel clears
vp7 at its start and v26 just before the stage, so the stores of window 0,
which belong to the block before the first, write nothing.

Those stores still address the bytes that va1 points to. The pointer starts
four bit-reverse steps before S and passes S|0x0FFF, S|0x2FFF, S|0x1FFF and
S|0x3FFF, so the last group of window 0 addresses S + 0x3FFF to S + 0x40FE,
255 bytes past the end of S. A predicated-off store of the other stages
addresses up to 192 bytes past its buffer in the same way. The model reports a
store into the bytes of a running DMA channel as a program error even when
every byte is masked off, so a program keeps the DMA off these bytes while the
kernel runs, but data kept there is not changed.

8.3 Scaling
-----------

Stage 0 halves both layers. Every later stage halves its second layer with SC1,
which stays 1, and scales its first layer by SC0, which ``vbfp.red0`` sets from
the sticky magnitudes of the stage before. BEXP starts at 7 for the seven fixed
halvings and gains SC0 at every reduce. A layer can grow a part by at most
1 + sqrt(2), so a stage whose input stays below 2^(13 + SC0) keeps both layers
below 2^15. No input up to full scale and no intermediate result can therefore
saturate.

8.4 Check
---------

The input is QPSK at -12 dBFS. Full scale for a complex 16-bit sample is a
magnitude of 32767, so the samples have a magnitude of 8231 and parts of +5820
or -5820, drawn from the seed. The check ``dv/tests/cases/fft4096.py`` takes
the input from the load image and the output and BEXP from the simulator's
memory image. Its measures are the following.

* The SQNR is the energy of NumPy's double-precision FFT of the input over the
  energy of its difference from the output times 2^BEXP, in dB.
* The cycles are counted from the issue of ``start_l`` to the commit of the last
  vector store of the kernel that writes a byte (its M event). The first kernel
  packet issues exactly 2 cycles after ``start_l``, and the check requires an SU
  packet in that cycle.

The check requires at least 60 dB and at most 2,500 cycles, and a missing or
unparsed file fails it.

Every program that holds ``kb_fft`` also has its stores checked by
``dv/check_fft_stores.py`` after the comparison with the model. The program
names D and S of each call in a ``;! kb_fft`` line, which its generator writes
from the same buffers as the pointer words. The check takes each vector store
that commits 4 cycles after the sequencer issues a kernel packet holding a
store, assigns it to the call started last, and fails when a byte
that it writes lies outside the 16 KiB of D and of S of that call. It also
fails when the number of kernel starts in the simulator's commit log differs
from the number of ``;! kb_fft`` lines, when a program with a call yields no
kernel store, and on an unparsed line. A store whose bytes are all masked off
writes nothing and is only counted. ``make sim TEST=fft4096`` runs seed 1, and
``make fft-seeds`` runs the programs ``fft4096_s1`` to ``fft4096_s30``, each
with the input of its seed, on the simulator in parallel with JOBS. Each is
compared with the model, and the target prints the cycles and SQNR of every
seed and the worst, and fails when any seed fails. CI runs ``fft4096`` through
``make test``.

8.5 Results
-----------

The figures of the following table were measured with the make target named
beside each on the simulator, and ``make sim TEST=fft4096_vl`` runs seed 1 in
Verilator. The cycle count does not depend on the data or on the half of D,
and both placements give the same output words.

==================================================  =================  ============================
Measure                                             Result             Make target
==================================================  =================  ============================
Packets of ``kb_fft``                               92 of 128          ``make sim TEST=fft4096``
Cycles, ``start_l`` to the last store commit        2,239 (target      ``make sim TEST=fft4096``
                                                    2,500)
SQNR, seed 1                                        66.13 dB (target   ``make sim TEST=fft4096``
                                                    60 dB)
BEXP, seed 1                                        8                  ``make sim TEST=fft4096``
Cycles and SQNR, seed 1 with D in half 1            2,239 and          ``make sim TEST=fft4096_h1``
                                                    66.13 dB
SQNR, seeds 1 to 30                                 60.95 dB minimum,  ``make fft-seeds``
                                                    63.29 dB mean
Cycles, seeds 1 to 30                               2,239 each         ``make fft-seeds``
Bytes written outside D and S, store check of       none               ``make sim TEST=fft4096``,
section 8.4, ``fft4096``, ``fft4096_h1`` and seeds                     ``make sim TEST=fft4096_h1``,
1 to 30                                                                ``make fft-seeds``
==================================================  =================  ============================

The scale of a stage steps by powers of two, so the SQNR depends on where the
peaks of each stage fall and differs by about 5 dB between seeds. The seeds
run with D in half 0 only.

9 Runs at 4 Lanes
=================

9.1 Builds
----------

A test named ``<name>_l4`` runs the program ``<name>`` at 4 lanes. The
testbench is elaborated a second time with the macro ``TB_LANES`` set to 4,
which gives ``tb_top`` and ``mvd_top`` their LANES, into its own build folder
(``lanes4``), and the model runs with ``--lanes 4``. A generator is called with
``--lanes 4`` and produces a program that is legal at that lane count.
``dv/tests/lists/lanes4.txt`` lists the random programs of every area and some
directed programs (sections 2.13 and 14.2), and ``make test`` runs them.

9.2 Memory view
---------------

At 4 lanes a VMEM line holds 16 bytes and a half holds 32 KiB (Meilen-VDSP
Vector Memory, section 7). The AXI subordinate reaches line L of a half at
64 L (Meilen-VDSP Interface, section 3.2), so only bytes 0 to 15 of each 64-byte
AXI line are stored, and the others read as zero. The model maps the load image
and the read-back through this rule, and the generators place their VMEM data
and check regions through it (``dv/gen/vmem_map.py``). The differences from a
16-lane run are listed in the following table.

==============================  ============================  ================================
Item                            16 lanes                      4 lanes
==============================  ============================  ================================
vector register, VMEM line      64 bytes                      16 bytes
VMEM bytes of a half            128 KiB                       32 KiB, aliased above
AXI view of a VMEM half         every byte                    bytes 0 to 15 of each 64-byte
                                                              line
background DMA                  on unless a program opts out  off
A event                         320 digits                    80 digits
==============================  ============================  ================================

The background DMA is off because its VMEM regions lie above 32 KiB and the
AXI view holds only a quarter of its patterns. The model does not alias VMEM
addresses above 32 KiB of a half and reports a vector access there as a program
error, so a 4-lane program keeps its vector accesses below that address, as the
generators do. The DMA's VMEM endpoint is not compared at 4 lanes.

10 AXI Subordinate Bursts
=========================

The bus tests of the following table drive the subordinate with the burst kinds
of the AMBA AXI4 specification and compare every read with a byte-array model
kept by the testbench.

=====================  =========  ==================  ====================  ==============
Test                   Type       Bytes a beat        Start                 Beats
=====================  =========  ==================  ====================  ==============
``bus_axi_narrow``     INCR       1, 2 or 4           aligned to the size   1 to 64
``bus_axi_unaligned``  INCR       2, 4 or 8           not aligned           1 to 16
``bus_axi_fixed``      FIXED      1, 2, 4 or 8        any                   1 to 16
``bus_axi_wrap``       WRAP       1, 2, 4 or 8        aligned to the size   2, 4, 8 or 16
=====================  =========  ==================  ====================  ==============

Each test fills a 512-byte window in the IMEM, the DMEM, each VMEM half and
the templates with full-width INCR bursts, then runs 24 rounds of a random
write (in three rounds of four) and a random read in every window, and at the
end reads every window back with full-width bursts. The beat addresses and
active byte lanes are those of the AMBA AXI4 specification. A write strobe is
every active lane in half of the beats and a random subset of them in the
others, and the model takes the bytes whose strobe is set. Template bytes 48 to
63 stay zero. A read beat must equal the model in its active lanes and, in the
other lanes, the rest of the aligned 8-byte word (Meilen-VDSP Interface, section
3.1). Every response must be OKAY.

The subordinate checker applies the manager's burst rules to every transfer of
every bus test and program: no reserved burst type, no size above 8 bytes,
WRAP bursts of 2, 4, 8 or 16 beats with a start aligned to the size, FIXED
bursts of at most 16 beats, no INCR burst across a 4 KiB boundary, write
strobes inside the active lanes and WLAST on the last beat. The testbench's
AXI host marks a burst that breaks a rule on purpose with a signal that only
the checker reads. A broken rule on an unmarked burst is a fault of the driver
and fails the test, and so does a marked burst that breaks no rule. The
strobes of a marked burst are not held to any lanes.

The checker also works out the answer to every burst from the AXI subordinate
map of the Meilen-VDSP Memory Map, section 3, and the checks of the Meilen-VDSP
Interface, section 3.1, taken in their order of priority. The map is written
out in the checker and not taken from the design's package. Each direction
keeps its bursts in the order of their address handshakes, and every write
response and read beat must carry the ID and the answer of the oldest open
burst. A read beat with an error response must carry zero data. The checker
does not follow parity, so a VMEM read beat may be answered with SLVERR instead
of OKAY once a program has injected parity, and during the VMEM read that
``bus_reset_axi`` cuts with a reset. That read finds bytes never written, whose
parity is undefined and was bad in the Verilator run, which starts every
memory bit at a random value.

``bus_axi_illegal`` sends every kind of burst that the Interface, section 3.1,
answers with SLVERR, each beside the legal bursts nearest to it. The 80 cases of
the following table run in each of the five windows of the burst tests, each
as a write and then a read.

===============  ==============================================  ==========================================
Check            Illegal, answered with SLVERR                   Legal, answered with OKAY
===============  ==============================================  ==========================================
FIXED length     17 beats of every size, 32 beats of 4 and 8     1 and 16 beats of every size, aligned and
                 bytes, 256 beats of 1 byte                      unaligned
WRAP length      1, 3, 5, 6, 7, 9 to 15, 17, 32 and 256 beats,   2, 4, 8 and 16 beats of every size,
                 the size rotating over 1, 2, 4 and 8 bytes      starting at the last beat of the block
WRAP start       all 11 starts that are not a multiple of a      as above
                 size of 2, 4 or 8 bytes
Beat size        16, 32, 64 and 128 bytes in FIXED, WRAP and     INCR of 16 beats of 8 bytes, of 256 beats
                 INCR bursts, 15 cases                           of 1 byte and of 9 unaligned beats of 4
Reserved type    1 to 8 bytes a beat, and 32 beats of 8 bytes
===============  ==============================================  ==========================================

A legal case writes random strobes inside its lanes and is compared with the
byte-array model. An illegal case must be answered with SLVERR on its write
response and on every read beat, its read data must be zero, and the aligned
128-byte block that holds its first byte must still match the model after its
write. Every window is read back once more at the end. Five illegal bursts
with an unmapped first byte (FIXED of 17 beats, WRAP of 3 beats, the reserved
type, a 32-byte beat and an unaligned WRAP start) must be answered with DECERR.

A burst across a 4 KiB boundary is answered from its first and last byte. The
cases of the following table carry the mark of the 4 KiB rule. The 128 bytes on
either side of the boundary are written first and are read back after the
write. The region-end bursts of ``bus_decerr`` carry the mark too.

============  ============  =====  ========  ==========================================
Start         Bytes a beat  Beats  Answer    Boundary
============  ============  =====  ========  ==========================================
0x0000_9FF8   8             2      OKAY      inside the IMEM
0x0001_0FF0   8             4      OKAY      inside the DMEM
0x0001_5FFD   4             3      OKAY      inside the DMEM, unaligned start
0x0001_7FFF   1             2      OKAY      between the DMEM halves
0x0004_4FFA   2             5      OKAY      inside VMEM half 0
0x0005_FFF0   8             4      OKAY      between the VMEM halves
0x0001_0FF8   16            2      SLVERR    inside the DMEM
0x0001_FFF0   16            2      SLVERR    end of the DMEM, last byte inside it when
                                             the beat counts as 8 bytes
0x0001_FFF0   16            3      DECERR    end of the DMEM
0x0008_0FF8   8             2      DECERR    end of the templates
============  ============  =====  ========  ==========================================

``bus_axi_illegal_busy`` runs each case once, spread over the five windows,
while the program ``bus_axi_illegal_busy.s`` loads from half 0 of the DMEM and
the VMEM in two packets of five, and four DMA channels copy between the AXI
memory and half 1 of the DMEM and the VMEM, away from the windows. It fails
when the core issues fewer packets than one in eight cycles or the DMA moves
fewer beats than one in four while the cases run, and when the program halts
or a channel ends before the cases do. The results of seed 1 are listed in the
following table.

========================  ======================================================  ==================================
Test                      Result                                                  Target
========================  ======================================================  ==================================
``bus_axi_illegal``       80 cases in each of 5 windows, 5 unmapped and 10        ``make test-bus_axi_illegal``
                          across 4 KiB, passed, last case at cycle 33,919
``bus_axi_illegal_busy``  80 cases in 10,487 cycles beside 7,490 SU packets and   ``make test-bus_axi_illegal_busy``
                          19,517 DMA beats, passed
========================  ======================================================  ==================================

``bus_sub_wait`` measures the subordinate's waits on the DMEM and the VMEM
beside the DMA. With the core halted every cycle is free, and each phase reads
eight bursts of 32 eight-byte beats and writes eight such bursts, alternating
between both halves of one memory, with reads and writes at once. The
testbench takes the longest run of cycles without an R beat while a read burst
is open (which includes the latency of the first beat) and the longest run of
cycles with WVALID high and WREADY low. The same traffic runs first with the
DMA idle. A request refused in a free cycle is granted in the next free cycle
of its half, and a beat waits for at most one request of the other side and its
own (Meilen-VDSP Interface, section 4.1), so each run may exceed its idle value
by at most 2 cycles. The test also requires the DMA to move at least one beat
in four cycles each way during a phase, and its channels to be still busy at
the end of the phase, and it compares every read and every written byte. The
results of ``make test-bus_sub_wait`` are listed in the following table.

==============================  ======================================  ==========  ===========
Phase                           DMA channels                            Read run    Write run
==============================  ======================================  ==========  ===========
DMA idle, DMEM and VMEM         none                                    7           2
DMEM, both halves               AXI to DMEM half 1, DMEM half 0 to AXI  9           4
DMEM, one half                  AXI to DMEM half 0, DMEM half 0 to AXI  9           4
VMEM, both halves               AXI to VMEM half 1, VMEM half 0 to AXI  9           4
==============================  ======================================  ==========  ===========

Before the subordinate shared the free cycles, the same test saw runs of 8,000
to 16,000 cycles on the RTL of that time, as long as the DMA transfers.

``bus_sub_busy`` runs a program that loads half 0 of the VMEM and of the DMEM
in 15 cycles of every 16. For each memory in turn, two DMA channels run in half
1 (AXI to half 1 and half 1 to AXI), and the testbench counts the DMA's R and W
beats in a window of 1,500 cycles, and then in a second window of the same
length while the subordinate reads four bursts of 16 beats from half 0. A read
refused in a free cycle of half 0 holds the memory only in the next free cycle
of that half (Meilen-VDSP Interface, section 4.1), so the DMA loses at most one
access of two beats for each subordinate beat. The test fails when the second
count falls below the first by more than 128 beats plus a margin of 64 for the
bursts open at the window ends, and it compares every read beat. The results of
``make test-bus_sub_busy`` are listed in the following table.

======  ====================================  ===========  =================
Memory  RTL                                   Beats, idle  Beats, with reads
======  ====================================  ===========  =================
VMEM    hold in the free cycle of the half    2,989        2,952
VMEM    hold from the refusal to the grant    2,989        1,743 (fails)
DMEM    hold in the free cycle of the half    1,681        1,502
DMEM    hold from the refusal to the grant    1,681        1,502
======  ====================================  ===========  =================

The DMEM phase does not tell the two rules apart, and its count lies 13 beats
above the limit with either RTL.

11 Receive Chain
================

11.1 Symbol
-----------

The receive chain takes one OFDM symbol of 4,096 subcarriers from each of four
antennas. Subcarrier *k* of antenna *a* is a complex 16-bit word at
``symbol`` + 0x4000 *a* + 4 *k* of the VMEM, with the real part in bits
[15:0]. Every 16th subcarrier (*k* = 16 *m*, *m* = 0 to 255) carries a known
QPSK pilot *p*\ :sub:`m` of unit modulus, the same on every antenna. The pilots
are drawn once from seed 7 (``pilot_symbols`` in ``dv/gen/rx_common.py``). The
other 3,840 subcarriers carry data, QPSK below subcarrier 2,048 and 16-QAM from
2,048 on, both of unit mean power.

The test symbols are made in double precision: a channel of six Rayleigh taps
with an exponential profile for each antenna, an amplitude of 4,000, noise
30 dB below the signal, and rounding to 16 bits. The same values serve as the
expected inputs of every later stage.

11.2 Channel Estimation
-----------------------

``kb_chest`` forms the least-squares estimate at every pilot,
*H*\ :sub:`a,m` = *Y*\ :sub:`a,16m` conj(*p*\ :sub:`m`), which needs no
division because the pilots have unit modulus. A pass loads two pilot rows of
the four antennas into one 8x8 block row of the MMRF with ``vld.m``, reads
column 0, which holds the pilot of each row, and multiplies it with ``vcmul``
by the conjugate pilots in Q15. Passes alternate between the two block rows,
so that the loads of one pass never wait for the column read of the last.

The estimates are written as a table of 16-byte rows, row *m* holding antennas
0 to 3 of pilot *m*. The response of taps spaced in time repeats every 4,096
subcarriers, so after the 256 rows the kernel writes row 256 as a copy of row 0
and row -1 as a copy of row 255. A pass takes 8 cycles when the conjugate
pilots and the estimates lie in the other half from the symbol, and 9 when one
of them shares its half, which gives 64 and 72 packets. ``rx_chest``,
``rx_req_lines`` and ``rx_symbol`` start the kernel with
``trig.arm q0, 0x1_0000, kb_chest``.

Between the pilots the response is interpolated linearly, *H*\ :sub:`a,16m+l` =
*H*\ :sub:`a,m` + (*H*\ :sub:`a,m+1` - *H*\ :sub:`a,m`) *l* / 16 for *l* = 0 to
15, with *H*\ :sub:`a,256` = *H*\ :sub:`a,0`. The interpolation runs inside
``kb_eq`` as each vector is combined, because the response of four antennas
would fill 64 KiB, half of a VMEM half.

11.3 Combining
--------------

``kb_eq`` combines the four antennas by maximum-ratio combining without the
division. For every subcarrier it forms

* *z* = sat(round(sum over *a* of *Y*\ :sub:`a` conj(*H*\ :sub:`a`) / 2\ :sup:`15`)),
* *g* = sat(round(sum over *a* of \|*H*\ :sub:`a`\|\ :sup:`2` / 2\ :sup:`15`)),

where *z* / *g* estimates the symbol sent. The sums run in the accumulators
with ``vcmac`` and are read with ``vacc.rd`` at a shift of 15. *g* is written
as a complex word with a zero imaginary part. The demap compares with
thresholds scaled by *g*, so no division is needed anywhere.

A pass of the loop handles one vector of 16 subcarriers. It loads one vector
of the estimate table from row *n*, which holds the estimates of pilot *n* in
word lanes *a* and those of pilot *n* + 1 in word lanes 4 + *a*, so no value
is carried from one pass to the next. One ``vshsubs.h`` with template 28, which
moves word lanes 4 to 7 onto lanes 0 to 3, subtracts the vector from itself
and leaves the step *H*\ :sub:`a,n+1` - *H*\ :sub:`a,n` of every antenna in
word lane *a*. For each antenna a ``vshuf.w`` (templates 16 to 19) broadcasts
that step, ``vcmul`` scales it by the lane weights *l* / 16 in Q15, and one
``vshadds.h`` (templates 24 to 27, which copy word lane *a* into every word)
adds the ramp to the broadcast estimate of pilot *n*. The halfword grain
saturates each part, so these operations give the words of a broadcast,
``vcsub``, ``vcmul`` and ``vcadd``, in 13 V operations a pass in place of 16.
The kernel writes *z* and *g* of every subcarrier, pilots included, in natural
order. Its loop takes 12 cycles a pass, and its length depends on the halves
of its regions, which the scheduler keeps apart within a packet: 76 packets in
``rx_eq`` and ``rx_dma_demap``, 79 in ``rx_symbol`` and 78 in ``rx_steady``.
The pointer of the estimate table starts at row 0 with a stride of 16 bytes.

11.4 Demap
----------

The demap runs on the scalar unit from the DMEM and makes hard decisions. It
reads the *z* words of a window of subcarriers, whole blocks of 16 starting at
a pilot, and the *g* words of its 16-QAM part, skips the pilots and writes one
byte per data RE. With re and im the parts of *z*, the bits are listed in the
following table.

=====  ===========================================================  ===============
Bit    Set when                                                     Modulation
=====  ===========================================================  ===============
0      re < 0                                                       QPSK, 16-QAM
1      im < 0                                                       QPSK, 16-QAM
2      \|re\| x 65,536 > 41,449 x *g*                               16-QAM
3      \|im\| x 65,536 > 41,449 x *g*                               16-QAM
=====  ===========================================================  ===============

The factor 41,449 / 65,536 is 2 / sqrt(10) rounded, the boundary between the
inner and outer levels of unit-power 16-QAM. A 16-QAM part is (1 - 2 *b*\
:sub:`0`)(1 + 2 *b*\ :sub:`2`) / sqrt(10) for the real part and likewise with
bits 1 and 3, a Gray mapping on each axis. Other bits of the byte are zero. The
signs of both parts are gathered into bits 0 and 1 by one ``mulhu`` of
*z* AND 0x8000_8000 with 0x0002_0004, and the magnitudes are compared
unsigned, so a part of -32,768 counts as 32,768.

The demap input of a symbol comes from the DMEM, where the DMA moves the
combined words in the bank cycles that the core leaves idle. A program beside
the background DMA cannot wait for its own transfer to end (section 7.1), so
the chain and symbol programs demap a window that their load image places in
the DMEM, standing for the words that the DMA moved during the previous
symbol. ``rx_dma_demap`` moves the words of ``kb_eq`` with the DMA, polls
SUMMARY until both channels are done and demaps the copy. It runs with the
model's DMA timing (section 7.4) and is compared in every cycle.

The whole-symbol demap of ``rx_steady`` uses a second loop, ``demap_pair``,
whose pass takes QPSK block *q* and 16-QAM block *q* + 128 of the window. A
QPSK RE needs two SLS and two ALU operations, while a 16-QAM RE needs three SLS
and eleven ALU operations, so the pair keeps the SLS slot and both ALU slots
busy together. The last seven 16-QAM REs of a block load re and im once more
with ``ldh`` and compare their magnitudes with floor(41,449 *g* / 65,536), taken
by one ``mulhu`` of *g* with 41,449 x 65,536, which moves two ALU operations to
the SLS slot and gives the same bits. A pass takes 92 cycles, one above the
bound of 91 that its 181 ALU operations set on two slots, beside 89 SLS
operations. Each pointer moves once a pass,
and the other accesses of the block take offsets from the value that they
meet. The loop drains, so no pass reads or writes outside the blocks that it
is given, and a call of *P* passes takes about 92 *P* + 85 cycles.

``rx_demap_pair`` runs the paired loop in three calls of 40, 60 and 28 passes
over a window in DMEM half 1. Its 16-QAM REs take gains from 0 to 32,767 with
parts at the threshold, one above and below it, and at 0, +-1, 32,767 and
-32,768. Each case comes back 7 RE positions on within its block, so it meets
both kinds of 16-QAM RE.

11.5 Programs
-------------

The generators in ``dv/gen`` write the programs of the following table, and a
NumPy script beside each program checks its results. ``dv/gen/rx_sched.py``
schedules the loops of the kernels and of the demap modulo an initiation
interval, gives each value a register per unrolled pass, and folds the packets
into a prologue and a loop of the sequencer or the SU. Passes after the last
one keep the pipeline full to its end, so their loads read defined padding
behind every input, but none of them reaches a store.

======================  =====================  =====================================================
Program                 Generator              Check against NumPy
======================  =====================  =====================================================
``rx_chest``            ``rx_chest.py``        estimate table within 2 LSB of double precision
``rx_eq``               ``rx_eq.py``           estimate table, and *z* and *g* of every subcarrier
                                               at 50 dB SQNR or better
``rx_demap``            ``rx_demap.py``        every byte exactly, 960 QPSK and 960 16-QAM REs
``rx_demap_pair``       ``rx_demap_pair.py``   every byte exactly of ``demap_pair`` over a
                                               whole-symbol window of edge values
``rx_req_lines``        ``rx_req_lines.py``    the results of the requirements' example lines, the
                                               estimate table of ``kb_chest``, and the output of
                                               ``kb_fft`` at 60 dB SQNR or better
``rx_dma_demap``        ``rx_dma_demap.py``    estimates, *z* and *g*, both channels ended with
                                               DONE, the DMEM copy equal to its VMEM source, and
                                               every demapped byte exactly
``rx_chain_fft``        ``rx_chain.py``        the FFT of antenna 0 at 55 dB SQNR or better
``rx_chain_demap``      ``rx_chain.py``        480 demapped bytes exactly
``rx_chain``            ``rx_chain.py``        both of the above, and the cycles of section 11.6
``rx_chain_h1_fft``     ``rx_chain.py``        as ``rx_chain_fft``, with the FFT data in half 1
``rx_chain_h1_demap``   ``rx_chain.py``        as ``rx_chain_demap``, with the FFT data in half 1
``rx_chain_h1``         ``rx_chain.py``        as ``rx_chain``, with the FFT data in half 1
``rx_symbol``           ``rx_symbol.py``       section 11.7
``rx_steady``           ``rx_steady.py``       section 11.8
======================  =====================  =====================================================

In ``rx_req_lines`` the 92 packets of ``kb_fft`` are followed by four NOP
packets inside the kernel, so that ``start_l kb_fft, 96`` hands over a
96-packet kernel as the line is written.

Every check also fails when the commit log holds a trap. Every program but
``rx_dma_demap`` and ``rx_steady`` is compared with the model in every cycle,
beside the background DMA like any other program. These two run without it and
with the model's DMA timing (section 7.4), so they are compared in every cycle
too, DMA included.

11.6 Chained Demap
------------------

The demap of one symbol's REs runs on the SU beside the FFT of the next, the
software pipeline of chained scalar and vector kernels in "FT-Matrix: A
Coordination-Aware Architecture for Signal Processing", section "Requirement of
both tightly and loosely coupled execution". The SU issues ``start_l kb_fft``,
demaps its blocks while the sequencer runs the FFT, and joins with ``wait``.
The demap reads only the DMEM and the FFT only the VMEM, so neither holds the
other.

Three programs measure the pair, each in its own run with the same set-up.
``rx_chain_fft`` runs the FFT of antenna 0 alone, ``rx_chain_demap`` demaps
QPSK blocks 0 to 15 and 16-QAM blocks 64 to 79 of the previous symbol's window
alone (480 REs), and ``rx_chain`` runs both. A run is measured from the issue
of the packet labelled ``region`` (the ``start_l``, or the first packet of the
demap) to the issue of the packet labelled ``region_end``, which follows the
``wait`` or the last demap packet. The programs ``rx_chain_h1_fft``, ``rx_chain_h1_demap`` and ``rx_chain_h1``
repeat the three runs with the FFT data in VMEM half 1, its scratch at 0x10000
and its second-layer plain-stage table at 0x19000 of half 0. ``make rx-chain``
runs all six programs and measures each set on the simulator's commit logs
with ``dv/check_chain.py``. The scratch does not end at the top of half 0,
because the predicated-off stores of the passes around the groups address up to
192 bytes past it, wrapping to bytes 0x00000 to 0x000BF of the half, where the
DMA writes the next symbol. The model reports an access to the bytes of a
running transfer as a program error even when its predicate writes nothing.
The target holds when the pair takes at most 1.05 times the longer single run,
and the measurement fails when the shorter single run is less than half of the
longer one. The check of ``rx_chain`` in ``make test`` measures the single
runs on the model.

Before the measured region, every program starts a DMA transfer of the next
symbol (64 KiB from the AXI side into the VMEM half without the FFT data) and issues a ``wait`` 3
cycles after the START commits. A transfer of *N* bytes cannot read DONE
before 1 + *N* / 64 cycles after its START (Meilen-VDSP DMA Engine, section
6.3), so this ``wait`` lands while the DMA still writes the other half. The
checks read both cycles from the commit log and fail otherwise.

11.7 Symbol
-----------

``rx_symbol`` takes one symbol of four antennas through the whole chain, with
the demap of the previous symbol's window beside the kernels. Its steps are
listed in the following table.

=====  ===============================  =================================================
Step   SIMD side                        SU
=====  ===============================  =================================================
1      idle                             DMA of the next symbol into VMEM half 1, the
                                        early ``wait`` of section 11.6
2      ``kb_fft`` of antennas 0 to 3    the last three pointer words of the call, 16
                                        QPSK and 14 16-QAM blocks beside each FFT, the
                                        first 16 words of the next FFT, ``wait``, BEXP
                                        kept in the DMEM
3      ``kb_chest``, started by its     arms the trigger during the last FFT, ``vrel``,
       trigger                          8 16-QAM blocks, ``wait``
4      ``kb_eq``                        ``start_l``, ``wait``
5      idle                             DMA of this symbol's *z* and *g* window into DMEM
                                        half 1 for the next demap, and of the demapped
                                        bytes to the AXI side
=====  ===============================  =================================================

The symbol lies in VMEM half 0 with the FFT scratch in half 1. ``kb_fft``
works in place, so the four antennas fill 0x00000 to 0x0FFFF, and their
transforms lie there in natural order. ``kb_chest`` and ``kb_eq`` read them through linear
address registers. The kernel writes VA_ADDR0 to VA_ADDR7 and keeps the modes,
so the program sets the modes of section 8.1 once and the table pointers before
every call. The trigger time lies 100 cycles after the ``vrel`` in the model's
run, so that the trigger's prefetch of ``kb_chest``, which waits for the last
FFT to end, is complete. The generator runs the model once to place it.

The check computes the FFT of every antenna against NumPy at 55 dB or better,
the estimates and the combined words from the design's FFT output as in
section 11.5, and the combined words end to end from NumPy's FFT, scaled by
2^-BEXP of each antenna, at 45 dB or better. It also requires every demapped
byte, every DMA destination equal to its source, ``kb_chest``'s first packet 4
cycles after ``i_sys_time`` reaches 0x10000, the early ``wait`` of section 11.6,
and at most 15,000 cycles from the first pointer word of antenna 0 to the
``halt``. The time samples have an rms of 4,000 per part, so their peaks stay
below 21,000. The 55 dB floor applies to these Gaussian-like samples, while the
60 dB of the FFT benchmark applies to its QPSK input.

The combiner weights antenna *a* by 2^-2 BEXP\ :sub:`a`, which is maximum-ratio
combining when the four exponents are equal, as they are in this program. *z* /
*g* still estimates the symbol when they differ, which ``rx_steady`` checks
(section 11.8).

11.8 Steady State
-----------------

``rx_steady`` takes four symbols of four antennas through the whole chain,
symbol *n* in VMEM half *n* mod 2. While one symbol is transformed, estimated
and combined in its half, the program's own DMA channels bring the next symbol
into the other half, move the window of the symbol before into the DMEM and
move demapped bytes out. The SU demaps the window of the symbol before beside
the kernels, and the first passes of each window beside the first two FFTs of
the symbol after. Symbol 0 is in the load image, and symbols 1 to 3 come from
the AXI side. The program runs with the background DMA off and the model's DMA
timing, so it is compared with the model in every cycle.

One ``kb_fft``, one ``kb_chest`` and one ``kb_eq`` serve both halves. Their
interfaces are listed in the following table.

============  =============================================  ===========================
Kernel        Taken from the caller                          Halves
============  =============================================  ===========================
``kb_fft``    19 pointer words (section 8.1), VA_ADDR2 and   D in either half, S in the
              VA_ADDR3 (TB and TA), SC0 and BEXP, set        other, TA4 and TB4 in the
              before every ``start_l``. VA_MODE0 and         halves of S and D
              VA_MODE1 are set back to bit-reverse after
              ``kb_eq``.
``kb_chest``  VA_ADDR, VA_MODE and VA_STEP of va0 to va6     any, 9 cycles a pass
              (symbol, conjugate pilots, estimates), set
              before the trigger
``kb_eq``     VA_ADDR, VA_MODE and VA_STEP of va0 to va7     any
              (symbol, estimates, *z*, *g*, weights), set
              before ``start_l``
============  =============================================  ===========================

The scheduler of ``dv/gen/rx_sched.py`` gives each vector memory access of
``kb_chest`` and ``kb_eq`` its half in both placements, and two accesses share
a packet only when their halves differ in both. ``kb_chest`` keeps its 72
packets, and ``kb_eq`` has 78 packets at 12 cycles a pass.

The VMEM map is given in the following table. The background DMA regions at
0x18000 and 0x38000 are left free, because the load image must not reach them
even when the background DMA is off, and they leave 0x140 and 0x20 bytes of
the two halves unused.

=================  ==========================  =======================================
Region             Address                     Contents
=================  ==========================  =======================================
symbol             0x00000 or 0x20000, 64 KiB  four antennas, then their transforms
FFT scratch        0x10000 or 0x30000, 16 KiB  S of the symbol in the other half
*z*                0x14000, 16 KiB             combined symbols of the last symbol
TB, TA             0x19000, 0x39000            plain-stage twiddles
TA4, TB4           0x1E500 and 0x1E940,        stage 4 twiddles, one copy in each half
                   0x3E540 and 0x3E980
pilots             0x1ED80                     conjugate pilots with padding
weights            0x1FE80                     lane weights *l* / 16
*g*                0x34000, 16 KiB             gains of the last symbol
estimates          0x3EDD0                     rows -1 to 256
=================  ==========================  =======================================

The window of a symbol is every subcarrier, so each symbol demaps 1,920 QPSK
and 1,920 16-QAM REs with the paired loop of section 11.4. The window of symbol
*n* lies in DMEM half *n* mod 2, which lets the DMA fill one half while the SU
demaps from the other, because the core's loads and the store buffer take a
DMEM half ahead of the DMA. The DMEM map of one half is given in the following
table, and half 1 holds the same regions 0x8000 higher. Each half keeps clear
of the background DMA region at 0x5000 to 0x57FF.

=============  ===============  ================================================
Region         Address          Contents
=============  ===============  ================================================
*z*            0x0000, 16 KiB   combined words of every subcarrier
bytes          0x4100, 3,840 B  demapped bytes, one per data RE in order
*g*            0x5800, 8 KiB    gains of subcarriers 2,048 to 4,095
call words     0x7900           pointer words of every ``kb_fft`` call (half 0)
exponents      0x7C00           BEXP of every antenna and symbol (half 0)
=============  ===============  ================================================

The steps of symbol *n* are listed in the following table. The 128 passes of a
window are split into chunks beside six kernels, and the pass numbers are
given in the table. A chunk beside an FFT must end before the FFT does.

=====  ===============================  =====================================================
Step   SIMD side                        SU and DMA
=====  ===============================  =====================================================
1      idle                             polls until symbol *n* is in place, ``start_l``
2      ``kb_fft`` of antenna 0          channels 1 and 2 move the window of symbol *n* - 1
                                        into its DMEM half, passes 0 to 21 of the window of
                                        symbol *n* - 2, ``wait``
3      ``kb_fft`` of antenna 1          passes 22 to 43 of the window of symbol *n* - 2
4      ``kb_fft`` of antenna 2          polls until the window is in, channel 3 moves the
                                        bytes of symbol *n* - 2 out to the AXI side, passes
                                        44 to 65, channel 0 starts symbol *n* + 1, the
                                        early ``wait``
5      ``kb_fft`` of antenna 3          arms the trigger, passes 66 to 88
6      ``kb_chest``, by its trigger     ``vrel``, passes 89 to 99, ``wait``
7      ``kb_eq``                        ``start_l``, passes 100 to 127, channel 1 moves the
                                        first *z* words of symbol *n*, the first 16 words of
                                        the next symbol's first FFT, ``wait``, the FFT modes
                                        set back
=====  ===============================  =====================================================

The window of 24 KiB takes about two FFTs to arrive, because the VMEM halves
are busy with the FFT, so the first passes of a window wait for the FFTs of
antennas 0 and 1 of the symbol after the next. The symbol transfer starts once
the window is in, because the two transfers share the cycles in which the
kernels leave a half idle. ``kb_fft`` of a symbol in half 1 addresses VMEM 0x14000
to 0x140FE with stores that write nothing, past the end of its scratch (section
8.2), and these bytes hold the *z* words of subcarriers 0 to 63. The DMA must
not read them while an FFT runs, so the first 256 bytes of *z* move to the DMEM while ``kb_eq``
still runs, after the chunk beside it, when ``kb_eq`` has stored them, and the
rest of the window follows beside the next symbol's first FFT. Symbol 0 has no
chunk beside ``kb_eq`` and waits 300 cycles instead. After the last symbol the
program demaps the rest of the window of symbol 2 and the whole window of
symbol 3 with no kernel beside them and moves the last bytes out. The
generator runs the model to place every trigger time 60 cycles after its
``vrel``, and it fails when a ``kb_chest`` does not start on its time.

The antennas of each symbol have gains of 0.7, 1.0, 1.3 and 1.8 in turn, so
their exponents differ. The combined estimate *z* / *g* must then lie within
40 dB SQNR of NumPy's double-precision *z* / *g* over the 3,840 data
subcarriers, where the reference combines NumPy's FFT of each antenna scaled by
2^-BEXP of that antenna. The figure is the energy of the reference over that of
the difference.

The check ``dv/tests/cases/rx_steady.py`` rebuilds the VMEM of every symbol
from the vector stores of the simulator's commit log at the end of its
``kb_eq``, because later symbols overwrite the results. For each symbol it
requires the checks of section 11.7 (FFT at 55 dB, estimates, *z* and *g* at
50 dB, end to end at 45 dB), at least two different exponents, *z* / *g* at
40 dB, and every demapped byte equal to NumPy's decision on the window and to
the bits sent. It also requires the two DMEM windows equal to the *z* and *g*
words of symbols 2 and 3, every ``kb_chest`` start 4 cycles after
``i_sys_time`` reaches its armed value, each early ``wait`` before the earliest
DONE of the symbol transfer, every channel ending with DONE, and every FFT call
of symbols 1 to 3 within 1.05 times the same call of symbol 0, which has no
demap beside it. A symbol's cycles run
from the ``start_l`` of its first FFT to that of the next symbol, and the
steady-state figure is the larger of symbols 1 and 2, which must stay within
15,000 cycles. ``make rx-steady`` runs the program and prints the check's
figures.

11.9 Results
------------

The figures of the following table were measured on the simulator. Each line
names the make target that measured it.

=================================================  ============================  ==============================
Measure                                            Result                        Target
=================================================  ============================  ==============================
``kb_chest`` first packet after ``i_sys_time``     4 cycles (cycle 204 for       ``make sim TEST=rx_chest``
reaches 0x10000, and its run                       0x10000 in cycle 200),
                                                   1,056 cycles
Pilot estimates against NumPy                      0.61 LSB worst, 78.8 dB       ``make sim TEST=rx_chest``
``kb_eq`` run, *z* and *g* against NumPy           3,100 cycles, 75.1 and        ``make sim TEST=rx_eq``
                                                   76.8 dB SQNR
Demap of 960 QPSK and 960 16-QAM REs               every byte equal, no bit      ``make sim TEST=rx_demap``
                                                   error against the bits sent
Paired demap, 3,840 REs of edge values             every byte equal              ``make sim TEST=rx_demap_pair``
Chained demap: FFT alone, demap alone, the pair    2,242, 2,005 and 2,242        ``make rx-chain``
                                                   cycles, ratio 1.000 (target
                                                   at most 1.05), shorter over
                                                   longer alone 0.894
The same with the FFT data in half 1               2,242, 2,005 and 2,242        ``make rx-chain``
                                                   cycles, ratio 1.000
Cycles per symbol, four antennas                   13,698 (budget about 15,000)  ``make sim TEST=rx_symbol``
Four ``kb_fft``, first to last packet              8,978 cycles                  ``make sim TEST=rx_symbol``
``kb_chest`` and ``kb_eq`` in the symbol           1,188 and 3,103 cycles        ``make sim TEST=rx_symbol``
FFT of antennas 0 to 3 against NumPy               62.69, 61.04, 61.48 and       ``make sim TEST=rx_symbol``
                                                   59.71 dB
Combining from the design's FFT, and end to end    56.7 and 55.2 dB (*z*)        ``make sim TEST=rx_symbol``
``start_l kb_fft, 96`` on the benchmark's seed 1   66.13 dB                      ``make sim TEST=rx_req_lines``
Cycles per symbol in steady state, symbols 1       13,581 each (budget about     ``make rx-steady``
and 2 (symbol 0 also 13,581), every data RE        15,000)
demapped
Four ``kb_fft``, ``kb_chest`` and ``kb_eq`` of     8,978, 1,188 and 3,102        ``make rx-steady``
every symbol, both halves                          cycles
FFT against NumPy, 16 antennas, exponents 7 to 9   57.97 to 63.78 dB             ``make rx-steady``
*z* and *g* from the design's FFT, worst symbol    55.3 and 58.2 dB              ``make rx-steady``
*z* / *g* with unequal exponents, symbols 0 to 3   51.8, 45.6, 47.5 and 50.7 dB  ``make rx-steady``
                                                   (at least 40 dB)
Demap of the four symbols, 15,360 REs              every byte equal, no bit      ``make rx-steady``
                                                   error against the bits sent
FFT with the demap beside it, worst ratio to the   1.000 in half 0 and in half   ``make rx-steady``
same call alone                                    1 (target at most 1.05)
Early ``wait`` after the symbol transfer's START   330, 74 and 58 cycles after,  ``make rx-steady``
                                                   DONE no earlier than 1,025
Bytes that ``kb_fft`` writes outside D and S,      none, in the one call of      ``make rx-chain``,
store check of section 8.4                         each of four chain programs   ``make sim TEST=rx_req_lines``,
                                                   and ``rx_req_lines``, the 4   ``make sim TEST=rx_symbol``,
                                                   of ``rx_symbol`` and the 16   ``make rx-steady``
                                                   of ``rx_steady``
=================================================  ============================  ==============================

The programs ``rx_chest``, ``rx_demap``, ``rx_req_lines`` and the six chain
programs are the same as before the fused operations. They passed again with
the same figures on the design that has them.

The cycles of each receive-chain kernel before and after the fused operations
are given in the following table. Both columns were measured on the simulator
with the make target named in the row. The first column ran the programs of
release 1.0, those of ``rx_eq``, ``rx_symbol`` and ``fft4096`` on the design
with the fused operations and that of ``rx_steady`` on release 1.0. ``kb_eq``
gives the same words
before and after, so every accuracy figure above stays the same. ``kb_chest``
is bound by the MMRF write port (8 ``vld.m`` a pass), ``kb_fft`` by the vector
memory slots, and the demap runs on the scalar unit, so the fused operations
leave these kernels as they were. No kernel of the chain sums across lanes.

===================  ===============  ==========  ==========  ==============================
Kernel               Program          Before      After       Target
===================  ===============  ==========  ==========  ==============================
``kb_eq``            ``rx_eq``        3,622       3,100       ``make sim TEST=rx_eq``
``kb_eq``            ``rx_symbol``    3,621       3,103       ``make sim TEST=rx_symbol``
``kb_eq``            ``rx_steady``    3,620       3,102       ``make rx-steady``
``kb_chest``         ``rx_symbol``    1,188       1,188       ``make sim TEST=rx_symbol``
``kb_fft``           ``fft4096``      2,239       2,239       ``make sim TEST=fft4096``
Symbol               ``rx_symbol``    14,230      13,698      ``make sim TEST=rx_symbol``
Symbol               ``rx_steady``    14,113      13,581      ``make rx-steady``
===================  ===============  ==========  ==========  ==============================

The ``rx_steady`` symbol of 14,113 cycles before the fused operations already
demaps every data RE (section 11.8), and the window of 1,920 REs of release
1.0 took the same 14,113 cycles.

12 Proofs
=========

12.1 Flow
---------

``make prove`` runs every SymbiYosys script in ``formal/`` as a make job of its
own, so the proofs run side by side with ``JOBS`` parallel jobs. Each script
holds one task and names a time limit. The verdict of a proof is the first word
of the status file that SymbiYosys writes, and only PASS passes. FAIL, UNKNOWN,
TIMEOUT, ERROR and a missing status file fail the target, which prints the
verdict of every proof and the log to read.

The proofs of the following table run at 4 lanes where the unit has a lane
count. The times are processor time, measured with ``make prove`` in a
clean-clone run of ``.ci/run`` on 8 cores shared with other jobs, the trace
rows included.

==========================  ====================================  ==============  ========  ==========
Proof                       Property                              Method          Depth     Time (s)
==========================  ====================================  ==============  ========  ==========
``couple_order``            every SU and kernel packet issues     BMC             11        194
                            once and in order, any program, and
                            no request waits at the queue head
                            on a kernel that waits for its copy
``couple_resume``           the same through suspend and resume,  BMC             17        146
                            fixed program
``couple_copy``             the head invariant on the I-Buff      PDR             all       194
                            with its request sources abstracted
``couple_copy_wait``        a copy ends within the bound, for     BMC             33        364
                            kernels of 1 or 2 packets (B = 22)
``couple_progress``         a held ``start_l`` issues within the  BMC             34        262
                            bound, a resumed kernel 2 cycles
                            after it is resident
``couple_copy_cover``       long waits for a copy are reached     cover           30        19
``couple_progress_cover``   long waits of both kinds are reached  cover           30        14
``shuf_template``           a ``vshuf`` or shuffle-add of a       BMC             9         496
                            template gives the pattern last
                            written to it
``shuf_pattern``            decompression and crossbar give the   induction       all       52
                            template's pattern
``shuf_fused``              a ``vshuf`` or shuffle-add gives the  induction       all       345
                            pattern plus or minus vb, saturated
                            where the operation says
``mmrf_readback``           MMRF words read back as written, by   PDR             all       530
                            row and column
``vmem_unaligned``          unaligned loads and stores match a    BMC             11        576
                            byte array
``trace_fifo``              the trace FIFO (8 bytes, 4-byte       BMC             16        150
                            writes) loses, duplicates and
                            reorders no byte
``trace_overflow``          after a dropped cycle no byte is      BMC             16        4
                            written before an OVERFLOW, and a
                            dropped cycle writes nothing
==========================  ====================================  ==============  ========  ==========

The trace encoder has no lane count, and its FIFO proof runs at a reduced depth
and write width through the module's parameters.


A harness reads the design's own files, except that each replaces the RAM
wrapper by a small formal model of its own (sections 9.2 and 9.3), because the
proof front end takes no implication or sequence operator and the macro models
would give the solver every word of every template or packet. The assertions of
the design modules that use such operators are left out of the proofs by
``FORMAL`` and run in every simulation.

12.2 Issue order
----------------

The harness ``formal/mvd_couple_formal.sv`` holds fetch, dispatch, trap control
and the coupling control with the decoders of both streams. The lane array and
the memories take no part in issue and are left out. The IMEM holds 16 free
packets and repeats them through the address space, and the solver chooses the
kind of each packet and its fields once for the whole proof. The kinds are
listed in the following table.

==============  =============================================================
Kind            Packet
==============  =============================================================
NOP             every slot NOP
scalar          ``addi`` in S0
vector          ``valu.vv`` in V0
``loop``        SLP or LP 0 or 1, START 1 or 2 and END 3 or 4 packets after
                it, an immediate count of 0 to 3
``bpush``       in S1, committed 4 cycles after issue as the scalar unit does
``bpop``        in CTL
``start_l``     kernel of 1 to 4 packets in IMEM block 0 or 1
``wait``        in CTL
``vrel``        in CTL
``ibpf``        kernel as for ``start_l``
``rti``         in CTL
==============  =============================================================

The same rows serve the SU, the handler of line 0 at IVEC (0) and every kernel,
so a kernel runs whatever rows its descriptor names. The interrupt line, a due
trigger entry with a kernel chosen by the solver, its arming prefetch and
``trig_armed`` are free in every cycle. The core starts at START_PC (8) with IE
set, as after an earlier run that set IE and halted, so that an interrupt can
be taken from the first packet on.

The reference streams follow the Meilen-VDSP Programming Model alone: the SU
steps through its packets with LP0 and LP1, takes the handler at an interrupt
entry and returns to EPC at ``rti``, and the kernel stream starts at a
``start_l`` or trigger claim, follows SLP0 and SLP1, ends after its last packet,
is suspended at an entry and resumes from ESEQ at ``rti``. A handler can move
the resume point by a write of ESEQ, but no packet kind writes ESEQ, so the
reference resumes from the ESEQ that the entry wrote. The harness asserts that
no write of ESEQ commits. The properties
require every SU packet and every kernel packet to issue in the reference order,
the sequencer state and the mode to agree with the reference, EPC to name the
SU's next packet at an entry, a trigger claim only with the core loose and the
sequencer idle, the first kernel packet 2 cycles after its claim, and the
handler's first packet in DI 3 cycles after the entry. The claim of a trigger
and its cancellation are taken from the design, because residency depends on the
copy timing.

The assumptions are the program rules of the Programming Model and the
Meilen-VDSP Coupling Control datasheet. They are listed in the following table.

========================================  ===================================================
Assumption                                Reason
========================================  ===================================================
no decode trap in either stream           a trap cancels issued packets and the core halts,
                                          which the property does not describe
a ``loop`` does not rewrite an active     Programming Model, section 4.5, read both for the
loop whose END is one of its next two     next two addresses and for the next two packets in
packets                                   issue order, as the model reads it (section 2.12)
a sequencer loop lies inside its kernel   Coupling Control datasheet, section 4.4
an ``ibpf`` issues with fewer than four   Coupling Control datasheet, section 3.2
requests queued
``rti`` issues with IE clear              Programming Model, section 6.2 (section 12.7)
========================================  ===================================================

The I-Buff RAM is replaced by one written bit per entry. Because the IMEM
repeats every 16 packets and 16 divides the I-Buff size, a correct copy into
entry e holds row e mod 16, so the model returns that row for a written entry
and NOP for an entry never written. It asserts that every copy writes that row
and that no read meets a write of the same entry, which the wrapper leaves
undefined. Registers without reset start at zero, and arrays start free.

``couple_order`` proves these properties for every program to 11 cycles from
reset. ``couple_resume`` reads the same harness with the rows fixed to a
``start_l`` of a one-packet kernel, which the trigger unit may also prefetch and
start, two free rows, a ``wait`` and a handler that is a single ``rti``, with the
interrupt and trigger inputs free, and proves the properties to 17 cycles.

In ``couple_order`` the first packet issues in cycle 3, a kernel's first packet
can issue in cycle 7 and an interrupt entry can come at the end of cycle 4, so
starts, holds, loops, the queue, trigger starts, entries and handlers are
reached, but the resume of a suspended kernel after ``rti`` is not. In
``couple_resume`` a resumed kernel packet can issue in cycle 14. Each further
cycle of ``couple_order`` took about three times as long as the one before, so
12 cycles would take about 8 minutes of one core. A run to 12 cycles was not
completed on the shared machine, so the proof stays at 11.

12.3 Template memory
--------------------

The harness ``formal/mvd_shuf_template_formal.sv`` holds the whole shuffle unit
with its template memory, the live-value table and the AXI port. One template,
chosen in reset, is tracked through ``vtm.wr`` in either slot with free
predicates, AXI writes with free byte strobes, and AXI reads. The bank model
``formal/mvd_shuf_ram_formal.sv`` stores that template in each of the four
banks and returns a free word for any other template and for a read of the
word written on the same edge. A shuffle is a ``vshuf`` or one of the
shuffle-adds and takes a source whose byte k holds k, so every result byte
names the source byte that the template selected. A shuffle-add takes a zero
vb and a ``vshuf`` a free one. The pattern proof shows that the crossbar moves
any source by the same selects, and the fused proof covers the adder.

The reference keeps the tracked template as the Meilen-VDSP Shuffle Unit
datasheet, section 5.2, orders its writes: a ``vtm.wr`` reads at age 1 and
writes at commit, an AXI write merges at its grant and writes in the next cycle,
and a read sees every write of its own cycle. Bytes never written are not
compared. The free inputs are shaped into packets that keep the in-flight rule,
so a template is not read by a ``vshuf`` or ``vtm.wr`` issued 1 to 3 cycles
after a ``vtm.wr`` of it, and one packet writes a template once. The properties
require every shuffle of the template to return its pattern, every result
valid bit at age 4 unless killed, every AXI read to return the template, and the
AXI grant to keep the rules of section 5.3. Kills are free. Reset is taken only
at the start, so a reset in the middle of traffic is left to the unit testbench.

The times of ``shuf_fused`` and ``shuf_template`` for this harness were
measured with ``make prove-shuf_fused`` and ``make prove-shuf_template`` alone
on the shared machine under a load of about 8 on 8 cores, not in the
clean-clone run. Runs of the same harnesses on the RTL before the predecode
of the shuffle unit, with a lighter load, took 201 s and 282 s. The harness of ``shuf_fused``
(``formal/mvd_shuf_fused_formal.sv``) holds the whole shuffle unit and issues
free ``vshuf``, ``vshadd``, ``vshadds``, ``vshsubs`` and other operations in
both slots, with free grains, va, vb, kills and resets. Its bank stand-in
returns a free template for every read and nothing writes a template, so the
template memory path is left to ``shuf_template``. The reference clamps the
exact sum or difference of the signed elements at the grain. The crossbar
output at age 3 is a proved lemma on the way to the result (Meilen-VDSP
Shuffle Unit, section 6.2). A copy of the RTL whose
saturation ignored the overflow of byte 1 of every word failed the proof at
step 5.

12.4 MMRF read-back and unaligned access
----------------------------------------

``formal/mmrf_readback.sby`` and ``formal/vmem_unaligned.sby`` are described in
the Meilen-VDSP Matrix Register File and the Meilen-VDSP Vector Memory
datasheets, each in its section Verification. Both track one word or byte chosen in reset against a
reference of the specification.

12.5 Assertions in the top-level simulation
-------------------------------------------

The property of each proof also runs as concurrent assertions in every
top-level simulation, bound into the product units at 16 lanes. The checkers
are listed in the following table.

=============================  ==========================  ========================================
Checker                        Bound into                  Property
=============================  ==========================  ========================================
``mvd_issue_order_check``      ``mvd_top``                 kernel packets in order from the claim,
                                                           resume at the next packet unless ESEQ
                                                           was written, ``start_l`` to first
                                                           packet 2 cycles unless an ``rti`` of
                                                           that cycle ends the kernel and
                                                           discards a packet with a decode cause,
                                                           SU return to EPC unless EPC was
                                                           written, also in the ``rti``'s cycle
``tb_template_check``          ``mvd_shuf``                every ``vshuf`` returns the pattern of
                                                           its template as last written, every
                                                           shuffle-add that pattern plus or minus
                                                           vb at the grain, saturated where the
                                                           operation says, every AXI read returns
                                                           the template
``tb_mmrf_check``              ``mvd_mmrf``                ``mrd`` and ``vst.m`` data equal the
                                                           words last written, by row or column
``tb_vmem_check``              ``mvd_vmem``                load bytes equal a byte array of the
                                                           VMEM at any offset
``a_head_waits_on_running``    ``mvd_couple``              a request waits at the queue head only
                                                           on a running kernel that does not wait
                                                           for its copy
``a_copy_progress``            ``mvd_couple``              a held ``start_l`` or resumed kernel is
                                                           copied within 778 free IMEM cycles of
                                                           one unbroken stretch
``a_resume_after_copy``        ``mvd_seq``                 a resumed kernel issues 2 cycles after
                                                           it becomes resident, unless an ``rti``
                                                           of that cycle ends it and discards a
                                                           packet with a decode cause
=============================  ==========================  ========================================

In ``irq_eseq_skip`` and ``irq_eseq_other`` the handler writes ESEQ before its
``rti``, so the kernel resumes at a packet that no suspension left (Meilen-VDSP
Coupling Control datasheet, section 6.3). The first moves the resume packet of
the suspended kernel 10 packets on, and the second names a packet of another
kernel.

``tb_template_check``, ``tb_mmrf_check`` and ``tb_vmem_check`` are in
``dv/tb`` and print at the end of a run how many results they compared. The
template checker takes a ``vtm.wr`` write from the unit's own commit, whose data
the commit log compares with the model.

Registers and templates that a program has not written are unknown in the
four-state simulator, and a program may shuffle them as long as vp masks the
elements that take them. The template checker therefore compares a result byte
only when it is defined, by the rules of the following table. A carry or a
clamp spreads an unknown bit over its element, so a shuffle-add element is
compared whole or not at all.

=================  ================================================================
Result             Byte compared when
=================  ================================================================
``vshuf``          the template field of its element lies in template bytes that
                   have been written
shuffle-add        the same, and every byte of the source element that the field
                   selects and every byte of its vb element is known
=================  ================================================================

At the end of a run the checker prints, for ``vshuf`` and for the
shuffle-adds, how many results it compared whole, in part and not at all. A run
in which results of one kind came out and none of them was compared fails. A
result that breaks the in-flight rule of its template is not compared. The byte array of ``tb_vmem_check``
takes committed stores from the unit's trace and DMA and AXI writes at their
grant, and it does not compare a byte that a store of age 3 or 4 or an external
write within 2 cycles of the load's read may change. Each checker was seen to
fail on a planted fault in a copy of the RTL: the live-value select of the
template memory reversed, the row of the MMRF column read shifted by one, and
the rotation of the VMEM load data off by one byte. The shuffle-add part of
``tb_template_check`` failed ``fused_shadd`` with the saturation of byte 1 of
every word dropped, and with the comparison of defined elements it failed
``fused_shadd`` on a copy of the RTL with row 69 of the mutant table (the
overflow test of ``mvd_shuf_add`` with ``||`` for ``&&``), a deliberate test
bug. That row is retired, because its line went with the spaced add that the
carry-select add replaced.

12.6 Left out
-------------

The proofs leave out the behaviour of the following list, which the unit
testbenches and the top-level programs cover.

* Issue order: traps and kills, debug halts and steps, AXI writes to the IMEM,
  the queue's words, register counts of ``loop``, LP CSR writes, more than one
  interrupt line, and every cycle beyond the depths above.
* Template memory: reset in the middle of traffic and more than one template
  at once.
* Unaligned access: post-modify, the external ports and parity injection.

12.7 Issues found by the proofs
-------------------------------

The issue-order proof found the two cases of the following table, in which the
design and the model agreed and the specification did not settle the outcome.
Both are now settled by the specification.

=================================  =====================================================
Case                               Resolution
=================================  =====================================================
a kernel's last packet lands       the kernel is refused from the resident table, as
while a later request that         the Coupling Control datasheet, section 3.4, now
overlaps it has its last packet    states, and the design follows. The proof runs
still in flight                    without an assumption for this case, and the
                                   assertion ``a_resident_not_in_flight`` of
                                   ``mvd_ibuf`` checks that no resident kernel overlaps
                                   a packet being read or landing.
an interrupt is accepted between   the entry is taken ahead of the ``rti``'s STATUS
an ``rti``'s issue and its commit  restore, which then copies the ESTATUS that the entry
                                   wrote, so the new handler would run with IE set and
                                   HANDLER clear. The Programming Model, section 6.2,
                                   now requires an ``rti`` to issue with IE clear, and
                                   the proof assumes this program rule.
=================================  =====================================================

The reference model follows both resolutions. ``couple_resident_landing``
reaches the first case with a trigger start and an ``ibpf`` of the same start
packet. ``couple_resident_alias`` reaches it with ``start_l`` and an ``ibpf``
of a kernel at another IMEM address that maps to the same I-Buff entry, so
that a packet read from that entry too early would show in the commit log. The
model reports an ``rti`` issued with IE set, as interrupt acceptance sees it, as
a program error (section 2.13), which ``irq_rti_ie_set`` expects.

13 Coverage
===========

13.1 Collection
---------------

Every Verilator build of the system testbench and of the unit benches is
compiled with line and branch coverage and with the cover points
(``--coverage-line --coverage-user``). Each run writes a coverage file of its
own to ``build/coverage/runs``, named after its test, with a suffix when a
test runs its bench several times. ``make test`` therefore leaves a coverage
file for every Verilator test, and ``make coverage`` runs again only the tests
whose file is missing or older than a file of the RTL or the benches, or than
the test's own program. Run after ``make test``,
as in CI, it only merges and reports. The line counters split the stage
vectors of the VMEM rotator, which Verilator then reports as circular, so the
coverage builds waive that warning for this one file
(``dv/coverage/coverage.vlt``). The lint target checks the RTL without
coverage.

The programs run in Verilator are those of the ``*_verilator.txt`` lists.
``cov_verilator.txt`` adds the directed ``cov_*`` programs, written for holes
of the report, and existing programs chosen because they reach cover points
and lines that the other subsets miss.

13.2 Merge and report
---------------------

``verilator_coverage --write`` merges the files into
``build/coverage/merged.dat``, and ``verilator_coverage --annotate`` writes the
annotated sources to ``build/coverage/annotated``. ``dv/coverage/report.py``
then counts the points of the files under ``rtl/``. A line or branch point
counts as hit when any instance in any run hit it, because the instances of a
module share its source position. A line is covered when a line or branch
point that spans it was hit. The report gives lines and branches for each
unit folder and over the core, lists every missed cover point, and writes
every unhit line, branch and cover point to ``build/coverage/holes.txt``.

``make coverage`` fails when any of the following holds:

* lines or branches over the core below 90%,
* a cover point bin with no hit, or fewer bins than the 589 of the Test Plan,
* a Verilator test without a coverage file, unless it is listed in
  ``dv/tests/known_failures.txt``,
* a coverage file that is missing, empty or holds a line that does not parse,
* a missing exclusions file or an exclusion without a reason.

13.3 Exclusions
---------------

Every exclusion is a line of ``dv/coverage/exclusions.txt``, as a file
pattern, an optional line range and the reason. A range excludes every point
that lies wholly inside it. The exclusions are listed in the following table.

=========================================  =================================================
Exclusion                                  Reason
=========================================  =================================================
``rtl/macros/*``                           simulation models of the SRAM and register file
                                           macros
``rtl/couple/mvd_issue_order_check.sv``    checker of the simulation file list, not shipped
``rtl/dma/mvd_dma_chan.sv:261``            default of the channel state case, whose four
                                           states are all listed
``rtl/fe/mvd_csr.sv:619``                  default of the run state case, whose fourth code
                                           is never assigned
``rtl/sys/mvd_axi_sub_imem.sv:186``        default of the flush state case, whose four
                                           states are all listed
=========================================  =================================================

13.4 Cover points
-----------------

``dv/tb/tb_cover.sv`` is bound into ``mvd_top`` in the Verilator build only and
samples the nets of the design. Verilator returns 0 from ``get_coverage()``,
so the report reads the count of every bin from the coverage files. The cover
points and their state are listed in the Test Plan, section 3.

The clamp bins of the fused operations are sampled where the operands and the
committed result are both in view. The shuffle-add clamps are sampled by
``tb_template_check`` in ``mvd_shuf``, from the shuffled element and vb at age
2, the predicate mask of the unit's ``i_src_mask`` and the compared result at
age 4. The add-shift bins are sampled by ``tb_cover``, which keeps a copy of
the VRF from the committed writes of ``trace_vrf``, reads va and vb from it
(or the scalar operand of the issued packet) at age 1, and matches the V0 or
V1 write at age 4. An element is sampled only when its operands are known and
its committed value equals the clamped exact result, and the testbench prints
how many elements it sampled and how many differed from the copy.

13.5 Results
------------

The figures of the following table were measured with ``make coverage`` after
``make test`` in a clean clone, over the 124 program and bus tests and the unit
bench tests that run in Verilator. The targets are 90% of lines and 90% of
branches over the core.

========  ========================  ========================
Unit      Lines                     Branches
========  ========================  ========================
common    71 of 71, 100%            38 of 38, 100%
couple    336 of 336, 100%          116 of 116, 100%
dma       719 of 720, 99.9%         224 of 224, 100%
fe        756 of 756, 100%          243 of 244, 99.6%
lane      760 of 760, 100%          204 of 204, 100%
mmrf      110 of 110, 100%          36 of 36, 100%
shuf      156 of 156, 100%          58 of 58, 100%
su        619 of 619, 100%          68 of 68, 100%
sys       576 of 576, 100%          192 of 192, 100%
tiu       225 of 225, 100%          72 of 72, 100%
top       5 of 5, 100%              4 of 4, 100%
trace     546 of 547, 99.8%         206 of 208, 99.0%
vmem      352 of 353, 99.7%         106 of 106, 100%
core      5,231 of 5,234, 99.9%     1,567 of 1,570, 99.8%
========  ========================  ========================

All 589 cover point bins are hit, the 76 bins of the fused operations, their
60 bins of saturated results and the 24 of the trace packets and the overflow
path among them. The empty default of the field case of the VAGU register
write (``mvd_vagu.sv`` line 195) is not reached, and neither is a ``csrr`` in
the commit cycle of a ``csrw`` to a DMA register other than CTRL and STATUS
(``mvd_dma_regs.sv`` line 173). No program writes TVEC in a packet that
traps precisely, so the select of the entry vector that leaves out such a
write (``mvd_csr.sv`` line 569) is not reached in Verilator.

Verilator 5.052 reads a case item or an ``if`` whose body is a function
``return`` as never run, however often it runs, and it never counts a
constant function evaluated at elaboration. A small probe of the tool
confirmed both. The legality functions of ``mvd_decode``, the next address
of ``mvd_loop_ctl`` and the beat functions of ``mvd_axi_sub_pkg.sv`` are
therefore written with a result that each branch assigns and one ``return``
at the end, and the word map of ``mvd_tiu`` is built in an ``always_comb``.
Each rewritten unit, and each layout unit that holds one (``mvd_dispatch``,
``mvd_fetch``, ``mvd_couple``), was proved equal to the RTL before the
rewrite by ``make rtl-equiv``. Functions of a package carry no coverage point
at all, so the rewrite of ``mvd_axi_sub_pkg.sv`` does not change a figure.
The programs ``cov_cycle_hi`` (a ``csrr`` of CYCLE_HI, which the model reads
as 0 because a run stays far below 2^32 cycles from reset) and
``cov_ctrl_strobe`` (APB writes of CTRL with byte strobe 0 clear) reach the
last two holes of the front end and of the control block. Before the rewrite
the front end read 599 of 679 lines (88.2%) and ``mvd_tiu`` 207 of 227.

14 Fused Operations
===================

14.1 Model
----------

The model computes the shuffle-adds and add-shifts of the Instruction Set,
section 5.7, on exact integers. A shuffle-add reads its template and va as
``vshuf`` does, with the same in-flight and AXI window rules (section 2.4), and
reads vb, which fn names, under the in-flight rule. An add-shift takes its
second operand from vb, from a scalar register broadcast at the grain or from a
BCQ pop. The ``.vq`` forms pop like ``valu.vq``: in tight mode a packet that
pops more words than the queue holds takes BCQ_EMPTY, and in a kernel the
sequencer holds on an empty pop. Grain 3, a shift at or above the element width,
b[5] set in a ``.vv`` form and a non-zero b in a ``.vq`` form are illegal
encodings.

``dv/model/check_numeric.py`` compares the element arithmetic of the model with
NumPy through the model's self-test. For the fused operations it runs every
shuffle-add at every grain and both add-shifts at every grain with shifts 0, 1,
2, half the element width, the width less 2 and the largest, each on the
corner pairs and 400 random pairs.

Note that an add-shift clamps only at shift 0 and in ``vsubsh`` at shift 1 of
the largest element less the most negative one. At any larger shift the
rounded quotient of two elements lies inside the element range. The programs
still apply the corner operands at every shift.

14.2 Directed programs
----------------------

The generator ``dv/gen/fused_directed.py`` writes the programs of the following
table into ``dv/tests/cases``. Each program loads its inputs through a
post-incremented pointer and stores its results the same way, so every vector
is one 64-byte AXI line at 16 lanes and the first 16 bytes of that line at 4
lanes, and the same program runs at both lane counts. The inputs lean to the
saturation ends, and every result register starts at zero, so that masked
bytes are defined. The programs run beside the background DMA at 16 lanes and
are compared with the model in every cycle.

=========================  ===============================================================
Program                    Cases
=========================  ===============================================================
``fused_shadd``            each shuffle-add at each grain in V0 alone and in both slots,
                           with random templates and predicated lanes, va equal to vb, and
                           both slots on one template
``fused_addsh``            both add-shifts in the ``.vv`` and ``.vs`` forms at each grain
                           with shifts 0, 1, half the width and the largest, on the pairs
                           of the largest and most negative elements, corner data and
                           scalars that hold the corners, with predicated lanes
``fused_bcq``              ``.vq`` forms in tight mode, one and two pops in a packet, and
                           in a kernel whose first packet pops two words before the SU
                           pushes them, so that the sequencer holds, and in both modes a
                           packet of ``bpop`` and two ``.vq`` pops, which take the words in
                           the order CTL, V0, V1
``fused_template``         templates rewritten by ``vtm.wr`` 4 cycles before a shuffle-add
                           and by an AXI write between two shuffle-adds, outside the
                           write's window of 64 cycles
``fused_irq``              four entries of line 3 while shuffle-adds and add-shifts issue
                           in every packet of a stretch of 48 packets
``fused_irq_kernel``       three entries of line 4 that suspend a kernel whose loop issues
                           shuffle-adds and add-shifts in both slots of every packet, each
                           resumed by ``rti``
``fused_traps``            twelve illegal fused encodings in V0 and V1, each taken by a
                           handler that skips the packet, fused operations cancelled by a
                           misaligned load in their packet, and the largest legal shifts
``fused_inflight_vb``      vb of a shuffle-add read 3 cycles after its write (program
                           error)
``fused_rewrite_3``        a template read by a shuffle-add 3 cycles after ``vtm.wr``
                           (program error)
``fused_unknown``          each shuffle-add at each grain with va, vb or both loaded in
                           part (4, 16 or 32 bytes) and vp masking the elements that take
                           the bytes never written, and a ``vshuf`` of the 16-byte
                           register, so that the template checker compares part of a
                           result (only v1 is partial at 4 lanes)
``fused_unknown_word``     a ``vshuf`` and each shuffle-add at halfword grain that write
                           halfword 2 from known bytes under vp while halfword 3 of the
                           same word takes bytes of v1 never written, at 16 and 4 lanes
=========================  ===============================================================

``dv/tests/lists/fused.txt`` lists them, and ``lanes4.txt`` lists every one that
has a simulation as ``<name>_l4``. ``fused_verilator.txt`` runs ``fused_shadd``,
``fused_addsh``, ``fused_bcq`` and ``fusedsum_s1`` in Verilator for coverage.

14.3 Reduction kernel
---------------------

The generator ``dv/gen/fusedsum.py`` writes a kernel, ``kb_sum``, that loads
eight vectors and reduces each across the lanes with one shuffle-add for each
halving. The word template of step *t* gives output lane i the word of lane
i XOR (``LANES`` / 2^(t+1)), and the halfword template the same part of that
lane, so after log2(``LANES``) steps every lane holds the total (four steps at
16 lanes, two at 4). Vectors 0 to 3 sum their words with ``vshadd.w``, vectors 4
and 5 sum their complex samples with ``vshadd.h`` and wrapping parts, and
vectors 6 and 7 with ``vshadds.h`` and saturated parts. Vector 6 has large
positive real parts and vector 7 large negative imaginary parts, so that the
saturated sums reach both rails. The SU starts the kernel with ``start_l`` and
waits for it.

``dv/tests/cases/fusedsum.py`` takes the inputs from the load image and the
results from the simulator's memory image. It requires every lane of a word
vector to hold the sum of the words modulo 2^32, every lane of a wrapping
vector the sums of the parts modulo 2^16, and every lane of a saturated vector
the result of the same tree with NumPy's clip at each step, and it fails when
the saturated sums do not reach both -32768 and 32767. It reads the lane count
from the word that the generator places at DMEM 0x200. The tests
``fusedsum_s1`` and ``fusedsum_s2`` run at 16 lanes and ``fusedsum_s1_l4`` at 4.

14.4 Random programs
--------------------

The random generators draw the fused operations only for new seeds, so that
the programs of the listed seeds stay the same. The rules are listed in the
following table.

==================  ===========  ===================================================
Generator           From seed    Fused operations
==================  ===========  ===================================================
``rand_vector``     100          shuffle-adds from 8 templates of the load image,
                                 add-shifts in every form with shifts 0, 1, the
                                 largest or any, BCQ pushes in S1 for the ``.vq``
                                 pops, corner data and scalars
``rand_mmrf``       100          seven in ten shuffles become shuffle-adds, beside
                                 ``vtm.wr`` and the AXI template accesses
``rand_couple``     300          half the vector operations of kernels and tight
                                 blocks become add-shifts, queue pops among them
``rand_dbg``,       300          the coupling program of the same seed, with its
``rand_dbgmem``                  add-shifts, under halts, steps, breakpoints and
                                 watchpoints
==================  ===========  ===================================================

Seeds 101 to 104 of ``rand_vector``, 101 and 102 of ``rand_mmrf``, 301 and
302 of ``rand_couple`` and 301 of ``rand_dbg`` and ``rand_dbgmem`` run at 16
lanes, and seeds 101 and 102 of ``rand_vector``, 101 of ``rand_mmrf`` and 301
of ``rand_couple`` and ``rand_dbg`` at 4 lanes.
Without the disarm, 3 of 18 seeds of ``rand_couple`` from 303 on ended with a
handler's trigger armed for a time between the halt and the counter reads,
which section 2.11 excludes, and differed from the model in CNT_LATE_TRIG
alone. The 83 older seeds of the lists for these generators, and for ``rand_matrix``,
``rand_dbg`` and ``rand_dbgmem``, which build on them, were generated again
with the changed generators and equal the programs of the generators before
the change byte for byte.

The disarm was later extended to every seed with arming handlers, which adds
nine packets before the halt of ``rand_couple`` seeds 100 to 299. For each of
the 18 listed seeds in that range the model's commit log is unchanged up to
the former halt, and of the counters only CNT_CYCLE and CNT_ISSUE_SU change,
by 9. At their former halt 11 of these seeds still held an entry armed for a
time 131 to 565 cycles later, which the counter reads had come before. The
programs of the other seeds, and every ``rand_dbg`` and
``rand_dbgmem`` program, are unchanged, because their handlers arm no trigger.

14.5 Results
------------

Every program of ``dv/tests/lists/fused.txt`` and every fused entry of
``lanes4.txt`` passed with ``make sim TEST=<name>`` on the simulator, and the
four programs of ``fused_verilator.txt`` passed with ``make sim
TEST=<name>_vl`` in Verilator. The coverage files of those four Verilator
runs hit all 76 bins of the fused operations in the Test Plan, section 3, and
every line and branch point of ``rtl/lane/mvd_vaddsh.sv`` and
``rtl/shuf/mvd_shuf_add.sv``. The clean-clone ``make coverage`` of section
13.5 hits every bin of the Test Plan with them.

The run times are listed in the following table. Each is the wall time of one
``make sim TEST=<name>`` with the builds in place, on one core of the shared
machine, and includes the assembler, the model and the comparison.

==========================================  =====================  ==============
Tests                                       Count                  Time
==========================================  =====================  ==============
directed and reduction programs, 16 lanes   11 (2 model only)      0.5 to 5.3 s
random programs with fused seeds, 16 lanes  10                     4.9 to 10.1 s
runs at 4 lanes                             13                     1.1 to 6.3 s
Verilator runs                              4                      16 to 31 s
==========================================  =====================  ==============

Together they add about 4 processor minutes to the test step.

With the template checker comparing the defined elements (section 12.5), the
23 programs of ``fused.txt`` and the 10 fused entries of ``lanes4.txt`` were
run again with ``make test-<name>`` on the simulator. The table below gives
the outcome.

===============================  ======  ======  =============================
Set                              Runs    Passed  Failed
===============================  ======  ======  =============================
``fused.txt``, 16 lanes          23      21      ``fused_unknown``,
                                                 ``fused_unknown_word``
fused entries of ``lanes4.txt``  10      9       ``fused_unknown_word_l4``
other programs that shuffle      53      53      none
===============================  ======  ======  =============================

The other programs are the ``shuf_*`` programs, ``mmrf_kill``, ``rx_eq``,
``rx_symbol``, ``rx_dma_demap``, ``rx_req_lines`` and the listed seeds of
``rand_vector``, ``rand_mmrf`` and ``rand_matrix`` at 16 and 4 lanes.
``rx_steady`` and the chain programs were not run again. In every run that
passed, the checker compared every ``vshuf`` and shuffle-add result whole,
except nine shuffle-adds of ``fused_unknown_l4`` that it compared in part.

The three failures are listed in ``dv/tests/known_failures.txt``. In the
four-state simulation the shuffle unit returns unknown bytes for a whole
32-bit word as soon as one element of the word takes source or vb bytes that
were never written, although the other elements of the word have known
operands, and the unit's own ``a_plain_result`` assertion fails on such a
``vshuf``. In ``fused_unknown_word`` the result reaches the commit log, where
halfword 2 of v11 to v14 commits unknown under vp while the model writes the
values of the Instruction Set, section 5.7 (0x8001, 0xC877, 0xC877 and 0x8000
at 16 lanes). The shuffle-add proof, whose operands are free two-valued
inputs, shows every element correct for known operands, so the unknown bytes
are expected to arise in the four-state evaluation alone. Their cause in the
RTL was not traced.

15 Instruction Trace
====================

15.1 Capture
------------

Every program runs with the trace on. Before the program's own set-up writes,
the testbench writes TRC_ATID 0x15, TRC_SYNC 256 and TRC_CTRL 0xF (EN, SU_EN,
K_EN and TS_EN), so a program changes any of them with a set-up write of its
own. ``+trace=0`` leaves the trace off. The trace changes no issue cycle, so the
model accepts writes to the trace window in the set-up and during the run and
only keeps the registers for ``apbr``. The runner gives the model the
testbench's writes ahead of the set-up (option ``--trace-setup``).

The model answers ``apbr`` of the trace registers as listed in the following
table. A read of a reserved word (0xA10 to 0xA1F) is a program error, because
it is answered with ``o_pslverr``.

==========  ===============================================================
Register    Value compared
==========  ===============================================================
TRC_CTRL    bits [3:0] as last written, every other bit 0
TRC_SYNC    bits [15:0] as last written, every other bit 0
TRC_ATID    bits [6:0], with a write taken only while EN is clear. After the
            trace has been enabled once, a write with EN clear depends on
            STATUS.EMPTY, and a later read is a program error.
TRC_STATUS  bits [31:18], which must read 0. OVERFLOWS, EMPTY and OVERFLOW
            depend on the sink and the FIFO, which the model does not follow,
            so the runner masks bits [17:0] of the B event in both logs.
==========  ===============================================================

``tb_atb_sink`` is the ATB sink on the trace port. ``i_atready`` is high unless
a stimulus ``atready 0`` holds it low, or ``+atb_stall=P`` starts a stall in P
percent of the ready cycles, each 1 to ``+atb_stretch=N`` cycles long. A
stimulus ``flush`` raises ``i_afvalid`` until ``o_afready``. After the
read-back the sink ends every stall and requests one more flush, and the
testbench then reads TRC_STATUS until EMPTY is set, so that the capture holds
every byte traced during the run. It fails the test on any of
the following:

* ``o_atvalid`` dropped, or ``o_atdata``, ``o_atbytes`` or ``o_atid`` changed,
  before ``i_atready``,
* an unknown payload, or a byte above the valid ones that is not zero,
* ``o_afready`` without a request, or a flush not done after 20,000 cycles,
* ``o_atvalid`` or ``o_afready`` high in reset,
* a transfer whose ID is not the TRC_ATID of the cycle before it first
  appears (``tb_top``).

With ``+atb_capture=F`` the sink writes one line per accepted transfer, as its
cycle, ``D``, the ID and the bytes from byte 0 up. A flush request adds an
``F`` line in the cycle in which ``i_afvalid`` rises and an ``A`` line in the
cycle of ``o_afready``, a reset an ``R`` line, and every APB write of TRC_CTRL,
TRC_SYNC or TRC_ATID a ``W`` line with its offset and data. The first line
gives the run cycle *E*, and the runner writes the capture as
``sim_main.atb`` in the test's work folder.

15.2 Decoder
------------

``dv/trace_decode.py`` is written from the Meilen-VDSP Instruction Trace
datasheet, sections 3 to 6 and 10, and reads the capture, the load image and
the stimulus. It starts at the first SYNC and rebuilds each stream's packet
addresses by walking the image with the atoms and positions of the stream.
A SYNC met while decoding walks both streams to its positions, and it must
then give the next packet of both streams, all four loops and the kernel that
the decode holds. A FLUSH walks both streams to its positions. An OVERFLOW or
an END stops the decode, which starts again at the next SYNC as a new stretch,
and so does an ENTRY that cancels packets from before the SYNC that started the
stretch. A capture that ends inside a packet fails the decode, because the
testbench ends a run only once TRC_STATUS.EMPTY reads 1.

The runner calls the decoder after the commit logs and images compare, for
every program whose stimulus writes no IMEM, and a failed decode fails the
test. The model writes a trace log beside the commit log (option
``--trace-log``), which holds the facts that the commit log does not carry:
the cycle, source and descriptor of every kernel claim, and STATUS.MODE and
STATUS.HANDLER at the start of every cycle in which either changes. The model
sets HANDLER and leaves tight mode for an interrupt at other cycles than the
boundary, in which no packet issues, so the log gives the interrupt's change
at its boundary. HANDLER is logged as committed, so the restore of an ``rti``
shows from the cycle after its commit cycle (Front End document, section 3.3),
while MODE is restored in its issue cycle. The decoded addresses of each stream are compared with the I
events of the model's commit log. The first stretch starts at the first issued packet,
and a stretch after a gap starts at the first packet issued from the cycle
whose ``i_sys_time`` its SYNC holds, so the dropped packets are exactly those
between two stretches. The last stretch ends at the last issued packet. The
decoder also checks the following:

* the ENTRY packets against the T events in order, with their cause and EPC,
* for each flush, that every packet issued up to and including the cycle in
  which ``i_afvalid`` rose is decoded from bytes accepted up to ``o_afready``,
* the trigger bit and the descriptor of every KSTART against the model's
  claim. With no gap since the last KSTART it must be the model's next claim,
  and after a gap the next claim of the same kernel,
* the MODE and HANDLER bits of every SYNC against the model's state at the
  start of the SYNC's cycle, which its time gives. A time held over several
  cycles passes when one of them agrees, and the SYNC of the enable before the
  run cycle is compared with the reset state,
* a TS after each KSTART and interrupt ENTRY of a cycle in which TS_EN is set,
  and none after those of a cycle in which it is clear. TS_EN is taken from the
  TRC_CTRL writes of the capture, with a write applying to the events of its
  own access cycle, in the cycle of the model's claim for a KSTART and in the
  cycle after the T event for an ENTRY. A KSTART and an ENTRY that share one TS
  must lie in the same cycle. The TS of a ``start_l`` must hold the low 32 bits
  of the time of the cycle in which the ``start_l`` issued. That of a trigger start or an
  entry must hold the time of a cycle after the stream's previous packet and
  at least two before the kernel's or the handler's first packet, because a
  hold can delay that packet. A TS whose packet an entry, a halt or an
  ``rti`` stops before it issues is not checked,
* the kernel position of every RETURN against the model's kernel packets
  issued up to and including the cycle of its ``rti``, which the decoded SU
  stream places. A RETURN of a stretch that starts after a gap and has no
  kernel packet of its own is not checked,
* that no KDROP follows a trigger start when the model's commit log has a
  precise trap boundary at the end of *D* + 1 or *D* + 2 of its claim in *D*,
  because the trap's ENTRY ends the kernel,
* the counts that ``;! trace expect`` names, such as ``overflows``, ``KDROP``,
  ``flushes`` or ``trigger_starts``. The decoder also counts the RETURNs
  that ended, kept, resumed or dropped a kernel (``kernels_ended``,
  ``kernels_kept``, ``kernel_resumes``, ``kernels_dropped``), the RETURNs
  checked (``returns_checked``), and those beside a kernel packet and beside
  a kernel atom of the same cycle (``returns_beside_kernel``,
  ``returns_beside_kernel_atom``).

A RETURN walks the kernel stream to its position and applies the table of
the Trace datasheet, section 3.6. A precise trap that cancels the ``rti``
undoes the RETURN together with the cancelled kernel packets, and the decoder
restores the kernel state from before the oldest of them in decode order.

A bus test has no model. For ``bus_trace_reset`` the capture after the last
reset is decoded and not compared, which still fails on a stream that does not
begin with a SYNC or whose packets do not follow the image.

15.3 Programs
-------------

The trace programs are listed in ``dv/tests/lists/trace.txt``, and
``trace_verilator.txt`` runs a subset in Verilator. They are listed in the
following table.

==================================  ==============================================================
Program                             Case
==================================  ==============================================================
``trace_poll_flush``                flush in cycle 5,000 of a one-packet polling loop of 10,200
                                    cycles, whose iterations before it must be in the stream
``trace_flush_mid``                 flushes while running, with the sink held and in overflow
``trace_stall_long``                the sink held for 380 and then 100 cycles while VALUE packets
                                    pile up
``trace_stall_random``              random stalls of up to 48 cycles in three ready cycles of four
``trace_sync_min``                  PERIOD 1, a SYNC due after every byte
``trace_sync_max``                  PERIOD 0xFFFF
``trace_sync_off``                  PERIOD 0, the enable SYNC alone
``trace_sync_nested``               overflows and SYNCs inside nested SU and kernel loops
``trace_sync_suspended``            overflow and SYNC in a handler over a suspended kernel
``trace_enable_toggle``             TRC_CTRL cleared and set again during the run, with a new
                                    TRC_ATID between the two traces
``trace_disable_overflow``          the trace disabled in the overflow state, so END follows an
                                    OVERFLOW, and enabled again
``trace_ts_off``                    TS_EN clear
``trace_ts_steps``                  TS packets with ``i_sys_time`` stepping by 3
``trace_ts_toggle``                 TS_EN cleared and set during the run, in the cycles of a
                                    KSTART and an ENTRY, so that 2 of 5 packets take a TS
``trace_kdrop``                     trigger starts dropped by interrupts before their first packet
``trace_kernel_rti``                a handler's own kernel that runs and ends ahead of its ``rti``,
                                    then a halt that gives the kernel position
``trace_rti_ended_tight``           the handler's kernel ended before an ``rti`` to tight mode
                                    with the ESEQ valid bit clear
``trace_rti_ended_tight_eseq``      the same with the valid bit set, the kernel ended by ``wait``
``trace_rti_ended_loose``           the handler's kernel ended before an ``rti`` to loose mode
                                    with the valid bit clear
``trace_rti_ended_loose_eseq``      the same with the valid bit set, so the ESEQ kernel resumes
``trace_rti_running_tight``         the handler's kernel running at an ``rti`` to tight mode,
                                    which ends it after its packets of that cycle
``trace_rti_running_tight_eseq``    the same with the valid bit set
``trace_rti_running_loose``         the handler's kernel running at an ``rti`` to loose mode with
                                    the valid bit clear, which keeps it running
``trace_rti_running_loose_eseq``    the same with the valid bit set, which ends it and resumes the
                                    ESEQ kernel
``trace_rti_startl_unissued``       ``start_l`` followed at once by an ``rti`` to tight mode,
                                    which ends the kernel before its first packet
``trace_rti_resume``                an ``rti`` that resumes a kernel suspended inside its loop
``trace_rti_beside_atom``           RETURN in the cycle of a kernel loop-end atom, the kernel kept
``trace_rti_beside_kstart``         RETURN in the cycle of a trigger KSTART, the kernel kept
``trace_rti_ends_trigger``          the same with an ``rti`` to tight mode, which ends the claimed
                                    kernel before its first packet
``trace_rti_cancelled``             an ``rti`` to tight mode cancelled by a precise trap beside a
                                    running kernel, in the cycle before the boundary
``trace_rti_cancelled_own``         the same with the trap in the packet of the ``rti``
``trace_rti_cancelled_resume``      the same with an ``rti`` to loose mode and the valid bit set,
                                    whose resumed kernel issues once before the boundary
``trace_rti_drops_suspended``       a kernel suspended by line 2 in loose mode and dropped by the
                                    handler's ``rti`` with the valid bit clear, SYNC packets
                                    between the RETURN and the next KSTART
``trace_rti_nested_suspended``      a nested ``rti`` to tight mode over a suspended kernel, which
                                    stays suspended until the outer ``rti`` resumes it
``trace_rti_nested_loose``          a nested entry over the handler's own running kernel, whose
                                    ESTATUS.MODE is loose, so the nested ``rti`` resumes it and
                                    the handler's ``wait`` holds until it ends
``trace_rti_ends_trigger_before``   ``trace_rti_ends_trigger`` with the claim one cycle before the
                                    ``rti``, so no KDROP follows and the entry is late
``trace_su_only``                   K_EN clear
``trace_k_only``                    SU_EN clear
``trace_stream_toggle``             K_EN cleared, then SU_EN cleared and K_EN set, then both set,
                                    during the run
``trace_irq_kstart``                interrupts in the cycle of a ``start_l`` and of a kernel's first
                                    packet
``trace_trap_kstart``               a precise trap taken in the cycle of a kernel's first packet
``trace_trap_loose``                a misaligned load trapping in loose mode with a kernel running,
                                    to a TVEC written at run time
``trace_trig_arm``                  kernels of trigger entries armed over the APB and by ``csrw``
``trace_loop_pred``                 predicated ``loop`` taken and not taken, nested, and two returns
                                    by ``jr`` that give a long and a short ADDR
``trace_loop_restore``              a handler that runs its own loop on LP0 and restores LP0 by
                                    ``csrw``
``trace_dbg_resume``                debug halt and step in loose mode, then RUN from a new START_PC
``trace_registers``                 ``apbr`` of every trace register after the set-up, after
                                    writes with reserved bits, a refused TRC_ATID write and a
                                    STATUS write, and around a disable and enable
``trace_err_read_reserved``         ``apbr`` of a reserved trace word, a model program error
``trace_err_read_atid``             ``apbr`` of TRC_ATID after a write between two traces, a model
                                    program error
``bus_trace_reset``                 reset with a transfer held and a flush waiting, the flush held
                                    into the first cycle after reset, an APB write in that cycle,
                                    reset values, a new trace that starts with a SYNC
==================================  ==============================================================

A random program named with the suffix ``_stall_random`` or ``_stall_long``
(for example ``rand_couple_3_stall_random``) runs with the ATB sink settings of
the following table, which the runner puts ahead of the program's plusargs.
The list holds eight such runs of ``rand_couple``, ``rand_scalar``,
``rand_vector``, ``rand_dbg`` and ``rand_dbgmem`` programs. Together they took
70 processor seconds as ``make test-<name>``, of which the simulations took 52.

==========  ==================================  =======================================
Suffix      Plusargs                            Sink
==========  ==================================  =======================================
``random``  ``+atb_stall=75 +atb_stretch=48``   a stall in three ready cycles of four,
                                                1 to 48 cycles long
``long``    ``+atb_stall=2 +atb_stretch=800``   a stall in 2 percent of the ready
                                                cycles, 1 to 800 cycles long
==========  ==================================  =======================================

15.4 Rates and limits
---------------------

``make trace-rate`` runs ``trace_sync_min``, in which the encoder offers more
bytes than the port carries for the whole program, and ``dv/trace_rate.py``
finds the longest stretch of consecutive cycles that each carry a full 4-byte
transfer. It fails when that stretch is shorter than the 64 cycles in which the
port drains a full 256-byte FIFO. The figures of the following table were
measured on the encoder that sends the 8-byte RETURN. The encoder unit bench
reaches the worst cycle at every level from 61 down to 52 free bytes in
``make sim TEST=unit_trace_s1`` and in the ``_s2``, ``_s3`` and ``_vl`` runs.

======================================  ==================================  ==========================================
Measure                                 Result                              Make target
======================================  ==================================  ==========================================
Full transfers in consecutive cycles    879 cycles, 4 bytes a cycle, 1.70   ``make trace-rate``
under a flood of SYNC packets           GB/s at 425 MHz
Largest cycle of the datasheet          58 bytes in 13 packets, in the      ``make sim TEST=unit_trace_largest_s1``
                                        order and with the fields of the
                                        datasheet
Bytes written before the first drop     249 (a drop needs fewer free        ``make sim TEST=unit_trace_largest_s1``
with the port held                      bytes than the cycle's 58)
======================================  ==================================  ==========================================

The unit bench ``dv/unit/trace_largest/tb_trace_largest.sv`` drives
``mvd_trace`` through the ports and tap fields of the trace datasheet, section 1.1, with the registered
taps one cycle behind the others. It builds open runs in both streams with
three cycles of E atoms, then gives one cycle with a taken ``rti``, a kernel
loop end, a ``csrw`` of LP0_START, a trigger claim, a dropped trigger start,
an interrupt entry (whose boundary comes a cycle earlier, because ENTRY is
written one cycle after it), a halt, a start and a flush. The reference is the
packet table and the order within a cycle of the datasheet, sections 3 and 5,
and it checks each packet's header, the byte count and the fields that the
bench drove. The bench then holds the port while eight such cycles arrive and
checks that the bytes written before the OVERFLOW lie between 200 and 260, that
OVERFLOW is followed by SYNC, and that STATUS counts one overflow and reads
EMPTY at the end. The decoder leaves the following unchecked:

* the stream after an AXI write to the IMEM during the run, which no program
  makes,
* a change of TS_EN in a bus test, which has no model and fails the decode as
  not supported.

OVERFLOWS, EMPTY and OVERFLOW of TRC_STATUS are not compared with the model.
They are read by the testbench at the end of a run, by ``bus_trace_reset`` and
by the unit bench.

16 Trace Encoder Unit Bench
===========================

16.1 Bench and reference
------------------------

``tb_trace`` drives ``mvd_trace`` alone through its ports: the APB window,
every event tap, ``i_sys_time`` and the ATB port with ``i_atready`` and
``i_afvalid``. It holds the loop and kernel state that the core would hold and
presents the three registered taps (``i_ctl``, ``i_su_loop``, ``i_seq``) one
cycle after the other inputs of the same cycle, as the Trace datasheet,
section 1.1, states. Every cycle's inputs and outputs are written to
``bench.log``. A flush request is raised by the bench and held until
``o_afready``, and it is dropped in the next cycle.

``dv/unit/trace/trace_ref.py`` is the reference, written from the Trace
datasheet and the Interface datasheet, sections 1.5 and 2.9. It reads the log
and forms the packets of every cycle with their order, atom packing, runs,
positions, SYNC contents, TS, the overflow and recovery rules, END, FLUSH and
the flush completion. It follows the stage table: the events of cycle *c* are
checked for fit in *c* + 1 against the FIFO space less the bytes in the pack
and write stages, written in *c* + 3, and loaded into the port register in
*c* + 4. In every cycle it compares ``o_atvalid``, ``o_atbytes``,
``o_atdata``, ``o_atid`` and ``o_afready``, and the read data and error of
every APB access, with its own state. The stream is therefore checked byte by
byte and cycle by cycle.

The handshake rules are checked apart from the reference. While a transfer
waits for ``i_atready``, ``o_atvalid``, ``o_atdata``, ``o_atbytes`` and
``o_atid`` must not change, bits of ``o_atdata`` above the valid bytes must be
0, and ``o_afready`` is never high in two cycles running. From the second cycle
of a reset on, every ATB output must be 0.

16.2 Parts of a run
-------------------

A run holds the parts listed in the following table, in this order, with
fixed seeds 1 to 3 in the simulator and seed 1 in Verilator.

============  ==================================================================
Part          Stimulus
============  ==================================================================
registers     reset values, random writes with strobes, reserved words, a STATUS
              write, an ATID write refused while tracing and taken after the
              trace has drained, a sink ready in the first cycle after reset
worst         the cycle of the Trace datasheet, section 8, with every packet
              group (open runs in both streams, VALUE, KSTART, RETURN, KDROP,
              interrupt ENTRY, HALT, RESUME, TS and FLUSH), after a fill with
              the sink stalled, at ten levels of free bytes that include 58
              and 57 (61 down to 52 in the runs of section 16.4)
random        six traces of random events with the sink ready, ready at random
              and in long stretches, TS switched halfway, flushes at random
streams       one stream on, the other switched on, then one switched off in
              the cycle of an ENTRY after packets without atoms
period        SYNC.PERIOD 1, then 0xFFFF with a dense stream that passes
              65,535 bytes without an overflow
runs          taken atoms only, past the longest RUN in both streams
straight      SU packets without atoms up to the SU position limit
flush         flushes in a stall that overflows, in the overflow state, in
              the disable cycle, and a disable in the overflow state
reset         reset in the middle of a stream, an enable and a flush request
              in the first cycle after it
============  ==================================================================

The reference fails the run when any of these was not reached: every packet
type, both ADDR forms, a RUN of 255, a drop, a recovery, a lone OVERFLOW, an
OVERFLOW with END, a flush in the overflow state and in the disable cycle,
SYNC after PERIOD 1 and 0xFFFF, after the SU position limit, after a precise
trap and after RESUME, STATUS reads with overflows and in the overflow state,
a reset, and the worst cycle at exactly 58 and 57 bytes free. A missing end
line in the log, or a flush that the bench gave up on after 3,000 cycles, also
fails it.

16.3 Figures taken from the RTL
-------------------------------

The Trace datasheet leaves the figure of the following table open. The
reference takes it from the RTL and holds it fixed until the datasheet states
it.

========================  ======================================================
Item                      Figure held
========================  ======================================================
fit rule                  8 bytes of atoms counted in every cycle, also in a
                          cycle without a packet
========================  ======================================================

Every other figure the reference uses is the datasheet's, and every bit of
every transfer is compared. Every other disable of the bench keeps the stream
enables and the others write 0, so the END positions are checked under both
kinds of write.

16.4 Results
------------

``make test-unit_trace_s1`` to ``_s3`` take about 5 s each and
``make test-unit_trace_vl`` about 10 s with its build, for about 47,000 cycles
a run. The reference and the largest-cycle bench expect the 8-byte RETURN,
so ``unit_trace_s1`` and ``unit_trace_largest_s1`` fail on the encoder of this
revision, which sends 7 bytes, and both passed on the encoder that sends 8.
The other runs were not made with the 8-byte RETURN.

Earlier revisions of the encoder failed the bench on the cases listed below.
The datasheet was changed instead for the completion of a flush after a drop
and for the drop counts of packets issued before the trace started.

* STATUS.EMPTY in the cycle after a disable.
* Positions after a RETURN, ENTRY or RESUME of the same cycle.
* A missing FLUSH in the disable cycle.
* The periodic SYNC at PERIOD 0xFFFF.
* A lone OVERFLOW for a flush in the disable cycle.
* The positions of an ENTRY in the cycle of a write that switches a stream
  off, and the END positions of a disable written as 0.

The Verilator run alone covers 546 of 547 lines (99.8%) and 206 of 208
branches (99.0%) of ``rtl/trace``, read with ``dv/coverage/report.py`` from
its own coverage file. The line left is ``mvd_trace_form.sv`` line 631 and
the branches lines 635 and 642 of the same file. The merged figures of
``make coverage`` were not measured for this revision.
