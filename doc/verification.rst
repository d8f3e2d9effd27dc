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
and after ``o_halted`` reads the checked regions back through the AXI
subordinate. A test passes when both logs and both images are identical and
neither side reported an error.

2 Files
=======

2.1 Load image
--------------

The load image (``.load``) has one line per 64-bit word, as an AXI subordinate
byte address and the word, both in hexadecimal (``00010008 0123456789abcdef``).
Addresses are 8-byte aligned and follow the AXI subordinate map.

2.2 Check list
--------------

The check list (``.check``) has one line per region, as a start address and a
length in bytes, both in hexadecimal and 8-byte aligned. The assembler fills
every checked byte that the program does not initialise with zero in the load
image, so every checked byte is defined.

2.3 APB set-up
--------------

The APB set-up file (``.apb``) has one write per line, as a register offset and
a value in hexadecimal. The testbench performs the writes in order before it
writes CTRL.RUN, and the model applies them at the start. It is used to clear
CTRL.TRAP_HALT and to set START_PC.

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
==============================  ==========================================================

Without a ``time`` event ``i_sys_time`` is 0 in cycle *E* and counts up by 1.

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
T      cause (2), PC (3), TVAL (8)                  trap taken, or interrupt entry
H      (none)                                       ``o_halted`` rises
S      STATUS (2), TRAP_CAUSE (2), TRAP_PC (3),     APB registers read after the halt, logged
       TRAP_TVAL (8), START_PC (3)                  at the cycle of H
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
