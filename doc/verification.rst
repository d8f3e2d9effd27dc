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
                                offset and value without a prefix)
``<c> apbr <offset>``           APB read whose access phase is cycle c, logged as a B
                                event (hexadecimal offset)
==============================  ==========================================================

Without a ``time`` event ``i_sys_time`` is 0 in cycle *E* and counts up by 1.
An ``apb`` or ``apbr`` event needs c of 3 or more, and two of them must lie at
least 2 cycles apart. The model follows writes to CTRL, START_PC,
PARITY_INJECT, PARITY_INJ_HI, the debug group, the DMA window and CNT_CTRL, and
any other offset is a program error. It answers reads of ID, CTRL, STATUS,
TRAP_CAUSE, TRAP_PC, START_PC, TRAP_TVAL, PARITY_INJECT, PARITY_INJ_HI and the
debug group.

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
                                                    compared by final state (section 7.4)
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
``;! compare final``            compare by final state (section 7.4)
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

A ``csrr`` of a counter returns the value held in its issue cycle and is
compared through its R event. A ``csrw`` of CNT_CTRL takes effect at the end of
its commit cycle and wins over an APB write of the same cycle. A stimulus
``apb`` write of CNT_CTRL takes effect at the end of its access cycle.

CNT_DMA_BEATS counts the background DMA, whose timing is not architected, so
no model value exists for it while the background runs. Once every channel is
idle after the halt, the testbench reads it and requires it to equal the beats
that it saw on the manager port since reset, counted with the same rules for
RUN, CLEAR and the delay of one cycle. This compares the counter with the port
in every program test, but not with the model. In a program that runs without
the background DMA the total is fixed by the program's transfers, so the
testbench also logs it as a K event and the model gives ACNT / 32 x BCNT x
CCNT beats for each AXI side of every transfer that ended with DONE (none for
an invalid descriptor). The model reports a program error when such a total is
not fixed: a transfer that ends with an AXI or parity error, a channel started
in the APB set-up, or a CNT_CTRL write while a program channel may run. A
``csrr`` of CNT_DMA_BEATS is a program error while any channel may move beats,
which includes every program with the background DMA.

The following are not compared. A test compared by final state (section 7.4)
compares no K event, because its packet count depends on the DMA timing. The
carry of CNT_CYCLE into its upper word and the wrap of the 32-bit counters need
2^32 cycles, and they are checked by the counter unit test only. A late trigger event between H and the reads would be
counted by the RTL but not by the model, so a program must not leave an entry
armed at the halt whose time is reached before the reads.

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
beats. Responses of one ID always keep their order.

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

7 DMA Results
=============

7.1 What is compared
--------------------

DMA timing is not architected. The cycle of each beat, of the DONE flag and of
the done and error events depends on the bank cycles that the core leaves idle
and on the AXI latency. The architected results are the register values read
back, the final contents of every destination, the final status of every
channel, and the packet timing of the core, which DMA traffic never changes.
A test therefore compares the commit log, the memory image and the G lines of
the channel status, and never the cycle of a poll. Unless the test is
compared by final state (section 7.4), a program that reads STATUS, CTRL or
SUMMARY of a channel that may still run, writes a register of such a channel,
or writes STOP is reported as a program error by the model.

7.2 Model
---------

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

7.4 Final-state comparison
--------------------------

A program that polls a channel or takes line 29 or 30 issues a number of
packets that depends on the cycle in which its transfers end, so its commit
log cannot match the model's. Such a program carries ``;! compare final``. The
runner then passes ``--final 1`` to the model and ``+final=1`` to the
testbench, and it compares only results that do not depend on that cycle:

* the memory image, which holds the program's own result words (the STATUS
  values that it read once a channel had ended, copies of destinations made
  after DONE read 1, counts kept by its handlers) beside the destinations;
* the H, S and G events;
* every T event, reduced to its cause, so an interrupt entry counts by its line;
* the O events, which give every change of ``o_irq`` from cycle *E* on.

These events are compared as sorted lists without their cycle. A missing,
doubled or misplaced interrupt entry, a wrong final STATUS and a wrong number of
rises of ``o_irq`` therefore fail the test, and so does a copy that the program
made after reading DONE if DONE read 1 before the data were in place. The test
also fails when the model's log holds no H or G event or the check list is
empty. The rest of the commit log is not compared. Because entries are counted,
a program must make their number independent of timing, for example by a handler
that waits for every channel it started and then clears the pending bit, and the
same holds for the rises of ``o_irq``.

In this mode the model ends each transfer in the first cycle in which the
Meilen-VDSP DMA Engine datasheet, section 6.3, allows it to end: an invalid
descriptor in the cycle after its START, and a valid transfer of *N* bytes in
cycle *S* + 1 + *N* / 64, rounded up. A transfer started by the APB set-up ends
in cycle 0. In its end cycle the model moves the data, sets STATUS, and pulses
the done or error event when CFG enables it. Until the program reads the
channel's STATUS or SUMMARY with DONE or ERROR set, the channel keeps its bytes
and registers under the rules of section 7.2, and the bytes are released for the
packets that issue after that read. A STOP that takes effect in a cycle after
the START and before the channel could end is modelled, and it ends the channel
with cause 5 and unknown destination bytes. A STOP after the program has read
DONE or ERROR has no effect. Any other STOP is a program error, because its
outcome depends on timing, and so is a STOP of a channel that meets an AXI or
parity error. SUMMARY bits of the background channels read 0 in the model, so a
program masks them before it stores a SUMMARY value.

7.5 Limits of the comparison
----------------------------

Outside the final-state comparison a program cannot poll DONE, because the model
does not know when a channel ends. A test compared by final state checks the
data rule, the events and ``o_irq`` by their results, and never by the cycle in
which DONE, an event or ``o_irq`` rises. The background channels share the
manager port with the program's channels, so plusargs that slow the manager port
slow both.

8 FFT Benchmark
===============

8.1 Program
-----------

The program ``fft4096`` computes a 4096-point radix-4 FFT with block floating
point from VMEM to VMEM. The generator ``dv/gen/fft4096.py`` builds the
operations of the six stages, schedules them packet by packet within the
latencies and slot rules of the Programming Model, and writes one straight-line
program with its data. The program is committed beside its generator, and
``make sim TEST=fft4096`` runs it like any program test, beside the background
DMA. Samples are complex 16-bit words with the real part in bits [15:0]. The
input is 4096 QPSK samples from seed 1 whose parts are +5820 or -5820, which is
-12 dBFS when full scale is a complex tone of amplitude 32767.

The program uses the memory regions of the following table.

================  =====================  ==========================================
Region            Address                Contents
================  =====================  ==========================================
Input             VMEM 0x00000, 16 KiB   samples in natural order
Output            VMEM 0x04000, 16 KiB   transform in natural order, scaled
Stage buffer      VMEM 0x20000, 16 KiB   results of stages 0, 2 and 4
Twiddles          VMEM 0x08000, 0x24000  one copy of the vector table in each half
Scalar twiddles   DMEM 0x0008            words for ``vcmul`` in stages 3 and 5
Block exponent    DMEM 0x0000            BEXP at the end, read with ``csrr``
================  =====================  ==========================================

The transform is the output times 2 to the power BEXP. Stages 1 and 3 write
the output region before stage 5 overwrites it.

8.2 Stages
----------

Each stage combines one radix-4 digit of the sample index, in groups of four
vectors that stay in registers across both radix-2 layers. The first layer
pairs x0 with x2 and x1 with x3 through ``vcbfly`` with the twiddle W^2j and
the scale SC0. The second pairs the results through ``vcbfly`` with W^j and,
for the odd outputs, -jW^j, with the scale SC1. A butterfly writes an even
register pair, so two ``vmov`` in one packet exchange the middle results
between the layers. Stage 0 needs no twiddles and uses ``vbfly``. After the
last butterfly of a stage, one packet holds ``vbfp.red0`` and ``vbfp.red1``, so
both layers of the next stage take the scale of the whole stage output and BEXP
adds it twice. The program starts with SC0 at 0, SC1 at 1 and BEXP at 1, so
that the second layer of stage 0 halves its results and no input part below
2^14 saturates in stage 0.

A vector holds 16 samples whose two lowest digits select the lane, so two
digits must leave the lanes before the stages that combine them. Stage 0
writes its results through the MMRF in the 4x4 order (``mrow.wr``, then
``vst.m`` of columns), which moves the lowest digit out of the lanes. Stage 4
reads its inputs the same way (``vld.m``, then ``mcol.rd``) for the second
digit. Stages 1 and 5 exchange the two lane digits with ``vshuf`` between their
layers, which also takes the place of the register exchange and leaves the
output in natural order. A twiddle is loaded from the table as data, or formed
by ``vcmul`` from a per-lane base vector and a scalar loaded from the DMEM,
which moves work from the load slots to the V slots in the stages with free V
slots. The stages are listed in the following table.

=====  =========  ====================  ======================================
Stage  Digit      MMRF or lanes         Twiddles
=====  =========  ====================  ======================================
0      d5         4x4 turn on store     none
1      d4         lane swap             two vectors for the whole stage
2      d3                               four pairs, each kept for 16 groups
3      d2                               sixteen pairs, each formed by ``vcmul``
                                        and kept for 4 groups
4      d1         4x4 turn on load      sixteen pairs, each kept for 4 groups
5      d0         lane swap             one pair per group, every other pair
                                        formed by ``vcmul``
=====  =========  ====================  ======================================

Each packet holds at most one access to each VMEM half. Every stage reads one
half and writes the other, and the twiddle table has a copy in each half, so
that a twiddle load can take the free one. The address registers are moved by
``csrw`` in packets whose CTL slot is free.

8.3 Check
---------

``dv/tests/cases/fft4096.py`` takes the input from the load image and the
output and BEXP from the simulator's memory image. It computes the SQNR
against NumPy's double-precision FFT of the input, with the output scaled by
2^BEXP, and requires at least 60 dB. It counts the cycles from the first packet
issue to the last vector store commit (the M event) in the simulator's commit
log and requires at most 2,500. It then runs the same program on the model with
the inputs of seeds 2 to 30 and requires at least 60 dB and the same cycle
count for each. A missing log, image or model binary fails the check.

8.4 Results
-----------

The figures of the following table were measured with
``make sim TEST=fft4096``, and ``make sim TEST=fft4096_vl`` gives the same in
Verilator. The cycle count does not depend on the data.

====================================================  ==========================
Measure                                               Result
====================================================  ==========================
Cycles, first packet to last vector store commit      1,783 (target 2,500)
SQNR, seed 1 on the simulator                         67.13 dB (target 60 dB)
SQNR, seeds 1 to 30 (2 to 30 on the model)            63.28 dB minimum,
                                                      65.17 dB mean
BEXP, seed 1                                          7
Packets of the program                                1,779 of 2,048
====================================================  ==========================

The scale rule of ``vbfp`` is coarse, so the SQNR depends on where the peak of
each stage falls between powers of two and varies by 4 dB over the seeds. With
parts of +8231 or -8231 (-12 dBFS if full scale is taken per part) the same
program gives 60.54 dB on the model for seed 1 without saturating. The program
fills most of the IMEM because it is unrolled, and it runs in tight mode, not
as a kernel.

9 Coverage
==========

9.1 Collection
--------------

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

9.2 Merge and report
--------------------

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
* a cover point bin with no hit, or fewer bins than the 429 of the Test Plan,
* a Verilator test without a coverage file, unless it is listed in
  ``dv/tests/known_failures.txt``,
* a coverage file that is missing, empty or holds a line that does not parse,
* a missing exclusions file or an exclusion without a reason.

9.3 Exclusions
--------------

Every exclusion is a line of ``dv/coverage/exclusions.txt``, as a file
pattern, an optional line range and the reason. A range excludes every point
that lies wholly inside it. The exclusions are listed in the following table.

=========================================  =================================================
Exclusion                                  Reason
=========================================  =================================================
``rtl/macros/*``                           simulation models of the SRAM and register file
                                           macros
``rtl/couple/mvd_issue_order_check.sv``    checker of the simulation file list, not shipped
``rtl/dma/mvd_dma_chan.sv:199``            default of the channel state case, whose four
                                           states are all listed
``rtl/fe/mvd_csr.sv:435``                  default of the run state case, whose fourth code
                                           is never assigned
``rtl/sys/mvd_axi_sub.sv:773``             default of the flush state case, whose four
                                           states are all listed
=========================================  =================================================

9.4 Cover points
----------------

``dv/tb/tb_cover.sv`` is bound into ``mvd_top`` in the Verilator build only and
samples the nets of the design. Verilator returns 0 from ``get_coverage()``,
so the report reads the count of every bin from the coverage files. The cover
points and their state are listed in the Test Plan, section 3.

9.5 Results
-----------

The figures of the following table were measured with ``make coverage`` over
the 80 programs and the 22 unit bench tests that run in Verilator. The
targets are 90% of lines and 90% of branches over the core.

========  ========================  ========================
Unit      Lines                     Branches
========  ========================  ========================
common    48 of 48, 100%            30 of 30, 100%
couple    306 of 306, 100%          108 of 108, 100%
dma       625 of 625, 100%          204 of 204, 100%
fe        512 of 580, 88.3%         206 of 208, 99.0%
lane      665 of 665, 100%          184 of 184, 100%
mmrf      110 of 110, 100%          36 of 36, 100%
shuf      110 of 110, 100%          46 of 46, 100%
su        616 of 616, 100%          68 of 68, 100%
sys       606 of 606, 100%          189 of 192, 98.4%
tiu       188 of 208, 90.4%         54 of 54, 100%
top       5 of 5, 100%              4 of 4, 100%
vmem      322 of 323, 99.7%         100 of 100, 100%
core      4,113 of 4,202, 97.9%     1,229 of 1,234, 99.6%
========  ========================  ========================

All 429 cover point bins are hit. Most of the points left unhit are points
that Verilator 5.052 never counts, which a small probe of the tool confirmed.
A case item or an ``if`` whose body is a ``return`` of a function reads 0
however often it runs, which accounts for 67 lines of the legality functions
of ``mvd_decode`` and the ``return`` branches of ``mvd_loop_ctl`` (2) and
``mvd_axi_sub`` (2). The word map of ``mvd_tiu`` (20 lines) is a constant
function evaluated at elaboration. The MODE item of the VAGU register write
(``mvd_vagu.sv`` line 189) reads 0, although VA_MODE writes take effect in
``vmem_vagu`` and ``cov_vector_forms``, whose results match the model. These
points are reported as unhit and not excluded. The remaining holes are a
``csrr`` of CYCLE_HI, which the model cannot check, and an APB write of CTRL
with byte strobe 0 clear.
