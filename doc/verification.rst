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
Addresses are 8-byte aligned and follow the AXI subordinate map. Words at
0x8000_0000 to 0x8FFF_FFFF belong to the testbench memory on the AXI manager
port (section 3) and are written into it directly.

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
``<c> apb <offset> <value>``    APB write whose access phase is cycle c (hexadecimal
                                offset and value without a prefix)
==============================  ==========================================================

Without a ``time`` event ``i_sys_time`` is 0 in cycle *E* and counts up by 1.
An ``apb`` event needs c of 3 or more, and two of them must lie at least 2
cycles apart. The model follows such writes to PARITY_INJECT, PARITY_INJ_HI
and the DMA window, and any other offset is a program error.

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

2.7 Parity in the model
-----------------------

The model keeps the parity of every VMEM byte and the delayed-store buffer of
each half as the Vector Memory document, sections 4 and 5, describes them. A
committed store can drain from the cycle after its commit, in the first cycle
whose port slot is idle or is taken by a store. A store that takes over every
byte of an older entry leaves that entry empty, and an empty entry is dropped.
The model takes a vector load's parity trap when a byte of its access size
comes from the RAM with bad parity. A checked byte with bad parity is a program
error, because its read-back would be answered with SLVERR.

3 Testbench Memory on the AXI Manager Port
==========================================

3.1 Map and responses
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

3.2 Checks
----------

The checker in ``tb_axi_memory`` counts an error when:

* AWVALID, WVALID or ARVALID falls, or its payload changes, before the
  handshake;
* a burst is not INCR, has a beat size other than 32 bytes, has more than 16
  beats or crosses a 4 KiB boundary;
* WLAST is wrong for the beat count of its burst;
* more than 16 bursts, reads and writes together, are in flight, counted from
  the address handshake to the last read beat or the write response;
* RREADY is low in a cycle in which a read burst is outstanding.

At the end of a run the memory prints its burst and beat counts, the peak
number of bursts in flight and the longest run of cycles with a read beat and a
write beat in each cycle.
