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
``<c> axiw <address> <words>``  AXI subordinate write burst of the 64-bit words to the
                                template region, started after cycle c (hexadecimal)
``<c> axir <address> <beats>``  AXI subordinate read burst of the template region, started
                                after cycle c (hexadecimal address, decimal beats)
==============================  ==========================================================

Without a ``time`` event ``i_sys_time`` is 0 in cycle *E* and counts up by 1.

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
Y      address (8), data (16)                       AXI read beat of an ``axir`` event, logged
                                                    at the event's cycle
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

2.7 Expected program errors
---------------------------

A program that breaks a rule on purpose names the error in a comment line of
its source, as ``; expect error: in-flight read of template 5``. Such a test
passes only when the model exits with a program error and reports exactly one
message, which contains the given text. The simulation is not run, because the
specification gives the RTL no defined result for such a program.
