==================================
Meilen-VDSP Instruction Trace
==================================

1 Design
========

The trace encoder (``mvd_trace``) compresses the program flow of the two
instruction streams, the SU and the kernel sequencer, into a byte stream on a
32-bit AMBA ATB port. A decoder that holds the program image rebuilds from the
bytes the IMEM address of every SU packet and every kernel packet that issued,
in issue order. Only what the image cannot tell is sent: the outcome of each
control operation and loop end as an atom bit, the values that a program
writes into the loop registers, register branch targets, kernel descriptors,
and the stop and resume points of traps, interrupts and debug halts.

The encoder reads registered copies of the issue and control events, one cycle
after they occur, and has no path back into issue. It never holds either
stream, so the issue cycle of every packet is the same with the trace on or
off. A cycle whose packets do not fit in the byte FIFO is dropped whole and
marked in the stream (section 7.2).

The encoder is built from the modules listed in the following table.

=====================  ============================================================
Module                 Contents
=====================  ============================================================
``mvd_trace``          event capture registers, control registers, flush and
                       disable sequencing, assembly of the units below
``mvd_trace_form``     packet fields and lengths of each cycle, atom packing,
                       position counts, sync and overflow decisions
``mvd_trace_pack``     compaction of a cycle's packets into one byte vector
``mvd_trace_fifo``     256-byte FIFO in flip-flops with a rotated 64-byte write
                       port and a 4-byte read port
``mvd_trace_atb``      ATB output register and handshake
``mvd_trace_pkg``      packet codes, lengths and field layouts
=====================  ============================================================

A cycle's events pass through the stages listed in the following table, where
*c* is the cycle in which the events occur in the core.

=========  ==========  ===============================================
Cycle      Stage       Work
=========  ==========  ===============================================
*c*        tap         the event is registered in its own unit or at
                       the encoder's inputs
*c* + 1    form        packet fields, atom packing, lengths, offsets,
                       drop
*c* + 2    pack        packets shifted to their offsets and merged
*c* + 3    write       byte vector rotated to the write pointer and
                       written with byte enables
*c* + 4    port        ATB register loaded from the FIFO
=========  ==========  ===============================================

A byte can leave the port at the earliest in *c* + 5. The decoder sees no
cycle numbers, so these latencies are not part of the stream format, except
for the time stamps of section 3.10.

1.1 Ports
---------

The ports of ``mvd_trace`` are listed in the following table. Every event
input carries the value of the core in its cycle *c*. The tap types are those
of ``mvd_trace_pkg``. The inputs marked registered are registered in their own
units and therefore carry the event of *c* in *c* + 1, while the encoder
registers the others at its inputs.

=====================  =====  ==================  ==============================================
Port                   Dir    Type                Description
=====================  =====  ==================  ==============================================
``i_apb_req``          in     ``apb_win_req_t``   APB access in the window 0xA00 to 0xA1F
``o_apb_rsp``          out    ``apb_win_rsp_t``   read data and error of that access
``i_su_issue``         in     1 bit               an SU packet issues
``i_k_issue``          in     1 bit               a kernel packet issues
``i_ctl``              in     ``trc_ctl_t``       CTL operation of the issued SU packet,
                                                  registered
``i_su_loop``          in     ``trc_loop_t``      LP1 and LP0 end evaluation of the issued SU
                                                  packet and the loop state, registered
``i_seq``              in     ``trc_seq_t``       sequencer claim, drop, kernel state, SLP1
                                                  and SLP0 end evaluation, registered
``i_csr_wr``           in     ``trace_csr_t``     ``csrw`` in its commit cycle
``i_trap``             in     ``trace_trap_t``    trap or interrupt boundary taken
``i_entry_valid``      in     1 bit               handler entered at that boundary
``i_entry_pc``         in     11 bits             handler's first PC
``i_kill``             in     1 bit               precise-trap kill, one cycle after the boundary
``i_halt_pc_valid``    in     1 bit               first halted cycle
``i_halt_pc``          in     11 bits             halt PC
``i_start``            in     1 bit               RUN or STEP starts fetch
``i_start_pc``         in     11 bits             START_PC
``i_next_pc``          in     11 bits             the SU's next unissued packet
``i_mode``             in     1 bit               1 in loose mode
``i_handler``          in     1 bit               STATUS.HANDLER
``i_estatus_mode``     in     1 bit               ESTATUS.MODE read by ``rti``
``i_eseq``             in     30 bits             ESEQ read by ``rti``
``i_sys_time``         in     64 bits             system time
``o_atdata`` to        --     --                  ATB port, Meilen-VDSP Interface, section 1.5
``o_afready``
=====================  =====  ==================  ==============================================

The inputs ``i_trap``, ``i_entry_valid`` and ``i_entry_pc`` belong to the
boundary cycle, and the ENTRY joins the packets of the next cycle, the one of
``i_kill``.

The fields of the tap types are listed in the following table. Every field
of ``trc_ctl_t`` and every evaluation bit of ``trc_loop_t`` belongs to the
packet that issued in *c*. The loop and kernel state fields hold the value at
the start of *c*, before that packet and before a ``csrw`` that commits in
*c*.

================  ==================  =========================================================
Type              Field               Meaning
================  ==================  =========================================================
``trc_ctl_t``     ``atom_valid``      the SU packet issued with ``br``, ``jal``, ``jr``,
                                      ``rti`` or ``loop`` in its CTL slot
                  ``atom``            that operation's predicate was true
                  ``jr_taken``        a ``jr`` was taken
                  ``rti_taken``       an ``rti`` was taken
                  ``target``          target of a taken ``jr`` or ``rti`` (EPC), 11 bits
``trc_loop_t``    ``inner_hit``       the issued packet is the END of active LP1 (SLP1) and has
                                      no taken branch
                  ``inner_back``      LP1 (SLP1) branches back
                  ``outer_hit``       the same for LP0 (SLP0), evaluated when LP1 does not
                                      branch back
                  ``outer_back``      LP0 (SLP0) branches back
                  ``inner``,          ``trc_loop_state_t`` of LP1 and LP0: ``active``,
                  ``outer``           ``start`` and ``stop`` (END), 11 bits each
``trc_seq_t``     ``kernel.claim``    the sequencer took a kernel
                  ``kernel.trigger``  that claim came from a trigger entry
                  ``kernel``          ``claim_kernel`` (the claimed descriptor), ``drop`` (a
                                      claimed trigger start was dropped), ``running``,
                                      ``suspended``, ``kernel`` (descriptor) and ``next_pc``
                                      (next unissued kernel packet)
                  ``loops``           ``trc_loop_t`` of SLP1 and SLP0
================  ==================  =========================================================

2 Events
========

2.1 SU Stream
-------------

The SU events are those of an SU packet in its issue cycle and those of trap
control. The events and the packet that carries each are listed in the
following table.

======================================  ==========================================
Event                                   Packet
======================================  ==========================================
``br``, ``jal`` issued, any predicate   atom, E when the branch is taken
``jr`` issued, any predicate            atom, then ADDR when taken
``rti`` issued, any predicate           atom, then RETURN when taken
``loop`` issued, any predicate          atom, E when the loop is set up
END of an active LP1 or LP0 reached     atom, E when the loop branches back
``csrw`` to LP0 or LP1 START, END,      VALUE in the commit cycle of the write
COUNT committed
trap or interrupt entry                 ENTRY
``halt``, debug halt, step end,         HALT in the first halted cycle
breakpoint, watchpoint, trap with
CTRL.TRAP_HALT
RUN or STEP starting fetch              RESUME
======================================  ==========================================

An atom is sent for every ``br``, ``jal``, ``jr``, ``rti`` and ``loop`` that
issues, unconditional ones included, so that a run of packets without atoms is
always straight-line code. A loop end is evaluated, as in fetch, only for a
packet that issues without a taken branch. LP1 is evaluated first, and LP0 only
when LP1 does not branch back, so a packet that ends both loops gives one atom
(LP1 E) or two (LP1 N, then LP0). The loop end is evaluated with the loop
registers as the packet sees them, which includes a ``csrw`` that commits in
its issue cycle and excludes a ``loop`` set-up in the packet itself.

2.2 Kernel Stream
-----------------

A kernel packet can only hold an unpredicated ``loop`` with an immediate count
or a ``bpop`` in its CTL slot, so the image tells every kernel packet except the
loop ends and the start. The kernel events are listed in the following table.

======================================  ==========================================
Event                                   Packet
======================================  ==========================================
END of an active SLP1 or SLP0 reached   atom, E when the loop branches back
kernel claimed by ``start_l`` or by a   KSTART with the full descriptor
trigger entry
trigger start cancelled while its       KDROP
first packet is blocked
``rti`` taken                           RETURN of the SU stream, with the
                                        kernel position
kernel ended or suspended at an entry   ENTRY
======================================  ==========================================

No CSR reaches SLP0 or SLP1, so the kernel stream has no VALUE packet. SLP0
and SLP1 keep their state from one kernel to the next: a kernel start, a kernel
end and a trap leave them as they are (a trap undoes only the changes of the
packets it cancels). A loop whose END lies outside a kernel therefore stays
active into the next kernel. A kernel
ends when its last packet issues and no loop branches back, which the decoder
sees in the image.

2.3 Cases the Image Cannot Tell
-------------------------------

The cases in which the program image does not fix the next packet, and the
packet that covers each, are listed in the following table.

=============================================  =================================
Case                                           Covered by
=============================================  =================================
predicated ``br``, ``jal``, ``jr``, ``rti``    atom
predicated ``loop`` (set up or not)            atom
loop count from a register, or written by      loop-end atoms of every loop
``csrw``
loop START or END written by ``csrw``          VALUE
``jr`` target from a register                  ADDR
``rti`` target (EPC) and resume state          RETURN
(ESTATUS.MODE, ESEQ), all writable CSRs
kernel packets issued up to an ``rti``, and    RETURN, kernel position
whether a running kernel ended before it
kernel started by a trigger armed from         KSTART
registers or over the APB
trap or interrupt vector (TVEC, IVEC)          ENTRY, handler's first PC
packets cancelled by a precise trap            ENTRY, cancel counts
interrupt suspension point of each stream      ENTRY, EPC and ESEQ
debug halt, step, break and watchpoints        HALT with both stop points
new START_PC or resumed sequencer              RESUME
=============================================  =================================

An AXI write to the IMEM while the core runs changes the image, and the trace
does not report it.

3 Packets
=========

3.1 Headers
-----------

Every packet starts with a header byte, which gives its type and length. Bytes
of the stream are in FIFO order, and the ATB port carries the oldest byte in
bits [7:0] of ``o_atdata``. The header values are listed in the following
table.

============  ============  ======  ==============================================
Header        Packet        Bytes   Contents
============  ============  ======  ==============================================
``1saaaaaa``  ATOM          1       1 to 5 atoms of stream *s* (0 SU, 1 kernel)
``010aaaaa``  ADDR short    1       SU target bits [4:0], bits [10:5] unchanged
``011aaaaa``  ADDR long     2       SU target bits [4:0], next byte bits [10:5]
0x01          RUN SU        2       run of E atoms of the SU
0x02          RUN K         2       run of E atoms of the kernel stream
0x03          VALUE         5       ``csrw`` to a loop register
0x04          KSTART        4       kernel start with descriptor
0x05          KDROP         1       trigger start cancelled
0x06          RETURN        8       ``rti`` target, resume state, kernel position
0x07          ENTRY         12      trap or interrupt entry
0x08          HALT          7       both stop points of a halt
0x09          RESUME        4       start PC and sequencer state of RUN or STEP
0x0A          SYNC          29      full state of both streams
0x0B          TS            5       system time
0x0C          OVERFLOW      1       cycles were dropped before this packet
0x0D          END           4       last packet before the trace stops
0x0E          FLUSH         4       positions at a flush
============  ============  ======  ==============================================

Header 0x00 and the codes 0x0F to 0x3F are never sent. A multi-byte packet
holds a payload after its header, with payload bit 0 in bit 0 of the second
byte. Fields are packed from bit 0 upward in the order of their tables, and
unused bits are zero.

3.2 ATOM and RUN
----------------

An atom is one bit, 1 (E) for a taken branch, a loop set up or a loop that
branches back, and 0 (N) otherwise. In an ATOM header, bits [5:0] hold a stop
bit above the atoms: with *n* atoms (1 to 5), bit *n* is 1, the bits above it
are 0, and bits [*n*-1:0] hold the atoms, the oldest in bit 0. A RUN packet
stands for a run of E atoms, and its payload byte holds the length of the run,
1 to 255.

Each stream has its own open ATOM packet and its own run counter, which never
hold atoms at once. Atoms are added in issue order, at most three of the SU (the
CTL operation, LP1, LP0) and two of the kernel stream in one cycle. The rules
are these:

* While the open ATOM packet is empty and every new atom of the cycle is E,
  the atoms are added to the run. When the run would pass 255, the run is
  written out as RUN and the cycle's atoms start a new run.
* A cycle with an N atom and a run open writes out the RUN first. Its atoms
  then go into the open ATOM packet.
* Atoms added to an open ATOM packet that then holds 5 atoms or more write out
  an ATOM of the oldest 5, and the remainder stays open.
* Both streams' open packets are written out (closed) before any other packet,
  so every byte that follows a packet holds only atoms of later events.

A closed open packet is written as ATOM when it holds atoms and as RUN when
the run counter holds a run. Because every non-atom packet closes the atoms,
they are also written out before every sync, halt, disable and flush, and a
polling loop writes a RUN at least every 255 iterations.

3.3 ADDR
--------

ADDR follows the E atom of a ``jr`` and gives its target. The short form is
used when target bits [10:5] equal those of the address last sent in an ADDR
packet, and the long form otherwise. The reference address is 0 after a SYNC,
so the first ADDR after a SYNC is long unless its target is below 32.

3.4 VALUE
---------

VALUE reports a ``csrw`` to a loop register in its commit cycle. The payload is
listed in the following table.

=======  =====  =========================================================
Bits     Field  Meaning
=======  =====  =========================================================
[2:0]    reg    0 LP0_START, 1 LP0_END, 2 LP0_COUNT, 3 LP1_START,
                4 LP1_END, 5 LP1_COUNT
[14:3]   pos    SU packets issued after the SU reference point and before
                the write took effect (section 4)
[31:15]  data   write data [16:0]: [10:0] for START and END, [15:0] count
                and [16] active for COUNT
=======  =====  =========================================================

The write takes effect from the SU packet *pos* + 1 after the reference point.

3.5 KSTART and KDROP
--------------------

KSTART is sent when the sequencer takes a kernel, by ``start_l`` or by a
trigger entry, before its first packet issues. The payload is listed in the
following table.

=======  =======  ================================================
Bits     Field    Meaning
=======  =======  ================================================
[0]      trigger  1 for a trigger entry, 0 for ``start_l``
[7:1]    count    kernel packet count, 0 for 128
[18:8]   start    kernel start packet
=======  =======  ================================================

KDROP ends a claimed trigger start that the coupling control cancels because
trap control blocks issue in the cycle in which its first packet is due, unless
a precise trap is taken at the end of that cycle. No packet of that kernel
issued. Only a claim gives KSTART, so a due entry that is refused in its
decision cycle gives neither packet. A start that a precise trap or an ``rti``
cancels gives no KDROP, because the trap's ENTRY (section 3.7) or the ``rti``'s
RETURN (section 3.6) ends the kernel. A confirmed start gives no KDROP either,
also when its first packet never issues, because the kernel runs until an ENTRY
or a RETURN ends or suspends it. The packets of each case are listed in the
Meilen-VDSP Coupling Control datasheet, section 7.

3.6 RETURN
----------

RETURN follows the E atom of an ``rti``. The payload is listed in the
following table.

=======  ======  ========================================================
Bits     Field   Meaning
=======  ======  ========================================================
[10:0]   target  SU target, the EPC that the ``rti`` read
[11]     mode    ESTATUS.MODE that the ``rti`` restored, 1 for loose
[41:12]  eseq    ESEQ that the ``rti`` read: [10:0] resume packet, [11]
                 valid, [29:12] descriptor (start [29:19], count [18:12])
[49:42]  k_pos   kernel packets issued after the kernel reference point,
                 up to and including the cycle of the ``rti``
=======  ======  ========================================================

RETURN places every kernel packet that issued before the ``rti`` and beside
it. The decoder walks the kernel stream to *k_pos*, and the kernel reference
point then moves to the RETURN, so that a kernel packet issued after the
``rti`` is counted from 0. The decoder picks the column of the following table
from the kernel that it holds. A kernel that it holds as running before the
walk takes the column of a running kernel when the walk has not reached its
last packet with no loop branching back. A kernel that ends on the walk, or no
kernel, takes the column of none, and a kernel that it holds as suspended takes
the column of a suspended kernel whatever the walk. A kernel whose KSTART came
earlier in the cycle of the RETURN is held as running, so with *k_pos* 0 the
RETURN ends it before its first packet in the rows that end a running kernel.
The kernel stream then continues as listed in the following table (Meilen-VDSP
Coupling Control datasheet, section 6.3).

======  =========  ==============================  ==============================
*mode*  ESEQ       Suspended kernel or none        Running kernel
        valid bit
======  =========  ==============================  ==============================
loose   set        the kernel stream resumes at    ends at *k_pos*, and the kernel
                   the resume packet, with SLP0    stream resumes at the resume
                   and SLP1 as they are            packet
loose   clear      a suspended kernel is dropped   keeps running from *k_pos*
tight   either     a suspended kernel stays        ends at *k_pos*
                   suspended
======  =========  ==============================  ==============================

3.7 ENTRY
---------

ENTRY reports a trap or interrupt entry, one cycle after the boundary. The
payload is listed in the following table.

=======  ========  ===========================================================
Bits     Field     Meaning
=======  ========  ===========================================================
[0]      irq       1 for an interrupt
[5:1]    code      trap cause as in CAUSE [4:0], or the interrupt line
[6]      precise   the trap cancelled packets (a ``kill``)
[7]      entered   the handler is entered, 0 when CTRL.TRAP_HALT halts the core
[19:8]   su_pos    SU packets issued after the SU reference point
[22:20]  su_drop   SU packets cancelled by the trap, the last ones
                   issued, which may lie before the reference point
[30:23]  k_pos     kernel packets issued after the kernel reference point
[33:31]  k_drop    kernel packets cancelled by the trap, counted the
                   same way
[44:34]  epc       SU resume point (EPC)
[74:45]  eseq      for an interrupt, the ESEQ that the entry wrote, else 0
[85:75]  handler   the handler's first PC (TVEC, or IVEC + 4 x line)
=======  ========  ===========================================================

A precise trap cancels every packet of both streams issued in the five
cycles up to and including its kill, and the drop counts hold those of them
that were traced (issued while the trace ran with their stream on).
A decode trap and an interrupt cancel nothing. A trap ends the running kernel
and keeps a suspended one. An interrupt suspends the running kernel at the
ESEQ resume packet. After ENTRY with *entered* set, the SU continues at
*handler* in tight mode.

3.8 HALT and RESUME
-------------------

HALT is sent in the first halted cycle. The payload is listed in the following
table.

=======  ========  ======================================================
Bits     Field     Meaning
=======  ========  ======================================================
[11:0]   su_pos    SU packets issued after the SU reference point
[19:12]  k_pos     kernel packets issued after the kernel reference point
[30:20]  su_next   SU halt PC, the next unissued packet
[31]     k_run     the sequencer holds a running kernel
[42:32]  k_next    the kernel's next unissued packet, when *k_run* is set
=======  ========  ======================================================

RESUME is sent in the cycle a RUN or STEP starts fetch. The payload is listed
in the following table.

=======  ========  ======================================================
Bits     Field     Meaning
=======  ========  ======================================================
[10:0]   start     START_PC, the SU's first packet
[11]     k_run     the sequencer resumes a running kernel
[22:12]  k_next    the kernel's next packet, when *k_run* is set
=======  ========  ======================================================

3.9 SYNC
--------

A SYNC holds the state of both streams at the start of its cycle, and a decoder
can start at its header with no earlier byte. The payload is listed in the
following table.

=========  ===========  ================================================
Bits       Field        Meaning
=========  ===========  ================================================
[10:0]     su_next      the SU's next unissued packet
[11]       mode         1 in loose mode
[12]       handler      STATUS.HANDLER
[13]       lp0_active   LP0 active
[24:14]    lp0_start    LP0 START
[35:25]    lp0_end      LP0 END
[36]       lp1_active   LP1 active
[47:37]    lp1_start    LP1 START
[58:48]    lp1_end      LP1 END
[59]       k_valid      a kernel is running or suspended
[60]       k_suspended  the kernel is suspended
[71:61]    k_next       the kernel's next unissued (or resume) packet
[78:72]    k_count      kernel descriptor, count (0 for 128)
[89:79]    k_start      kernel descriptor, start packet
[90]       slp0_active  SLP0 active
[101:91]   slp0_start   SLP0 START
[112:102]  slp0_end     SLP0 END
[113]      slp1_active  SLP1 active
[124:114]  slp1_start   SLP1 START
[135:125]  slp1_end     SLP1 END
[199:136]  time         ``i_sys_time`` of the cycle
[211:200]  su_pos       SU packets issued after the SU reference point,
                        before the SYNC's cycle
[219:212]  k_pos        kernel packets issued after the kernel reference
                        point, before the SYNC's cycle
[220]      su_on        CTRL.SU_EN
[221]      k_on         CTRL.K_EN
=========  ===========  ================================================

After an ENTRY, and until the SU issues again, *su_next* is the entry's resume
point: the handler's first PC, or EPC when the trap halts the core.

A decoder that starts at a SYNC ignores *su_pos* and *k_pos*. A decoder that
is already decoding walks both streams to them and then checks the state.

The core never holds a running and a suspended kernel at once, because
``start_l`` and ``vrel`` with a kernel suspended are decode traps and no
trigger starts while a handler runs. One kernel field set therefore serves both.
Loop counts are not sent, because every loop end has its own atom.

3.10 TS, OVERFLOW and END
-------------------------

TS holds ``i_sys_time`` [31:0] of its cycle. With CTRL.TS_EN set it follows the
KSTART and the interrupt ENTRY of a cycle, once per cycle. The cycle of a KSTART
is the one in which the sequencer takes the kernel: the issue cycle of the
``start_l``, or the decision cycle of a trigger entry. Both are two cycles
before the kernel's first packet is due (Meilen-VDSP Coupling Control
datasheet, sections 2.2 and 7). The cycle of an ENTRY is the one after the
boundary, two cycles before the handler's first packet issues unless a debug
halt delays it. The decoder forms the
change of the time from the last SYNC or TS, which is exact while the time
advances by less than 2\ :sup:`32` between them.

OVERFLOW has no payload. It is followed by a SYNC, by END when the trace is
being disabled, or by nothing yet when a flush in the overflow state wrote it
alone (section 7.3).

END is the last packet before the trace stops. Its payload is listed in the
following table.

=======  ======  ======================================================
Bits     Field   Meaning
=======  ======  ======================================================
[11:0]   su_pos  SU packets issued after the SU reference point
[19:12]  k_pos   kernel packets issued after the kernel reference point
=======  ======  ======================================================

Both positions of END count the packets issued before the END cycle.

FLUSH is written by a flush request (section 7.3) and has the payload of END,
with both positions counting the packets issued up to and including its
cycle. It does not stop the trace. In the disable cycle, whose events are not
traced, FLUSH counts as END does.

4 Positions
===========

A run of packets without atoms is straight-line code, so its length is not in
the image. Packets that stop or change a stream between atoms therefore carry
a position: the number of packets of the stream that issued after its reference
point. The reference point is the last packet that gave an atom, or the
position set by the last SYNC, ENTRY or RESUME (both streams), KSTART (the
kernel stream) or RETURN (the kernel stream), whichever came last in the
stream. HALT and VALUE do not move it. Counted packets include those that a
precise trap later cancels.

The positions of a cycle are taken as follows:

* VALUE counts the packets issued before its cycle. The write takes effect for
  the packet that issues in the commit cycle.
* ENTRY, HALT and the *k_pos* of RETURN count the packets issued up to and
  including their cycle.
* END counts the packets issued before its cycle, because the events of the
  disable cycle are not traced.
* FLUSH counts like ENTRY, and SYNC like VALUE.
* A packet of group 5 that follows a RETURN, ENTRY or RESUME of the same cycle
  counts from the reference point that packet set, so its positions of the
  streams concerned are 0.
* After a dropped cycle, and while the encoder is in the overflow state, both
  positions are 0, so the SYNC of the recovery and an OVERFLOW and END carry
  positions 0. A stream that is off, or waits for its SYNC, has position 0, and
  an ENTRY gives it a drop count of 0.
* HALT and RESUME give *k_next* 0 when *k_run* is clear.

The SU position is 12 bits wide and the kernel position 8 bits. A kernel run
without atoms stays inside one kernel of at most 128 packets. The encoder
requests a SYNC once the SU position reaches 2,048, so a long straight run or a
spin loop without control operations never overflows the count. A position
that reached its maximum is sent saturated, and the decoder must wait for the
next SYNC.

5 Order Within a Cycle
======================

The packets of one cycle are written in the fixed order of the following
table. A group is written only when it is not empty.

=====  =========================================================================
Order  Packets
=====  =========================================================================
1      close both open atom packets (SU, then kernel) when group 2 is not empty
2      OVERFLOW, SYNC, VALUE, KSTART
3      the cycle's own atoms: SU, then kernel (RUN or ATOM written by the rules
       of section 3.2)
4      close both open atom packets when group 5 is not empty
5      ADDR or RETURN, KDROP, ENTRY, HALT, RESUME, TS, FLUSH, END
=====  =========================================================================

The SYNC of group 2 therefore holds the state before the cycle's packets issue,
a VALUE comes before the atoms of the packet that first sees its write, and a
KSTART before the atoms of the kernel's first packet. A ``jr`` or ``rti`` atom
is followed by its ADDR or RETURN as the first packet of group 5.

6 Synchronization and Time
==========================

A SYNC is requested when the trace is enabled, after an overflow, when the SU
position reaches 2,048, when at least SYNC.PERIOD bytes have been written since
the last SYNC (PERIOD 0 turns the periodic request off), after an ENTRY of a
precise trap, after a RESUME, and when CTRL.SU_EN or CTRL.K_EN changes while
the trace runs. A requested SYNC is written in the first cycle that has no VALUE,
KSTART, RETURN, KDROP, ENTRY, HALT, RESUME, TS or END, counting the events of a
stream that waits for it, and it resets both positions and the ADDR reference.
Until the SYNC that follows an enable, no packet is written. Setting CTRL.EN
takes effect with the events of the cycle after the APB write.

The periodic count starts again at 0 in the SYNC's cycle and adds the bytes of
every later cycle that is written, stopping at 0xFFFF. The SYNC is requested in
each cycle in which the bytes written before that cycle reach PERIOD, a PERIOD
written in that cycle included, and is written in the first cycle after the
request that allows one.

The SYNC after a precise trap carries the loop state that the trap restored.
A decoder that started at a SYNC inside the trap's cancel window cannot remove
cancelled packets it never rebuilt, and it starts again at that SYNC. The SYNC
after a RESUME carries the full time after a debug halt of any length.

The system time is sent in full in every SYNC and as its low 32 bits in TS.

7 FIFO, Flush and Disable
=========================

7.1 FIFO and Port
-----------------

The FIFO holds 256 bytes in flip-flops and takes up to 64 bytes in one cycle.
The ATB port takes up to 4 bytes a cycle from it, as many as it holds: a
transfer carries 1 to 4 bytes from byte 0 up, and ``o_atbytes`` is their number
less one. ``o_atvalid`` is held, with ``o_atdata``, ``o_atbytes`` and
``o_atid`` stable, until ``i_atready``. ``o_atid`` is TRC_ATID as it was when
the transfer was loaded.

7.2 Overflow
------------

A cycle is written only when the FIFO space, less the bytes of the cycles in
the pack and write stages, is at least the cycle's length with its atom packets
counted at their largest, 8 bytes. Otherwise every packet of
the cycle is dropped, the open atoms and runs of both streams are dropped too,
STATUS.OVERFLOWS counts the event, and the encoder enters the overflow state.
In that state every cycle is dropped until one in which at least 128 bytes
(half the FIFO) are free and a SYNC may be written (section 6). That cycle
writes OVERFLOW and SYNC in group 2 and its own packets after them. No event
packet is therefore written between a drop and the next OVERFLOW, and every
dropped event lies between the last packet before the OVERFLOW and its SYNC.

7.3 Flush
---------

``i_afvalid`` requests a flush. The request is carried with the events of its
cycle, so it closes both open atom packets after every older event and writes
FLUSH with both positions, as a group 5 packet. The flush waits for every byte
written up to and including the FLUSH. ``o_afready`` is high for one cycle, 2
cycles after the transfer of the last byte that the flush waits for, and no
earlier than 5 cycles after the cycle in which the request is taken.
``i_afvalid`` is sampled again in the cycle after ``o_afready``.

When the flush cycle is dropped, or the encoder is in the overflow state, no
FLUSH is written. The flush then waits for every byte of the next cycle that
writes an OVERFLOW, which in the overflow state is a lone OVERFLOW written as
soon as one byte is free (or the recovery cycle with its SYNC). A flushed
stream therefore always ends with the mark of a drop that came before the
request.

7.4 Disable
-----------

Clearing CTRL.EN takes effect with the events of the cycle of the APB write.
That cycle closes the open atoms and writes END, and no event of it or of a later
cycle is written. The END, and a FLUSH of that cycle, count under the stream
enables of the cycle before, so a write of TRC_CTRL = 0 keeps their
positions. When that cycle does not fit, or the encoder is in the
overflow state, END is written as OVERFLOW and END as soon as 5 bytes are
free. STATUS.EMPTY reads 1 once the FIFO, the stages, the open atom packets and a pending END
hold nothing. Setting CTRL.EN again starts a new trace, with STATUS.OVERFLOWS
cleared and a SYNC first.

A flush, a disable and an overflow can meet in one cycle. A flush requested in
the disable cycle writes its FLUSH ahead of the END of that cycle and waits for
both. A flush in the disable cycle while the encoder is in the overflow state
writes no lone OVERFLOW. When the disable cycle does not fit, or the encoder is
in the overflow state, the flush waits for the OVERFLOW and END that follow. A
disable during a flush does not end the flush early.

7.5 Stream Enables
------------------

CTRL.SU_EN and CTRL.K_EN suppress the atoms, runs and stream packets of one
stream (ADDR and VALUE for the SU, KSTART and KDROP for the kernel stream).
RETURN is sent while either stream is on, because it also reports the kernel
position and what the ``rti`` did to the kernel. ENTRY, HALT, RESUME, SYNC,
FLUSH and END are sent whatever the stream enables, and the position of a
stream that is off reads 0. A stream that is switched on while the trace runs
writes nothing until the SYNC that this requests. A change of SU_EN, K_EN or
TS_EN applies to the events of the cycle of the APB write, as clearing EN does. A change of either stream enable requests
a SYNC, which is written from the cycle after the APB write at the earliest and
carries both enables, so a decoder takes the enables from the last SYNC and
rebuilds only the streams that are on. Between a stream being switched off and
that SYNC, a position of that stream reads 0 and must not be checked.

8 Rates
=======

The largest cycle writes 58 bytes: 8 bytes of atoms (each stream at most a RUN
closed before group 2 and another before group 5), VALUE 5, KSTART 4, RETURN 8,
KDROP 1, ENTRY 12, HALT 7, RESUME 4, TS 5 and FLUSH 4. A SYNC cycle writes at
most 44 bytes: atoms 8, OVERFLOW 1, SYNC 29, ADDR 2 and FLUSH 4. An END cycle
writes at most 13. The FIFO write port is 64 bytes wide, above all three. The
fit check of section 7.2 therefore asks for at most 58 free bytes. Outside the
overflow state, and after the SYNC that follows an enable (section 6), a cycle
is always written when 58 bytes are free.

The port carries 4 bytes a cycle, 1.7 GB/s at 425 MHz. A loop body that gives
one atom per iteration costs one RUN of 2 bytes per 255 iterations, and a
program branching every cycle in a pattern of taken and not-taken branches
costs 0.2 bytes a cycle. An interrupt with its ``rti`` costs 20 bytes (ENTRY 12
and RETURN 8) and the atom packets that they close. ENTRY, RETURN and SYNC are
rare, so the FIFO overflows only with ``i_atready`` held low or a SYNC.PERIOD
that is set very short.

9 Registers
===========

The registers are in the APB window 0xA00 to 0xA1F, listed in the Meilen-VDSP
Interface datasheet, section 2. Their fields are listed in the following table.

========  ========  =======  ====  ============================================
Offset    Register  Bits     Type  Field
========  ========  =======  ====  ============================================
0xA00     CTRL      [0]      RW    EN, trace on
                    [1]      RW    SU_EN, SU stream on
                    [2]      RW    K_EN, kernel stream on
                    [3]      RW    TS_EN, TS packets on
0xA04     SYNC      [15:0]   RW    PERIOD in bytes, reset 1,024, 0 for off
0xA08     ATID      [6:0]    RW    ATB ID, reset 0x01, written only while
                                   EN is clear and EMPTY is set
0xA0C     STATUS    [15:0]   RO    OVERFLOWS, saturating at 0xFFFF
                    [16]     RO    EMPTY
                    [17]     RO    OVERFLOW, the encoder is in the overflow
                                   state
========  ========  =======  ====  ============================================

Every other bit reads 0 and ignores writes. The words 0xA10 to 0xA1F are
reserved and answer with ``o_pslverr``, and a write to STATUS is ignored
without an error.

10 Decoding
===========

A decoder starts at a SYNC header. It takes the state of both streams from the
SYNC and then reads packets in order, keeping for each stream its next packet,
its loop registers (active, START and END of two loops), a queue of unused
atoms, and the number of packets walked since the reference point. The image
gives each packet's CTL operation. A packet is a decision point when its CTL
slot holds ``br``, ``jal``, ``jr``, ``rti`` or ``loop``, or when it is the END
of an active loop and issues without a taken branch.

The decoder walks a stream only as far as atoms or positions prove that packets
issued, as follows:

1. ATOM and RUN append atoms to their stream's queue. While the queue is not
   empty, the decoder walks to the next decision point, records every packet
   on the way as issued, and takes one atom for each decision, in the order of
   section 2.1. A taken ``jr`` waits for its ADDR and a taken ``rti`` for its
   RETURN, which are the next non-atom packets.
2. A packet with a position walks its stream to that position through packets
   that are not decision points. Meeting a decision point on the way is an
   error of the stream.
3. VALUE is applied to the SU loop registers after its walk, before the next
   packet.
4. ENTRY walks both streams to their positions and removes the last *su_drop*
   and *k_drop* packets, undoing their loop changes, ``loop`` set-ups and
   RETURN (its change of the kernel stream included). The SU then continues at
   *handler* (or stops when *entered* is clear), the running kernel ends or is
   suspended, and *epc* and the ESEQ resume packet must equal the next packets
   of the walks.
5. KSTART walks the previous kernel to its end and starts the new kernel at its
   start packet. KDROP ends that kernel with no packet. RETURN walks the kernel
   stream to *k_pos* and applies the table of section 3.6.
6. HALT walks both streams to their positions and checks the stop points.
   RESUME continues the SU at *start* and the kernel at *k_next*.
7. SYNC, for a decoder already decoding, walks both streams to its positions
   and checks their state. FLUSH walks both streams to its positions.
8. OVERFLOW ends decoding until the SYNC that follows it. END walks both
   streams to their positions and ends the trace.

A kernel walk ends at its last packet when no loop branches back. The
sequence of SU and kernel addresses rebuilt this way is the issue order of
each stream, and the cancelled packets are marked as such.

11 Limits
=========

The stream has the following limits, which a decoder must allow for:

* A SYNC can be found only by parsing from a known packet boundary, such as the
  first byte after an enable. The stream has no alignment sequence, so a sink
  that keeps only the last part of a long trace must also keep the offset of a
  packet header in it.
* TS carries 32 bits of time. Between two SYNC packets the time must advance by
  less than 2\ :sup:`32` for the change to be exact, which a SYNC.PERIOD other
  than 0 and the SYNC after every RESUME help to keep.
* An AXI write to the IMEM while the core runs is not traced, and a decoder
  must hold the image that the core executed.
* A periodic SYNC is held back while every cycle carries a VALUE, KSTART,
  RETURN, KDROP, ENTRY, HALT, RESUME or TS, which only a program that writes a
  loop register in every cycle can cause.
