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
``mvd_dma_port``          port share, two         reader and writer on one memory port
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
first local address of the burst, so that both halves of a 64-byte VMEM line sit
in one row of the two banks. A VMEM line is then read or written in one access.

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
``o_dmem_req``           out  ``dmem_req_t``        DMEM line request
``i_dmem_grant``         in   1                     request taken this cycle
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

A channel offers its next burst in every cycle, and the scheduler takes the
first offering channel after the one last served whose burst fits: a free slot
in its source buffer, room in the queue of its source engine, and an AXI credit
for each AXI side. There are 16 credits. A credit is taken when the burst is
scheduled and returned with the last R beat or with the B response, so at most
16 AXI bursts are ever in flight.

5 Engines
=========

5.1 AXI Read
------------

Read addresses leave through a two-entry queue and the registered AR channel.
A read burst is issued only when its whole slot is reserved, so RREADY is high
in every cycle after reset. The R channel is registered at the port. Each AXI ID
keeps the queue of its own slots in issue order, so the beats of different IDs
may arrive interleaved and in any order. A burst whose slot has received its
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
for their grant. The reader and the writer share each memory port, taking turns
when both have a request. A request that was not granted is offered again
unchanged until its grant.

The DMA port of each memory is granted only in cycles that the core and its
delayed-store buffers leave idle, ahead of the AXI subordinate. The engine
never changes the core's timing.

5.4 Throughput
--------------

With free banks and an AXI memory that answers at once, the engine moves one
256-bit beat a cycle from AXI to the VMEM and at the same time one beat a cycle
from the VMEM to AXI, because line-aligned VMEM traffic needs one access per two
beats in each direction. The DMEM takes one line a cycle in total, so AXI to DMEM
and DMEM to AXI share one beat a cycle. The measured rates are given in section
9. Transfers from AXI to AXI and from a local memory to a local memory pass
through one buffer, whose read port the two sinks share, and rows shorter than
two beats give one burst per row.

6 Completion and Errors
=======================

6.1 Completion
--------------

A channel is BUSY from START until its last burst has completed. A burst to AXI
completes with its B response, and a burst to a local memory with the grant of
its last line write. When the last burst completes, the channel sets DONE, and
the done event pulses in the same cycle if CFG.DONE_IE is set. A program that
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
error. An error is kept ahead of STOP.

Every end with ERROR pulses the error event when CFG.ERR_IE is set, including
an invalid descriptor and a STOP. A STOP reaches only a busy channel, and a
STOP of a channel that has already ended has no effect.

6.3 Waiting for a Channel
-------------------------

A program learns that a channel has ended by reading its STATUS or SUMMARY, or
by taking interrupt line 29 or 30, and the SoC learns it from ``o_irq``. The
cycle in which a transfer ends depends on the memory cycles that the core
leaves idle and on the AXI latency, so a program waits in a loop or in a
handler and never for a fixed number of cycles. What each observation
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

7 Register Access
=================

The SU writes a register with ``csrw`` at commit and reads it with ``csrr``, and
the APB host writes and reads it in its access cycle. Rules that apply when the
two meet are given in the Meilen-VDSP Interface, section 4.1. A write of 1 to
CTRL.START starts an idle channel and clears DONE, ERROR and CAUSE. The channel
reads its descriptor from the next cycle, so a descriptor write in the same
cycle as START is used. While a channel is busy, writes to its descriptor
registers and to CTRL.START are ignored without an error.

8 Reset
=======

``i_rst_n`` clears every register and every control state of the engine and
ends every transfer. While it is low, RREADY, BREADY, ARVALID, AWVALID and
WVALID are held low, no VMEM or DMEM request is presented, and a CSR or APB
access in the first cycle after reset is taken. Line writes granted before the reset stay written, so a transfer cut by
reset can leave its destination partly written. Bursts in flight on the manager
port are abandoned, and the SoC resets its AXI interconnect with the core, so no
response of them arrives afterwards.

9 Verification
==============

The unit testbench ``tb_dma`` drives the engine through the CSR and APB ports
against a 256-bit AXI memory with random ready and valid delays on all five
channels, read and write responses picked at random across IDs, and SLVERR and
DECERR regions. The VMEM and DMEM ports are models with random grants, their
fixed read latencies and per-byte parity errors. Expected data come from a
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
random                             ten rounds of eight channels at once, random endpoints and
                                   strides, two timing settings
in flight                          long AXI latency, the limit of 16 reached
full rate                          AXI to VMEM and VMEM to AXI at once, beats per cycle
limits                             ACNT 0xFFE0 both ways, BCNT 65,535, CCNT 65,535
reset                              reset under traffic on eight channels, APB access in the first
                                   cycle after it, a transfer after it
=================================  ===========================================================

The concurrent assertions of the RTL check the AXI handshakes (valid held until
ready with a stable payload), the 4 KiB rule, the count of AXI bursts in flight,
requests held until their grant, buffer slot use and the queues. The testbench
checks the AXI protocol again on the memory side, and checks that every rising
DONE or ERROR comes with its event and every event with a rising flag.

The results of ``make test-unit_dma_s1``, ``test-unit_dma_s2`` and
``test-unit_dma_vl`` are listed in the following table.

==========================================  ===============================================
Figure                                      Result
==========================================  ===============================================
AXI to VMEM with VMEM to AXI at once        1.000 beats a cycle each way, 2,048 beats
AXI bursts in flight, long latency          16
==========================================  ===============================================

The engine alone was synthesized at 425 MHz (2,353 ps) at the slow corner by
``make synth-unit UNIT=mvd_dma``, with 30 % of the period taken outside each
port. The result is listed in the following table.

==========================================  ===============================================
Figure                                      Result
==========================================  ===============================================
cells, registers                            45,525, 9,687
area, of which 16 RAM macros                10,442.7 um2, 4,036.1 um2
slack, with the estimate of the layout      +11 ps, met
slack, ideal clocks, before any repair      -30 ps
worst paths                                 CSR read data from the CSR number (a port to
                                            port path), and the head of the local write
                                            queue to the VMEM request
==========================================  ===============================================

Synthesis trades spare time for area, so the reported slack stays small on
every path. The ideal-clock figure must be watched in layout.
