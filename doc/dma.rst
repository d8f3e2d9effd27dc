=================================
Meilen-VDSP DMA Engine
=================================

1 Design
========

The DMA engine (``mvd_dma``) moves blocks between three endpoints: the 256-bit
AXI4 manager port, the VMEM and the DMEM. It has eight channels, and each
channel runs one three-dimensional transfer at a time. A transfer copies CCNT
frames of BCNT rows of ACNT bytes, and every row and every frame has its own
start address on each side. The engine works in 32-byte beats, which are the
width of the manager port and of a DMEM line and half a VMEM line.

A channel cuts its transfer into bursts. The scheduler takes one burst a cycle
from the channels in round-robin order and reserves a slot of a burst buffer for
it. The source engine fills the slot, and the sink engine empties it into the
destination once the slot holds every beat. Two buffers are built, one for data
read over AXI and one for data read from a local memory, so that a read in one
direction never waits for space taken by the other. The engines are listed in
the following table.

========================  ======================  =====================================================
Module                    Part                    Contents
========================  ======================  =====================================================
``mvd_dma``               top                     round-robin scheduler, AXI credits, routing
``mvd_dma_regs``          registers               descriptors, START and STOP, status, events
``mvd_dma_chan``          channel, eight          descriptor check, 3-D address generator, burst count
``mvd_dma_buf``           buffer, two             slot allocation, two RAM banks, sink queues
``mvd_dma_axi_rd``        AXI read engine         AR queue and register, R capture, slot order per ID
``mvd_dma_axi_wr``        AXI write engine        AW register, W pipeline, B capture
``mvd_dma_local_rd``      local reader            VMEM and DMEM line reads into the local buffer
``mvd_dma_local_wr``      local writer            VMEM and DMEM line writes from either buffer
``mvd_dma_port``          VMEM port share         reader and writer on the VMEM port
========================  ======================  =====================================================

The sizes of the engine are listed in the following table.

==========================  ======  ==============================================================
Quantity                    Value   Note
==========================  ======  ==============================================================
channels                    8       channel n uses AXI ID n on both directions
beat                        32 B    one AXI beat, one DMEM line, half a VMEM line
burst                       1..16   beats, INCR, never across a row end or a 4 KiB page of AXI
AXI bursts in flight        16      read and write together, from address handshake to the last
                                    R beat or the B response
AXI read buffer             16      slots of 16 beats, two banks of 128 x 256 bits
local read buffer           8       slots of 16 beats, two banks of 64 x 256 bits
==========================  ======  ==============================================================

Each buffer bank is a 1R1W RAM behind the ``mvd_ram_1r1w`` wrapper. Beat *k* of
a burst is placed at position *k* + *p* of its slot, where *p* is bit 5 of the
burst's first source address when the source is a local memory, and of its first
destination address otherwise, so that both halves of a 64-byte VMEM line sit
in one row of the two banks. A VMEM line is then read or written in one access.
Positions count modulo 16, so the last beat of a 16-beat burst with *p* = 1
takes position 0, which the burst leaves free.

2 Ports
=======

The ports of ``mvd_dma`` are listed in the following table. The manager port
signals are those of the Meilen-VDSP Interface, section 1.4.

=======================  ===  ====================  =============================================
Port                     Dir  Type or width         Function
=======================  ===  ====================  =============================================
``i_clk``, ``i_rst_n``   in   1                     clock, synchronous active-low reset
``i_csr_rd_addr``        in   ``csr_addr_t``        CSR number of a ``csrr``
``o_csr_rd_data``        out  32                    register value, combinational, zero outside
                                                    the DMA window
``i_csr_wr``             in   ``csr_wr_t``          ``csrw`` at commit
``i_apb_req``            in   ``apb_win_req_t``     APB access inside the window 0x400 to 0x7FF
``o_apb_rsp``            out  ``apb_win_rsp_t``     read data and error, combinational
``o_done_event``         out  1                     a channel finished, one-cycle pulse
``o_error_event``        out  1                     a channel stopped with an error, pulse
``o_beats``              out  2                     R and W beats taken this cycle, for the
                                                    debug counters
``o_m_*``, ``i_m_*``     --   --                    256-bit AXI4 manager
``o_dmem_req[2]``        out  ``dmem_req_t``        DMEM line requests, element 0 reads and
                                                    element 1 writes
``i_dmem_grant``         in   2                     request taken this cycle, one bit per
                                                    element
``i_dmem_rvalid``        in   1                     read data, DMEM_RD_LATENCY after the grant
``i_dmem_rdata``         in   256                   DMEM line read
``o_vmem_req``           out  ``vmem_req_t``        VMEM line request
``i_vmem_grant``         in   1                     request taken this cycle
``i_vmem_rvalid``        in   1                     read data, VMEM_RD_LATENCY after the grant
``i_vmem_rdata``         in   512                   VMEM line read
``i_vmem_rerror``        in   64                    parity error per byte of that line
=======================  ===  ====================  =============================================

In ``mvd_top`` the done event drives interrupt line 29 and the error event line
30 of the interrupt unit.

3 Registers
===========

The registers sit in the APB window 0x400 to 0x7FF and in the CSR window 0x100
to 0x1FF, where CSR 0x100 + *k* is window offset 4 x *k*. Their fields are given
in the Meilen-VDSP Interface, section 2.7. The window holds the registers of the
following table.

=====================  ===============  ==================================================
Window offset          Name             Use
=====================  ===============  ==================================================
0x40 x n + 0x00        SRC              source byte address
0x40 x n + 0x04        DST              destination byte address
0x40 x n + 0x08        ACNT             bytes per row
0x40 x n + 0x0C        BCNT             rows per frame
0x40 x n + 0x10        CCNT             frames
0x40 x n + 0x14        SRC_BSTRIDE      source row stride
0x40 x n + 0x18        DST_BSTRIDE      destination row stride
0x40 x n + 0x1C        SRC_CSTRIDE      source frame stride
0x40 x n + 0x20        DST_CSTRIDE      destination frame stride
0x40 x n + 0x24        CFG              endpoints and event enables
0x40 x n + 0x28        CTRL             START and STOP
0x40 x n + 0x2C        STATUS           BUSY, DONE, ERROR and CAUSE
0x200                  SUMMARY          BUSY, DONE and ERROR of every channel
=====================  ===============  ==================================================

4 Transfers
===========

4.1 Addresses
-------------

Row *r* of frame *f* starts at SRC + *f* x SRC_CSTRIDE + *r* x SRC_BSTRIDE on
the source side and at DST + *f* x DST_CSTRIDE + *r* x DST_BSTRIDE on the
destination side, and it holds ACNT consecutive bytes. Strides are 32-bit two's
complement numbers and may be zero or negative. Rows are moved in the order of
increasing *r* inside increasing *f*, so when several rows write one address
the last of them is kept. The channel computes the addresses by adding the
strides to the start of the previous row and frame.

An AXI address has 32 bits and wraps at 4 GiB. A VMEM address uses bits [17:0],
with bit 17 selecting the half, and a DMEM address uses bits [15:0]. Higher bits
of a local address are ignored, so a local transfer wraps inside its memory.

At 4 lanes a VMEM address A reaches byte A[5:0] of line A[16:6] of half A[17],
and only bytes 0 to 15 of each line exist. The other bytes are dropped by a
write and read as zero.

4.2 Alignment and Limits
------------------------

A descriptor is valid when every condition of the following table holds. A
START with any other descriptor ends the channel at once with ERROR and cause
4, and nothing is moved.

======================================  ===============================================
Field                                   Condition
======================================  ===============================================
SRC, DST and the four strides           multiple of 32
ACNT                                    multiple of 32, 32 to 0xFFE0
BCNT, CCNT                              1 to 65,535
CFG.SRC_EP, CFG.DST_EP                  0 (AXI), 1 (VMEM) or 2 (DMEM)
======================================  ===============================================

Every pair of endpoints is allowed, including a copy inside one memory. The
source and destination blocks of one channel must not overlap, and no two
running channels may write the same bytes. The order of such writes is not
defined.

4.3 Bursts
----------

A burst stays inside one row and holds at most 16 beats. When either side is
AXI, it also ends at the next 4 KiB boundary of that side's address. Every
burst is INCR with 32-byte beats, and every write beat has all 32 strobes set.
A burst from AXI to AXI is one read burst and one write burst of the same
length and AXI ID.

A channel offers its next burst in every cycle, and the scheduler takes one
burst a cycle whose burst fits: a free slot in its source buffer, room in the
queue of its source engine, and an AXI credit for each AXI side. Bursts read
from AXI and bursts read from a local memory compete for different buffers and
queues, so each of the two source classes has its own round-robin pointer, and
the classes take turns when both have a fitting burst. There are 16 credits. A credit is taken when the burst is
scheduled and returned with the last R beat or with the B response, so at most
16 AXI bursts are ever in flight.

A burst from AXI to AXI needs two credits at once. Beside channels with one AXI
side, which take every credit as soon as it returns, such a channel would wait
for as long as those channels run. When it is held back by the credits alone,
the credits are therefore held for it until it has two, and other channels take
only the credits beyond these two (section 7.3). Every active channel then gets
its round-robin turn in its source class whatever its endpoints.

5 Engines
=========

5.1 AXI Read
------------

Read addresses leave through a two-entry queue and the registered AR channel.
A read burst is issued only when its whole slot is reserved, so RREADY is high
in every cycle from the second cycle after reset. The R channel is registered at
the port. Each AXI ID keeps the queue of its own slots in issue order, so the
beats of different IDs may arrive interleaved and in any order. A burst whose slot has received its
last beat is handed to the sink that its destination names.

5.2 AXI Write
-------------

The write engine takes a full slot, loads the AW register and then reads one
beat a cycle from the buffer into a three-entry queue in front of the W
register. Because the burst is complete in the buffer before AW is issued, W
never waits for a memory. WVALID can fall inside a burst only while the local
writer takes turns with it on the same buffer, which happens when a transfer
from AXI to a local memory runs beside one from AXI to AXI, or a transfer from a
local memory to AXI beside one between local memories. The B channel is
registered at the port.

5.3 Local Ports
---------------

The local reader serves its bursts in order. A VMEM request reads the whole line
when the next beat of the burst lies in it, so an aligned pair of beats costs
one access. A DMEM request reads one line, which is one beat. DMEM data is
delayed by one register to the VMEM latency of four cycles, so that returns
from the two memories never meet on the buffer.

The local writer takes full slots from either buffer. It joins two beats into
one 64-byte VMEM write when they fill the same line, and writes a single beat
with the byte enables of its half otherwise. Writes wait in a three-entry queue
for their grant. A request that was not granted is offered again unchanged
until its grant.

The reader and the writer share the VMEM port, taking turns when both have a
request. The DMEM gives the engine a read port, used by the reader, and a write
port, used by the writer. A read and a write in different DMEM halves are
granted in the same cycle, and a read and a write in one half take turns on its
RAM port. The turn passes to the other port each time one of them is served
while both wait on that half.

The DMA ports of each memory are granted only in cycles that the core and its
delayed-store buffers leave idle. The DMA shares these cycles with the AXI
subordinate port of ``mvd_top``. It is served first, except in the next free
cycle of the half of a subordinate request that has already been refused in a
free cycle (Meilen-VDSP Interface, section 4.1, and section 7.1), so that the
subordinate port is never held off for more than one free cycle. The engine
never changes the core's timing.

5.4 Throughput
--------------

With free banks and an AXI memory that answers at once, the engine moves one
256-bit beat a cycle from AXI to a local memory and at the same time one beat a
cycle from a local memory to AXI. Line-aligned VMEM traffic needs one access per
two beats in each direction. In the DMEM the two directions use their own ports
when their lines lie in different halves. When both lie in one half, they share
its port and move one beat a cycle together. The measured rates are given in
section 10. Transfers from AXI to AXI and from a local memory to a local memory
pass through one buffer, whose read port the two sinks share, and rows shorter
than two beats give one burst per row.

6 Completion and Errors
=======================

6.1 Completion
--------------

A channel is BUSY from START until its last burst has completed. A burst to AXI
completes with its B response, and a burst to a local memory with the grant of
its last line write. When the last burst completes, the channel sets DONE, and
the done event pulses in the first cycle in which DONE reads 1 if CFG.DONE_IE
is set. Section 7 gives these cycles. A program that
reads DONE as 1 therefore finds every byte of the transfer in its destination.

6.2 Errors
----------

A channel stops on the first error of the following table. It issues no more
bursts, and its bursts in flight run to their end, but no burst of the channel
starts writing its destination after the error is seen. The data of a burst
whose read failed is never written, while a write burst already sent to AXI is
not recalled. When the last burst has ended, the channel sets ERROR and CAUSE,
and the error event pulses if CFG.ERR_IE is set.

=====  ===============  ===============================================================
Cause  Name             Event
=====  ===============  ===============================================================
1      SLVERR           an R beat or B response of the channel with SLVERR
2      DECERR           an R beat or B response of the channel with DECERR
3      PARITY           a VMEM read of the channel with bad parity in a byte it uses
4      INVALID          START with a descriptor that section 4.2 rejects
5      STOPPED          a write of 1 to CTRL.STOP while the channel is busy
=====  ===============  ===============================================================

The first error of a channel sets its cause. Of errors in one cycle, an R
response is kept ahead of a B response, and a B response ahead of a parity
error. An error that reaches the channel before it finishes is kept ahead of a
STOP, also of a STOP written in an earlier cycle.

Every end with ERROR pulses the error event when CFG.ERR_IE is set, including
an invalid descriptor and a STOP. A STOP reaches only a busy channel, and a
STOP of a channel that has already ended has no effect.

6.3 Waiting for a Channel
-------------------------

A program learns that a channel has ended by reading its STATUS or SUMMARY, or
by taking interrupt line 29 or 30, and the SoC learns it from ``o_irq``. The
cycle in which a transfer ends depends on the memory cycles that the core
and the AXI subordinate port leave idle and on the AXI latency, so a program waits in a loop or in a
handler and never for a fixed number of cycles. Section 7 gives that cycle
from the AXI responses and the free memory cycles. What each observation
guarantees is listed in the following table.

======================================  ========================================================
Observation                             Guarantee
======================================  ========================================================
STATUS.DONE, or its SUMMARY bit,        every byte of the transfer is in its destination, so a
reads 1                                 core access issued after the read, or a transfer
                                        started after it, finds the new bytes
STATUS.ERROR, or its SUMMARY bit,       CAUSE holds the first error, no burst of the channel
reads 1                                 writes its destination any more, and the destination
                                        bytes of the transfer are undefined
DONE and ERROR read 0                   nothing, because the transfer can end in any later cycle
pending bit 29 set, or entry of line    a channel with CFG.DONE_IE set has set DONE since the
29                                      bit was last cleared
pending bit 30 set, or entry of line    a channel with CFG.ERR_IE set has set ERROR since the
30                                      bit was last cleared
``o_irq`` high                          a pending bit of line 29, 30 or 31 is set and enabled in
                                        IRQ_OUT_EN
======================================  ========================================================

After DONE or ERROR has been read as 1, the channel is idle, and its
descriptor registers, CTRL.START and the W1C bits of STATUS may be written.
A program waits for DONE or ERROR rather than for BUSY to fall, because BUSY
reads 0 until the cycle after the START. A ``csrw`` of CTRL.START takes effect
at its commit, 4 cycles after its issue, and a read before then still returns
the DONE or ERROR of the previous transfer, so a program that starts a channel
again issues its first poll 5 or more cycles after the ``csrw``.

Only a read of STATUS or SUMMARY names the channel. The events of several
channels that end before pending bit 29 is cleared set it once and give one
interrupt entry, so a handler reads SUMMARY or the STATUS of every channel it
started. A
done or error event acts on the interrupt unit like the rising edge of its line
in the cycle of the event, with the priority, enables and entry timing of the
Meilen-VDSP Trigger and Interrupt Unit datasheet, section 3. IRQ_OUT_EN is
independent of IRQ_ENABLE, so ``o_irq`` follows the pending bit whether or not
the core takes the line, and it falls after the bit is cleared by a W1C write or
by the entry of the line.

A program knows the outcome of a STOP only when the channel cannot have ended
before the STOP takes effect. No endpoint takes more than 64 bytes in a cycle,
so a transfer of *N* bytes without an error, started by a START that takes
effect at the end of cycle *S*, reads DONE as 1 no earlier than cycle
*S* + 1 + *N* / 64, rounded up. A STOP that takes effect in a cycle after *S*
and before that cycle ends the channel with ERROR and cause 5, and the
destination is then undefined, as after any error.

7 Timing
========

7.1 Conventions
---------------

This section gives the cycle of every change of STATUS, SUMMARY, CTRL.START,
the events and ``o_irq`` that a transfer causes. A handshake takes place in
cycle *t* when VALID and READY are both high in *t*, and a register written in
*t* reads its new value from *t* + 1. The engine's timing follows from the
register writes, the inputs of the following table and the rules of sections
7.2 to 7.9, and from nothing else.

=====================================  ===========================================================
Input                                  Source
=====================================  ===========================================================
ARREADY, AWREADY, WREADY               the AXI subordinate, in any cycle
RVALID with its beat, ID and RRESP     the AXI subordinate, for an address already handshaken
BVALID with its ID and BRESP           the AXI subordinate, for a burst whose last beat has
                                       been handshaken
VMEM grant                             given in cycle *t* to the request presented in *t* when
                                       the VMEM leaves the half of the request free in *t*
                                       (Meilen-VDSP Vector Memory datasheet, section 6) and the
                                       subordinate port does not hold the VMEM in *t*
DMEM grants                            given in *t* to each presented request whose half is left
                                       free in *t* (Meilen-VDSP Scalar Unit datasheet, section
                                       7.2), which the subordinate port does not hold back in *t*,
                                       and whose turn it is (section 7.7)
=====================================  ===========================================================

The AXI subordinate port of ``mvd_top`` (the subordinate port) holds a memory
in cycle *t* when its request to that memory was presented and not granted in
an earlier cycle in which the half of the request was free, it is still
waiting for its grant in *t*, and the half of the request is free in *t*. The
waiting request is granted in that cycle, and the DMA loses it as follows.

* VMEM: no DMA request is granted in a cycle in which the subordinate port
  holds the VMEM, whatever its half.
* DMEM: in a cycle in which the subordinate port holds the DMEM, a DMA request
  to the half of the waiting request is not granted, and when the waiting
  request is a read, no DMA read is granted either. A DMA request held back
  this way counts as not presented in that cycle for the turn of section 7.7.

In a cycle in which the half of the waiting request is not free, the request
holds nothing, and the DMA is served as if it did not wait.

Without traffic on the subordinate port it never holds a memory.

RREADY and BREADY are high in every cycle from the second cycle after reset,
so an R beat or a B response is taken in the cycle in which it is presented.
Every queue named below takes an entry in cycle *t* only if it is not full at
the start of *t*, and an entry pushed in *t* can leave from *t* + 1.

7.2 Start and Check
-------------------

A write of 1 to CTRL.START of an idle channel in cycle *c* (the commit cycle
of the ``csrw`` or the APB access cycle) has the effects of the following
table.

==============  ===========================================================================
Cycle           Effect
==============  ===========================================================================
*c* + 1         BUSY and CTRL.START read 1, DONE, ERROR and CAUSE read 0, the channel
                checks its descriptor
*c* + 2         valid descriptor: the channel offers its first burst
*c* + 2         invalid descriptor: BUSY and CTRL.START read 0, ERROR reads 1 with CAUSE 4,
                the error event pulses if CFG.ERR_IE is set
==============  ===========================================================================

7.3 Scheduling
--------------

A channel offers its next burst in every cycle from *c* + 2 until its last
burst is scheduled. It offers no burst in a cycle after the one in which an
error report (section 7.8) reaches it or a STOP is written to it, but it still
offers in that cycle itself.

In each cycle the scheduler takes at most one burst. An offered burst fits
when its source buffer has a free slot, the queue of its source engine is not
full, and it has enough credits. A burst belongs to the AXI class when its
source is AXI and to the local class otherwise. Each class has a round-robin
pointer, which is reset to channel 0 and is set to the channel above the taken
one in every cycle in which a burst of its class is taken. The candidate of a
class is the first channel at or above its pointer whose burst of that class
fits, and otherwise the lowest such channel. When only one class has a
candidate, that candidate is taken. When both have one, the candidate of the
class whose turn it is is taken. The turn starts with the AXI class after
reset and passes to the other class in every cycle in which both classes have
a candidate.

The credits are held for at most one channel at a time, the holder, whose
bursts go from AXI to AXI. The credits needed in a cycle are listed in the
following table, where the credits are the count at the start of the cycle.

====================================  ==========================================
Burst                                 Enough credits when the credits are
====================================  ==========================================
no AXI side                           any number
the holder's                          2 or more
one or two AXI sides, no holder       at least its AXI sides
one or two AXI sides, other channel   at least its AXI sides plus 2
than the holder
====================================  ==========================================

A hold starts at the end of a cycle in which no holder exists, the credits are
fewer than 2, the AXI read buffer has a free slot, the AR queue is not full and
at least one channel offers a burst from AXI to AXI. The holder is the first of
these channels at or above the pointer of the AXI class in that cycle, and
otherwise the lowest. The hold ends at the end of the cycle in which the holder's burst is
taken or in which the holder offers no burst, so a new hold can start at the
end of the following cycle at the earliest. Reset ends the hold.

The holder loses no credit to another channel, because a burst of another
channel that has an AXI side leaves at least 2 credits behind. Once the hold
has started, the holder therefore has its two credits after at most two
credits have been returned, and no burst of another channel with an AXI side is
taken before that.

The bounds of the following table follow from these rules. A pointer moves
past every channel between it and the taken one, so a channel that fits in a
cycle in which its class is taken is passed over only by channels that lie
between the pointer and it.

==============================================  ====================================================
Condition                                       Bound
==============================================  ====================================================
a channel fits in every cycle in which a burst  between two of its bursts, every other channel of its
of its class is taken                           class has at most one burst taken
a channel fits in 16 consecutive cycles         it is taken in one of them, because its class is
                                                taken in at least 8 of them
the holder waits for its credits                no burst of another channel with an AXI side is
                                                taken, and at most two credits are returned
==============================================  ====================================================

A channel with one AXI side waits for its credit in round-robin order with the
others of its class, because a returned credit goes to the candidate of the
class that is taken.

The buffer, queue and credit counts change as listed in the following table.
Each count is updated at the end of the cycle named, so a change in *t* is seen
by the scheduler from *t* + 1.

================================  ========================  ====================================
Count                             Taken in cycle            Given back in cycle
================================  ========================  ====================================
AXI read buffer slots, 16         burst from AXI taken      the cycle after its release
local read buffer slots, 8        burst from a local        the cycle after its release
                                  memory taken
AR queue, 2 entries               burst from AXI taken      load into the AR register
local reader queue, 2 entries     burst from a local        the reader takes it (section 7.5)
                                  memory taken
credits, 16                       burst taken, one for      *r* + 1 for the last R beat in *r*,
                                  each AXI side             *b* + 1 for the B response in *b*,
                                                            *d* for a burst to AXI discarded
                                                            in *d*
================================  ========================  ====================================

A slot is released by its sink in the cycle of the buffer read of its last
beat, or in the cycle in which the sink discards it, so a slot released in
*t* can be taken again from *t* + 2.

7.4 AXI Read
------------

The AR register is loaded from the head of the AR queue in a cycle in which it
is empty or has its AR handshake, and ARVALID is then high from the next cycle
until the handshake. A burst taken in *t* into an empty queue and an empty
register therefore shows ARVALID from *t* + 2. Read addresses leave in the order
in which their bursts were taken.

An R beat taken in cycle *r* is written into its slot in *r* + 1. When it is
the last beat, the slot is full in *r* + 1 and is placed at the end of the
queue of its sink, whose head it can be from *r* + 2.

7.5 Local Read
--------------

The reader takes the head of its queue in a cycle in which it holds no burst or
the last request of its burst is granted, and it presents the first request of
the new burst from the next cycle. Each request is held until it is granted,
and the next request of the burst is presented in the cycle after the grant.
A VMEM request covers two beats when the beat's address has bit 5 clear and at
least two beats of the burst are left, and one beat otherwise. A DMEM request
covers one beat.

The data of a request granted in cycle *g* is written into the slot in *g* + 4,
from either memory. The slot is full in the cycle in which the data of its last
request is written, and it can be the head of its sink's queue from the next
cycle.

7.6 AXI Write
-------------

The AXI write engine takes its bursts from the heads of its queues in the two
buffers. When both queues have a head, it takes them in turn, starting with the
AXI read buffer after reset, and the turn passes each time it takes a burst
while both have a head. It takes a head in cycle *t* under the following
conditions.

* A head to be discarded (section 7.8) is taken when the engine holds no burst
  whose beats are still being read.
* Any other head is taken when the engine holds no such burst or the read of
  its last beat is granted in *t*, and the AW register is empty or has its AW
  handshake in *t*.

A burst taken in *t* shows AWVALID from *t* + 1 until the handshake. Its beats
are read from the buffer from *t* + 1, one request a cycle while fewer than 4
beats are between their read grant and their W handshake. A beat read in
*g* enters a three-entry queue at the end of *g* + 1, is loaded into the W
register in the first cycle from *g* + 2 in which it is at the head of that
queue and the W register is empty or has its W handshake, and shows WVALID
from the next cycle until its handshake.

A B response taken in *b* completes its burst in *b* + 1.

7.7 Local Write and Buffer Reads
--------------------------------

The local writer chooses between the two buffers and takes its heads under the
rules of section 7.6 without the condition on the AW register. It reads one or
two beats per request from *t* + 1, while fewer than 3 line writes are between
their read grant and their memory grant. A read covers two beats when the
destination is the VMEM, the destination address of the beat has bit 5 clear,
the beat lies at an even position of its slot and at least two beats of the
burst are left. The position of a beat in its slot is given in section 1.

A read granted in *g* gives a line write that is presented from *g* + 2 and
held until its grant. Line writes are presented in the order of their reads.
The grant of the last line write of a burst completes the burst in the cycle of
that grant.

Each buffer grants its read port to one sink a cycle. When both sinks request
it, the grant goes to the sink whose turn it is, starting with the AXI write
engine after reset, and the turn passes in every cycle in which both request.

On the VMEM port the reader and the writer take turns. A request that was
presented and not granted in *t* - 1 is presented again in *t* ahead of the
other one. Otherwise, when both request, the request whose turn it is goes
first. The turn starts with the reader after reset and passes to the other
port after every grant, whether or not the other port requested.

The DMEM read port serves the reader and the write port the writer. When both
present a request to one half, the half goes to the port whose turn it is, and
the turn passes to the other port in every cycle in which one of them is
granted while both present a request to that half. The turn starts with the
read port after reset. A request that the subordinate port holds back in a
cycle (section 7.1) is not presented in that cycle for this rule.

7.8 Errors, Discards and STOP
-----------------------------

Errors reach the channel in the cycles of the following table. Of errors that
reach a channel in one cycle, an R response is kept ahead of a B response and a
B response ahead of a parity error.

===========================================  =================  ====================
Error                                        Engine reports in  Reaches the channel
===========================================  =================  ====================
R beat with SLVERR or DECERR taken in *r*    *r* + 1            *r* + 2
B response with SLVERR or DECERR in *b*      *b* + 1            *b* + 2
VMEM read with bad parity granted in *g*     *g* + 4            *g* + 5
===========================================  =================  ====================

A slot whose read failed is marked at the end of the cycle in which the engine
reports the error. A sink discards a head whose slot is marked. It also
discards every head of a channel from the cycle in which an error reaches the
channel, or from the cycle after a STOP reaches it, until the channel
finishes. A discarded burst is released and completes in the cycle in which
its sink takes it, and nothing of it is written. A burst that its sink took in
an earlier cycle is written in full.

A write of 1 to CTRL.STOP in cycle *s* reaches a busy channel in *s* when *s*
lies before its finish cycle *F* (section 7.9). A STOP in *F* or later has no
effect, because every byte of the transfer is in place by then, so the transfer
ends with DONE unless an error reached it. A STOP in the cycle of the START, or
in the check cycle *c* + 1 of an invalid descriptor, has no effect either.

7.9 Finish, Status and Events
-----------------------------

A channel counts the completions of its bursts one cycle after they complete,
and several in one cycle. It finishes in the first cycle *F* in which the
count of its completions up to and including *F* equals the count of its bursts
taken, provided that *F* comes after a cycle in which it took its last burst,
an error reached it or a STOP was written to it. A STOP or an error that reaches a channel with no
burst outstanding therefore ends it in the next cycle. The end of a channel is
seen as listed in the following table.

==============  ===========================================================================
Cycle           Effect
==============  ===========================================================================
*F* + 1         BUSY and CTRL.START read 0, DONE reads 1 or ERROR reads 1 with CAUSE, the
                done or error event pulses if its CFG enable is set
*F* + 2         pending bit 29 or 30 reads 1, ``o_irq`` is high if that bit is set in
                IRQ_OUT_EN
==============  ===========================================================================

The CAUSE is that of the first error that reached the channel, STOPPED if
none did and a STOP was written, and the transfer ends with DONE otherwise.
From *c* + 1 to *F* STATUS reads BUSY 1, DONE 0, ERROR 0 and CAUSE 0, even
after an error has reached the channel, and SUMMARY shows the same bits. Events
of several channels in one cycle give one pulse. The event acts on the
interrupt unit as a line that rises in *F* + 1 (Meilen-VDSP Trigger and
Interrupt Unit datasheet, section 3), so with the line enabled and interrupts
open the handler's first packet issues in *F* + 7. A W1C write of DONE or ERROR
in cycle *F* leaves the bit set.

For example, a transfer of one 32-byte beat from AXI to the DMEM started in
cycle *c*, with ARREADY high, the beat returned in *r* and the DMEM half free,
is taken in *c* + 2, shows ARVALID in *c* + 4, writes the slot in *r* + 1, is
taken by the local writer in *r* + 2, read in *r* + 3 and presented and
granted in *r* + 5. It completes in *F* - 1 = *r* + 5, and DONE reads 1 from
*r* + 7.

8 Register Access
=================

The SU writes a register with ``csrw`` at commit and reads it with ``csrr``, and
the APB host writes and reads it in its access cycle. Rules that apply when the
two meet are given in the Meilen-VDSP Interface, section 4.1. A write of 1 to
CTRL.START starts an idle channel and clears DONE, ERROR and CAUSE. The channel
reads its descriptor from the next cycle, so a descriptor write in the same
cycle as START is used. While a channel is busy, writes to its descriptor
registers and to CTRL.START are ignored without an error.

A ``csrr`` in the commit cycle of a ``csrw`` to the same register returns the
register with that write applied, as the following table lists. Other changes
of that cycle, such as a finish, are seen from the next cycle.

=====================================  ==================================================
Register written                       ``csrr`` in the same cycle returns
=====================================  ==================================================
descriptor registers and CFG           the written fields, or the old value while the
                                       channel is busy
CTRL                                   START as 1 when the write starts the channel,
                                       otherwise BUSY
STATUS                                 BUSY, and DONE, ERROR and CAUSE after the clear
                                       of the bits written as 1
SUMMARY                                the value before the write, which it ignores
=====================================  ==================================================

9 Reset
=======

``i_rst_n`` clears every register and every control state of the engine and
ends every transfer. While it is low, RREADY, BREADY, ARVALID, AWVALID and
WVALID are held low, no VMEM or DMEM request is presented, and a CSR or APB
access in the first cycle after reset is taken. Line writes granted before the reset stay written, so a transfer cut by
reset can leave its destination partly written. Bursts in flight on the manager
port are abandoned, and the SoC resets its AXI interconnect with the core, so no
response of them arrives afterwards.

10 Verification
===============

The unit testbench ``tb_dma`` drives the engine through the CSR and APB ports
against a 256-bit AXI memory with random ready and valid delays on all five
channels, read and write responses picked at random across IDs, and SLVERR and
DECERR regions. The VMEM port is a model with random grants, its fixed read
latency and per-byte parity errors. The DMEM model has a read port and a write
port, frees each half in a cycle at random, and makes a read and a write on one
half take turns. Both models check that a request is held until its grant.
Expected data come from a
reference of the 3-D address sequence written with multiplications, which the
engine does not use. The cases are listed in the following table.

=================================  ===========================================================
Case                               Content
=================================  ===========================================================
register rules                     SU and APB write one register in one cycle, two registers in
                                   one cycle, byte strobes, reserved offsets, writes to a
                                   running channel
endpoint pairs                     all nine pairs, 3-D, odd strides, rows across 4 KiB
negative strides                   rows and frames walking down
invalid descriptors                each condition of section 4.2, through SU and APB
errors                             SLVERR, DECERR and VMEM parity beside a clean channel,
                                   error events, W1C of ERROR
stop                               STOP of a running channel
timing                             the cycles of section 7 for a transfer from AXI to the DMEM,
                                   one from the DMEM to AXI and a STOP in the check cycle, with
                                   every ready and grant given
random                             ten rounds of eight channels at once, random endpoints and
                                   strides, two timing settings
in flight                          long AXI latency, the limit of 16 reached
credit share                       AXI to AXI beside three channels from AXI to the VMEM and
                                   four from the VMEM to AXI, AXI latency 20 to 40 cycles,
                                   the hold of section 7.3 and its 16-cycle bound
class share                        one-beat copies inside the DMEM, AXI to VMEM and AXI to
                                   AXI, ARREADY high in one cycle in ten, the pointers of
                                   the source classes
full rate                          AXI to VMEM and VMEM to AXI at once, beats per cycle
DMEM rate                          AXI to DMEM and DMEM to AXI at once, in different halves and
                                   in one half, beats per cycle
limits                             ACNT 0xFFE0 both ways, BCNT 65,535, CCNT 65,535
reset                              reset under traffic on eight channels, APB access in the first
                                   cycle after it, a transfer after it
=================================  ===========================================================

The concurrent assertions of the RTL check the AXI handshakes (valid held until
ready with a stable payload), the 4 KiB rule, the count of AXI bursts in flight,
requests on the VMEM port and on each DMEM port held until their grant, grants
only to valid requests, no request while in reset, buffer slot use, every
slot free while no channel is busy, the queues, a single holder of the
credits that offers bursts from AXI to AXI, and no credit of the holder's two
taken by another channel. In the DMEM and the VMEM, an assertion checks that a
waiting AXI request is granted in the first free cycle of its half. The
testbench checks the AXI protocol again on the memory side, and
checks that every rising DONE or ERROR comes with its event and every event
with a rising flag.

The results of ``make test-unit_dma_s1``, ``test-unit_dma_s2`` and
``test-unit_dma_vl`` are listed in the following table. A rate is the number of
beats of one direction on the manager port divided by the cycles from its first
to its last beat. The least value of the three runs is given.

==========================================  ===============================================
Figure                                      Result
==========================================  ===============================================
AXI to VMEM with VMEM to AXI at once        1.000 beats a cycle each way, 2,048 beats
AXI to DMEM with DMEM to AXI at once,       1.000 beats a cycle each way, 512 beats
different halves
AXI to DMEM with DMEM to AXI at once,       0.996 beats a cycle in total, DMEM to AXI at
one half                                    0.510
AXI bursts in flight, long latency          16
==========================================  ===============================================

The credit share case moves 16 bursts from AXI to AXI and 64 bursts on each
one-sided channel. The bench checks that the channel from AXI to AXI ends
first, that the holder is never left fitting for 16 cycles, and that no
other channel has more than two bursts taken between two bursts of the channel
from AXI to AXI. The results of ``make test-unit_dma_s1``, ``test-unit_dma_s2``
and ``test-unit_dma_vl`` are listed in the following table.

==========================================  ===============================================
Figure                                      Result
==========================================  ===============================================
end of the channel from AXI to AXI          663 to 714 cycles after the starts
end of the one-sided channels               3,354 to 4,634 cycles after the starts
bursts of one channel between two of the    at most 1
channel from AXI to AXI
==========================================  ===============================================

The class share case moves 16 bursts from AXI to AXI on channel 7, 64 from AXI
to the VMEM on channel 1 and 512 one-beat bursts inside the DMEM on channel 0.
The bench checks that channel 1 has at most one burst taken between two of
channel 7 and that the last burst of channel 7 is taken before that of channel
1. Its results in the same three runs are listed in the following table.

==========================================  ===============================================
Figure                                      Result
==========================================  ===============================================
last burst of channel 7 taken               363 to 417 cycles after the starts
last burst of channel 1 taken               1,279 to 1,376 cycles after the starts
bursts of channel 1 between two of          at most 1
channel 7
==========================================  ===============================================

In the one-half case AXI reads run ahead into the read buffer, so the rate of
that direction alone does not show the DMEM's share.

The program tests of the following table run the engine inside ``mvd_top``
beside an AXI memory that answers at once. The testbench memory counts the
longest run of cycles with a read beat and a write beat in every cycle (both)
and the longest run of cycles with any beat (any). A run of both longer than
the 256 beats that the read buffer holds is reached only if the DMEM serves a
line in each direction in every cycle. With the single DMA port that the DMEM
had before, ``dma_full_rate_dmem`` gives a run of both of 16 cycles.

==============================  ==================================  ========  ============  ==========
Test (``make sim TEST=...``)    Transfers                           Beats     Longest run   Required
==============================  ==================================  ========  ============  ==========
``dma_full_rate_vmem``          AXI to VMEM half 1, VMEM half 0     512 each  both 497      both 256
                                to AXI
``dma_full_rate_dmem``          AXI to DMEM half 1, DMEM half 0     640 each  both 617      both 512
                                to AXI
``dma_full_rate_dmem_swap``     AXI to DMEM half 0, DMEM half 1     640 each  both 617      both 512
                                to AXI
``dma_full_rate_dmem_shared``   AXI to DMEM and DMEM to AXI, both   320 each  any 321       any 256
                                in half 0
==============================  ==================================  ========  ============  ==========

The engine alone was synthesized at 425 MHz (2,353 ps) at the slow corner by
``make synth-unit UNIT=mvd_dma``, with 30 % of the period taken outside each
port. The result is listed in the following table.

==========================================  ===============================================
Figure                                      Result
==========================================  ===============================================
cells, registers                            46,747, 9,778
area, of which 16 RAM macros                10,615.5 um2, 4,036.1 um2
slack, with the estimate of the layout      +7 ps, met
slack, ideal clocks, before any repair      +34 ps
worst paths, with the estimate              CSR read data from the CSR write port, and the
                                            APB response (both port to port)
==========================================  ===============================================

Each channel computes the length, row end and frame end of its next burst one
cycle ahead and registers them, so the address steps start from flops. This
adds no cycle to the timing of section 7. Each source class of section 7.3
picks its candidate from registered state only (offers, credits and the hold),
because the buffer and queue levels are the same for every channel of a class.
The levels then only choose between the two candidates, and the conditions
that start a hold feed its register. Synthesis trades spare time for area,
so the reported slack stays small on every path.
