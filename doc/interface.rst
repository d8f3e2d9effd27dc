=================================
Meilen-VDSP Interface
=================================

1 Top-Level Ports
=================

``mvd_top`` has one clock, one synchronous active-low reset, an APB4
subordinate for control, a 64-bit AXI4 subordinate into the core memories and a
256-bit AXI4 manager for the DMA. Every input is sampled and every output
changes on the rising edge of ``i_clk``. Every output is 0 or 1 in every cycle
after the first rising edge of ``i_clk`` with ``i_rst_n`` low, including the
payload of a channel whose valid is low, which carries no meaning. The
exceptions are listed in the following table. They depend on memory bytes, and
a byte that has not been written since power-up has an undefined value and
undefined parity, which the simulation models of the RAMs give as unknown.

==================  ==============================================================
Output              Undefined for memory bytes never written
==================  ==============================================================
``o_s_rdata``       in a cycle with ``o_s_rvalid`` high, and zero while it is low
``o_s_rresp``       SLVERR or OKAY on a VMEM read beat that covers a byte never
                    written
``o_m_wdata``       from the first cycle with ``o_m_wvalid`` high after reset, in
                    that beat and while the W register keeps it
==================  ==============================================================

The parameter ``LANES`` is 16 in the product.

1.1 Clock, Reset and Status
---------------------------

The system ports are listed in the following table.

==============  =====  =====  ===============================================  ==================
Port            Dir    Width  Description                                      Timing
==============  =====  =====  ===============================================  ==================
``i_clk``       in     1      core clock                                       425 MHz
``i_rst_n``     in     1      synchronous reset, active low                    sampled
``i_sys_time``  in     64     system time for the triggers                     sampled
``i_irq``       in     32     interrupt lines, rising edge sets pending        sampled
``o_halted``    out    1      core halted, every operation landed              registered
``o_irq``       out    1      interrupt request of the DMA and TIU             registered
==============  =====  =====  ===============================================  ==================

1.2 APB Subordinate
-------------------

The APB4 ports are listed in the following table. The port has zero wait
states.

==============  =====  =====  ===============================================  ==================
Port            Dir    Width  Description                                      Timing
==============  =====  =====  ===============================================  ==================
``i_psel``      in     1      select                                           sampled
``i_penable``   in     1      access phase                                     sampled
``i_pwrite``    in     1      write                                            sampled
``i_paddr``     in     12     byte address, bits [1:0] ignored                 sampled
``i_pwdata``    in     32     write data                                       sampled
``i_pstrb``     in     4      write byte strobes                               sampled
``i_pprot``     in     3      protection, ignored                              sampled
``o_prdata``    out    32     read data, zero outside a read access            combinational
``o_pready``    out    1      ready, low while ``i_rst_n`` is low              from ``i_rst_n``
``o_pslverr``   out    1      error, asserted only in an access phase          combinational
==============  =====  =====  ===============================================  ==================

1.3 AXI Subordinate
-------------------

The 64-bit AXI4 subordinate ports are listed in the following table. IDs are
4 bits wide. The ready outputs come from buffer fill levels and are forced low
while ``i_rst_n`` is low, and the response channels are driven from registers.

==================  =====  =====  ===========================================  ==================
Port                Dir    Width  Description                                  Timing
==================  =====  =====  ===========================================  ==================
``i_s_awid``        in     4      write burst ID                               sampled
``i_s_awaddr``      in     32     write burst byte address                     sampled
``i_s_awlen``       in     8      beats minus one                              sampled
``i_s_awsize``      in     3      bytes per beat, log2                         sampled
``i_s_awburst``     in     2      burst type                                   sampled
``i_s_awvalid``     in     1      write address valid                          sampled
``o_s_awready``     out    1      write address ready                          registered
``i_s_wdata``       in     64     write data                                   sampled
``i_s_wstrb``       in     8      write byte strobes                           sampled
``i_s_wlast``       in     1      last beat of the burst                       sampled
``i_s_wvalid``      in     1      write data valid                             sampled
``o_s_wready``      out    1      write data ready                             registered
``o_s_bid``         out    4      write response ID                            registered
``o_s_bresp``       out    2      write response                               registered
``o_s_bvalid``      out    1      write response valid                         registered
``i_s_bready``      in     1      write response ready                         sampled
``i_s_arid``        in     4      read burst ID                                sampled
``i_s_araddr``      in     32     read burst byte address                      sampled
``i_s_arlen``       in     8      beats minus one                              sampled
``i_s_arsize``      in     3      bytes per beat, log2                         sampled
``i_s_arburst``     in     2      burst type                                   sampled
``i_s_arvalid``     in     1      read address valid                           sampled
``o_s_arready``     out    1      read address ready                           registered
``o_s_rid``         out    4      read data ID                                 registered
``o_s_rdata``       out    64     read data                                    registered
``o_s_rresp``       out    2      read response                                registered
``o_s_rlast``       out    1      last beat of the burst                       registered
``o_s_rvalid``      out    1      read data valid                              registered
``i_s_rready``      in     1      read data ready                              sampled
==================  =====  =====  ===========================================  ==================

1.4 AXI Manager
---------------

The 256-bit AXI4 manager belongs to the DMA. Its ports are listed in the
following table. IDs are 4 bits wide, and DMA channel *n* uses ID *n* for reads
and writes. Every burst is INCR with 32-byte beats (size 5), 1 to 16 beats long,
and never crosses a 4 KiB boundary. Every write beat has all strobes set. At
most 16 bursts are in flight, counting a read from its address handshake to
its last R beat and a write from its address handshake to its B response.
Responses of different IDs may return in any order and R beats of different
IDs may interleave. ``o_m_rready`` and ``o_m_bready`` are high in every cycle
from the second cycle after reset, and all valid and ready outputs are low while
``i_rst_n`` is low.

==================  =====  =====  ===========================================  ==================
Port                Dir    Width  Description                                  Timing
==================  =====  =====  ===========================================  ==================
``o_m_awid``        out    4      write burst ID                               registered
``o_m_awaddr``      out    32     write burst byte address                     registered
``o_m_awlen``       out    8      beats minus one                              registered
``o_m_awsize``      out    3      bytes per beat, log2                         registered
``o_m_awburst``     out    2      burst type                                   registered
``o_m_awvalid``     out    1      write address valid                          registered
``i_m_awready``     in     1      write address ready                          sampled
``o_m_wdata``       out    256    write data                                   registered
``o_m_wstrb``       out    32     write byte strobes                           registered
``o_m_wlast``       out    1      last beat of the burst                       registered
``o_m_wvalid``      out    1      write data valid                             registered
``i_m_wready``      in     1      write data ready                             sampled
``i_m_bid``         in     4      write response ID                            sampled
``i_m_bresp``       in     2      write response                               sampled
``i_m_bvalid``      in     1      write response valid                         sampled
``o_m_bready``      out    1      write response ready                         registered
``o_m_arid``        out    4      read burst ID                                registered
``o_m_araddr``      out    32     read burst byte address                      registered
``o_m_arlen``       out    8      beats minus one                              registered
``o_m_arsize``      out    3      bytes per beat, log2                         registered
``o_m_arburst``     out    2      burst type                                   registered
``o_m_arvalid``     out    1      read address valid                           registered
``i_m_arready``     in     1      read address ready                           sampled
``i_m_rid``         in     4      read data ID                                 sampled
``i_m_rdata``       in     256    read data                                    sampled
``i_m_rresp``       in     2      read response                                sampled
``i_m_rlast``       in     1      last beat of the burst                       sampled
``i_m_rvalid``      in     1      read data valid                              sampled
``o_m_rready``      out    1      read data ready                              registered
==================  =====  =====  ===========================================  ==================

1.5 Trace Port
--------------

The trace encoder drives a 32-bit AMBA ATB manager, whose byte stream is
specified in the Meilen-VDSP Instruction Trace datasheet. Its ports are listed
in the following table.

==============  =====  =====  ===============================================  ==================
Port            Dir    Width  Description                                      Timing
==============  =====  =====  ===============================================  ==================
``o_atdata``    out    32     trace bytes, the oldest in bits [7:0]            registered
``o_atbytes``   out    2      valid bytes less one, from byte 0 up             registered
``o_atid``      out    7      ATB ID, TRC_ATID when the transfer was loaded    registered
``o_atvalid``   out    1      transfer valid                                   registered
``i_atready``   in     1      sink ready                                       sampled
``i_afvalid``   in     1      flush request, held until ``o_afready``          sampled
``o_afready``   out    1      flush done, one cycle                            registered
==============  =====  =====  ===============================================  ==================

A transfer is made in every cycle in which ``o_atvalid`` and ``i_atready`` are
both high. ``o_atvalid`` stays high with ``o_atdata``, ``o_atbytes`` and
``o_atid`` unchanged until the transfer is made. Bits of ``o_atdata`` above the
valid bytes are 0. A flush waits for every byte written before the request and
the FLUSH packet that the request writes, or after a dropped cycle for the next
cycle that writes an OVERFLOW (Instruction Trace datasheet, sections 7.3 and
7.4). ``o_afready`` is high for one cycle, 2 cycles after the transfer of the
last byte that the flush waits for, and no earlier than 5 cycles after the
cycle in which the request is taken.
``i_afvalid`` is taken as a new request from the cycle after ``o_afready``.
While ``i_rst_n`` is low, ``o_atvalid`` and ``o_afready`` are low, every other
output is 0, and ``i_atready`` and ``i_afvalid`` are ignored, so no transfer is
started or accepted.

2 APB Registers
===============

2.1 Transfers
-------------

Every transfer completes in its first access cycle. A write takes effect at the
end of that cycle, and a read returns the value that the register holds during
it. Writes honour ``i_pstrb`` per byte, and writes to read-only registers or
read-only fields are ignored without an error. ``o_pslverr`` is asserted for an
unused offset, and such a transfer has no effect. The decoded windows are listed
in the following table.

=================  ==========================  =================================
Offsets            Window                      Response
=================  ==========================  =================================
0x000 to 0x028     control group               OKAY
0x02C to 0x03F     unused                      ``o_pslverr``
0x040 to 0x070     debug group                 OKAY, ``o_pslverr`` for a
                                               reserved word
0x074 to 0x3FF     unused                      ``o_pslverr``
0x400 to 0x7FF     DMA registers               from the DMA, ``o_pslverr`` for a
                                               reserved word
0x800 to 0x8FF     interrupt and trigger       from the TIU, ``o_pslverr`` for a
                   registers                   reserved word
0x900 to 0x93F     debug counters              from the counters, ``o_pslverr``
                                               for a reserved word
0x940 to 0x9FF     unused                      ``o_pslverr``
0xA00 to 0xA1F     trace registers             from the trace encoder,
                                               ``o_pslverr`` for a reserved word
0xA20 to 0xFFF     unused                      ``o_pslverr``
=================  ==========================  =================================

The control block forwards an access phase inside the DMA, TIU, counter or trace window
to its unit as an ``apb_win_req_t``, with the byte offset from the window base, and the
unit answers with read data and error in the same cycle. A window transfer
therefore has the timing of a control register transfer. The CSR window of the
same unit reaches the same registers: CSR number 0x100 + *n* is APB offset
0x400 + 4 *n*, CSR number 0x200 + *n* is APB offset 0x800 + 4 *n*, and CSR
number 0x300 + *n* is APB offset 0x900 + 4 *n*. A ``csrr`` of a reserved word
reads 0.

2.2 Register Map
----------------

The control group is listed in the following table. The ID value and field
positions are those of the Meilen-VDSP Memory Map, section 6.

=======  ==============  ====  ============  ======================================
Offset   Name            Acc   Reset         Content
=======  ==============  ====  ============  ======================================
0x000    ID              RO    0x4D56_4401   core identification
0x004    CTRL            RW    0x0000_0008   run, halt and trap control
0x008    STATUS          RO    0x0000_0001   core state
0x00C    TRAP_CAUSE      RO    0x0000_0000   [4:0] cause of the last trap
0x010    TRAP_PC         RO    0x0000_0000   [10:0] PC of the last faulting packet
0x014    START_PC        RW    0x0000_0000   [10:0] PC used by RUN
0x018    CYCLE_LO        RO    0x0000_0000   cycle counter [31:0]
0x01C    CYCLE_HI        RO    0x0000_0000   cycle counter [63:32], see 2.4
0x020    TRAP_TVAL       RO    0x0000_0000   faulting address of the last trap
0x024    PARITY_INJECT   RW    0x0000_0000   VMEM byte lanes 0 to 31
0x028    PARITY_INJ_HI   RW    0x0000_0000   VMEM byte lanes 32 to 63
=======  ==============  ====  ============  ======================================

The fields of CTRL are listed in the following table.

=====  ==========  ====  =====  =======================================================
Bit    Field       Acc   Reset  Description
=====  ==========  ====  =====  =======================================================
0      RUN         RW    0      write 1 to start at START_PC, reads as STATUS.RUNNING
1      HALT        WO    0      write 1 to request a halt, reads 0
2      STEP        WO    0      write 1 while halted to step, reads 0
3      TRAP_HALT   RW    1      a trap halts the core instead of entering the handler
31:4   --          --    0      reserved
=====  ==========  ====  =====  =======================================================

The fields of STATUS are listed in the following table.

=====  ==========  =====  ==============================================================
Bit    Field       Reset  Description
=====  ==========  =====  ==============================================================
0      HALTED      1      the level of ``o_halted``
1      RUNNING     0      1 while ``o_halted`` is low
2      TRAPPED     0      a trap halted the core, cleared by a RUN write
3      MODE        0      1 in loose coupling
4      SEQ_BUSY    0      the sequencer runs a kernel
31:5   --          0      reserved
=====  ==========  =====  ==============================================================

2.3 Run and Halt
----------------

A write of 1 to CTRL.RUN whose access cycle is *E* reaches the front end as a
one-cycle request in cycle *E* + 1, and the first packet issues in cycle
*E* + 3. RUN and STEP take effect only when STATUS.HALTED reads 1 in *E*, and
HALT only when it reads 0 in *E*. Any other write of these bits has no effect. A
write with RUN and STEP set is a RUN, and HALT written together with RUN or STEP
while the core is halted is ignored. TRAP_HALT takes the value written with
any of them, and RUN and STEP clear STATUS.TRAPPED.

RUN releases both streams together. The SU's first packet and, when the
sequencer was stopped inside a kernel, the kernel's next packet can both issue
from cycle *E* + 3, and neither issues earlier. A halt boundary keeps the state
of the sequencer, so RUN resumes a kernel where it stopped. An interrupt that is
pending and enabled, with IE set, when RUN or STEP reaches the front end is
taken as if its line had risen in *E* + 1, so its window blocks issue from
*E* + 2 and the handler's first packet issues in *E* + 7. STEP starts the core
as RUN does and raises a debug halt request in the cycle after the first cycle
in which a packet issues. HALT stops the core at the next packet boundary, and
``o_halted`` follows once every operation in flight has landed. Section 2.8
gives the timing of every debug halt.

Issue counts as blocked from a halt boundary until *E* + 2 of the next RUN or
STEP. In that time no packet issues and no trap is raised, a trigger entry that
falls due is late, and the prefetch engine goes on copying.

When the core halts, START_PC is loaded with the next unissued SU PC, or, after
a trap with TRAP_HALT, with the PC that the trap reports, which is its EPC
(Meilen-VDSP Coupling Control, section 6.2). A later RUN resumes there. A trap loads TRAP_CAUSE, TRAP_PC
and TRAP_TVAL whatever the value of TRAP_HALT, and sets STATUS.TRAPPED only
when TRAP_HALT is 1.

PARITY_INJECT and PARITY_INJ_HI drive the VMEM directly. Bit *n* stands for
byte column *n* of a VMEM line. While it is set, every write to that column
stores inverted parity, so a later read of the byte reports a parity error.

2.4 Cycle Counter
-----------------

The cycle counter is cleared by reset and counts every cycle. A read of
CYCLE_LO copies the upper half into a shadow register, and CYCLE_HI returns the
shadow. Reading CYCLE_LO and then CYCLE_HI therefore gives one consistent
64-bit value. CYCLE_HI read without a preceding CYCLE_LO read returns the upper
half captured by the last CYCLE_LO read.

2.5 Interrupt and Trigger Registers
-----------------------------------

The registers of the TIU are listed in the following table with their APB
offset and CSR number. Every register resets to 0, and the words of the window
that the table does not list are reserved. The behaviour behind them is given
in the Meilen-VDSP Trigger and Interrupt Unit datasheet.

=======  ======  ===============  ====  ==============================================
Offset   CSR     Name             Acc   Content
=======  ======  ===============  ====  ==============================================
0x800    0x200   IRQ_PENDING      W1C   pending bit of each line
0x804    0x201   IRQ_ENABLE       RW    enable of each line
0x808    0x202   IRQ_SET          WO    write 1 to set a pending bit, reads 0
0x80C    0x203   IRQ_NEXT         RO    [4:0] enabled pending line of highest
                                        priority, [31] such a line exists
0x810    0x204   IRQ_OUT_EN       RW    [31:29] enables of lines 29 to 31 on
                                        ``o_irq``, other bits read 0
0x814    0x205   IRQ_LINES        RO    ``i_irq`` as sampled in the previous cycle
0x820    0x208   TRIG_ARMED       RO    [7:0] armed entries
0x824    0x209   TRIG_ARM         WO    [7:0] write 1 to arm an entry, reads 0
0x828    0x20A   TRIG_DISARM      WO    [7:0] write 1 to disarm an entry, reads 0
0x82C    0x20B   TRIG_LATE        W1C   [7:0] entries with a late event
0x840    0x210   TRIG_TIME_LO0    RW    time of entry 0 [31:0]
0x844    0x211   TRIG_TIME_HI0    RW    time of entry 0 [63:32]
0x848    0x212   TRIG_DESC0       RW    [17:0] kernel of entry 0, start packet
                                        [17:7] and count [6:0]
0x8C0    0x230   TRIG_LATE_LO0    RO    time of entry 0 at its last late event [31:0]
0x8C4    0x231   TRIG_LATE_HI0    RO    the same, [63:32]
=======  ======  ===============  ====  ==============================================

Entry *e* has TRIG_TIME_LO at 0x840 + 0x10 *e* (CSR 0x210 + 4 *e*), TRIG_TIME_HI
and TRIG_DESC in the two words after it, and TRIG_LATE_LO at 0x8C0 + 8 *e* (CSR
0x230 + 2 *e*) with TRIG_LATE_HI in the word after it. Writes to TRIG_TIME_LO,
TRIG_TIME_HI and TRIG_DESC of an armed entry are ignored, and so is a TRIG_ARM
bit of an armed entry. A TRIG_DISARM bit wins over a TRIG_ARM bit for the same
entry in one cycle. The header ``include/mvd_regs.h`` gives every offset and
number of this table.

2.6 Debug Counters
------------------

The debug counters are listed in the following table. Every counter is 32 bits
wide except the cycle count, wraps at its width, and is read-only. Each event is
counted at the end of the cycle after it, because the events are registered on
entry to the unit.

=======  ======  ================  ====  =============================================
Offset   CSR     Name              Acc   Content
=======  ======  ================  ====  =============================================
0x900    0x300   CNT_CTRL          RW    [0] RUN (reset 1), [1] CLEAR (write 1 clears
                                         every counter, reads 0)
0x908    0x302   CNT_CYCLE_LO      RO    cycles counted while RUN is set [31:0]
0x90C    0x303   CNT_CYCLE_HI      RO    the same, [63:32]
0x910    0x304   CNT_ISSUE_SU      RO    packets issued by the SU
0x914    0x305   CNT_ISSUE_SEQ     RO    packets issued by the sequencer
0x918    0x306   CNT_HOLD_WAIT     RO    SU cycles held by ``wait``
0x91C    0x307   CNT_HOLD_START    RO    SU cycles held by ``start_l``
0x920    0x308   CNT_HOLD_PUSH     RO    SU cycles held by a push to a full queue
0x924    0x309   CNT_HOLD_DEBUG    RO    cycles with the core halted (``o_halted``)
0x928    0x30A   CNT_HOLD_POP      RO    sequencer cycles held by an empty pop
0x92C    0x30B   CNT_HOLD_REFILL   RO    sequencer cycles held by a prefetch after
                                         ``rti``
0x930    0x30C   CNT_LATE_TRIG     RO    late trigger events
0x934    0x30D   CNT_DMA_BEATS     RO    256-bit beats moved by the DMA on the AXI
                                         manager port, reads and writes
=======  ======  ================  ====  =============================================

A CLEAR and a RUN value written together take effect together. An event of
cycle *t* is counted at the end of *t* + 1 when RUN is 1 in *t* + 1, and a CLEAR
that takes effect at the end of *t* + 1 wins, so that event is lost. CNT_CYCLE
counts cycle *t* at the end of *t* when RUN is 1 in *t*, and a RUN value written
in *t* applies from *t* + 1. Every issue is counted, also that of a packet that a
later trap cancels, and CNT_LATE_TRIG adds every late event of the cycle.

A hold of ``wait``, ``start_l``, a full push or an empty pop is counted only in a
cycle in which trap control does not block issue and neither stream reports a
decode trap, so the cycle that raises COUPLING is a hold of neither stream. CNT_HOLD_REFILL
counts the cycles in which a resumed kernel waits for its copy (Meilen-VDSP
Coupling Control datasheet, section 3.5), so a kernel that is resident in the
cycle after its ``rti`` counts none. After a RUN or STEP written in
cycle *E*, ``o_halted`` is high up to *E* + 1 and low from *E* + 2.

The counters meet 425 MHz with 360 ps of slack in
``make synth-unit UNIT=mvd_counters`` (2,253 cells, 399 registers).

2.7 DMA Registers
-----------------

The DMA window 0x400 to 0x7FF holds one block of 0x40 bytes for each channel
*n* at 0x400 + 0x40 x *n*, and SUMMARY at 0x600. The same registers are CSRs
0x100 to 0x1FF, where CSR 0x100 + *k* is APB 0x400 + 4 x *k*. An access to
another offset of the window answers ``o_pslverr`` and has no effect, and a
``csrr`` of it returns 0. Every register resets to 0. The registers of channel
*n* are listed in the following table, with offsets from the channel's block.

=======  ============  ====  =============================================================
Offset   Name          Acc   Content
=======  ============  ====  =============================================================
0x00     SRC           RW    source byte address
0x04     DST           RW    destination byte address
0x08     ACNT          RW    [15:0] bytes per row
0x0C     BCNT          RW    [15:0] rows per frame
0x10     CCNT          RW    [15:0] frames
0x14     SRC_BSTRIDE   RW    source row stride, two's complement
0x18     DST_BSTRIDE   RW    destination row stride, two's complement
0x1C     SRC_CSTRIDE   RW    source frame stride, two's complement
0x20     DST_CSTRIDE   RW    destination frame stride, two's complement
0x24     CFG           RW    [1:0] SRC_EP, [3:2] DST_EP, [4] DONE_IE, [5] ERR_IE
0x28     CTRL          RW    [0] START, [1] STOP
0x2C     STATUS        RW    [0] BUSY, [1] DONE, [2] ERROR, [6:4] CAUSE
=======  ============  ====  =============================================================

Row *r* of frame *f* starts at SRC + *f* x SRC_CSTRIDE + *r* x SRC_BSTRIDE and
DST + *f* x DST_CSTRIDE + *r* x DST_BSTRIDE. An endpoint code is 0 for AXI, 1
for the VMEM (address bits [17:0]) and 2 for the DMEM (address bits [15:0]).
SRC, DST, ACNT and the strides must be multiples of 32, ACNT at most 0xFFE0,
and ACNT, BCNT and CCNT must not be 0. The bits of CTRL and STATUS are listed
in the following table.

=================  =====  ======================================================================
Field              Acc    Description
=================  =====  ======================================================================
CTRL.START         W1     1 starts an idle channel and clears DONE, ERROR and CAUSE, reads BUSY
CTRL.STOP          W1     1 stops a busy channel, which ends with ERROR and cause 5; reads 0
STATUS.BUSY        RO     the channel runs a transfer, from the cycle after START
STATUS.DONE        W1C    the last transfer ended without an error
STATUS.ERROR       W1C    the last transfer ended with an error, clearing it also clears CAUSE
STATUS.CAUSE       RO     1 SLVERR, 2 DECERR, 3 VMEM parity, 4 invalid descriptor, 5 stopped
=================  =====  ======================================================================

SUMMARY at 0x600 is read-only and holds BUSY in [7:0], DONE in [15:8] and
ERROR in [23:16], bit *n* for channel *n*. DONE and ERROR are set after the last
burst of the transfer has completed, which for an AXI destination is its B
response and for a local destination the grant of its last line write. The
done event (interrupt line 29) pulses in the cycle in which DONE reads 1 for
the first time if CFG.DONE_IE is set, and the error event (line 30) likewise
for ERROR and CFG.ERR_IE. The cycle in which a transfer ends depends on the
memory cycles that the core leaves free and on the AXI latency, and the
Meilen-VDSP DMA Engine datasheet, section 7, gives it from those inputs. A
program cannot know them, so it relies only on the final contents of the
destination, the final STATUS and the rule that data are in place once DONE
reads 1.

2.8 Debug Registers
-------------------

The debug group holds four breakpoints, two watchpoints and the cause of the
last debug halt. Every register resets to 0, and a write takes effect from the
cycle after its access cycle. The registers are listed in the following table.
The words 0x05C and 0x06C are reserved.

=======  ==============  ====  ==============================================================
Offset   Name            Acc   Content
=======  ==============  ====  ==============================================================
0x040    BP0             RW    [10:0] ADDR, [16] KERNEL, [31] EN
0x044    BP1             RW    the same for breakpoint 1
0x048    BP2             RW    the same for breakpoint 2
0x04C    BP3             RW    the same for breakpoint 3
0x050    WP_LO0          RW    [17:0] first byte address of watchpoint 0
0x054    WP_HI0          RW    [17:0] last byte address of watchpoint 0
0x058    WP_CFG0         RW    [0] READ, [1] WRITE, [2] VMEM
0x060    WP_LO1          RW    [17:0] first byte address of watchpoint 1
0x064    WP_HI1          RW    [17:0] last byte address of watchpoint 1
0x068    WP_CFG1         RW    [0] READ, [1] WRITE, [2] VMEM
0x070    DBG_CAUSE       RO    [3:0] BP hit, [5:4] WP hit, [8] STEP, [9] HALT
=======  ==============  ====  ==============================================================

A debug halt request has the timing of a CTRL.HALT request that reaches the
front end in the same cycle *H*. Issue is blocked from *H*, the boundary is
taken at the end of *H* + 2, and ``o_halted`` rises in *H* + 6 (Meilen-VDSP Front
End, section 4.1). The sources of debug halt requests are listed in the
following table.

==============================  ===================================================
Source                          Request cycle *H*
==============================  ===================================================
CTRL.HALT written in *E*        *E* + 1
CTRL.STEP written in *E*        the cycle after the first cycle in which a packet
                                issues, which is *E* + 4 when the SU's packet
                                issues in *E* + 3
breakpoint                      the cycle in which the matching packet is next to
                                issue in its stream
watchpoint                      *t* + 3 for a matching packet issued in *t*
==============================  ===================================================

**Meeting other boundaries.** A debug request raised while the window of a
``halt`` operation or of another debug request is open joins that boundary, so
the first boundary stands and the later request only sets its DBG_CAUSE bit. A
HALT, STEP or watchpoint request raised during an interrupt window turns that
window into a debug halt with the same boundary. ``o_irq_ack`` is then not
raised, and the line stays pending. No interrupt is taken during a debug window
or while the core is stopping or halted. A HALT, STEP or watchpoint request
raised during the window of a decode trap, or whose window a precise trap
closes, is raised again in the cycle after the trap is taken. The core then
halts at the first packet of the handler without issuing it, or, with
TRAP_HALT set, halts with the trap. A breakpoint request in that case is
dropped. A HALT that reaches the front end after a boundary has been
taken, while the core is stopping, has no effect and sets no bit.

**Breakpoints.** A breakpoint with EN set and KERNEL clear matches the SU packet
at packet address ADDR, and one with KERNEL set matches the kernel packet at
IMEM packet address ADDR. An SU packet is next to issue in every cycle in which
the dispatch holds it by ``wait``, ``start_l`` or a full queue, or would issue
it but for a block. A kernel packet is next to issue in every cycle in which the
sequencer holds it on an empty pop, or would issue it but for a block. The first
packet of a kernel and the resume packet after ``rti`` are therefore next to
issue from the cycle in which they are due, which for a first packet is 2
cycles after the ``start_l`` issues or the trigger claims the kernel
(Meilen-VDSP Coupling Control datasheet, sections 2.2, 6.3 and 7). After RUN
or STEP the kernel packet at which the sequencer
stopped is next to issue from *E* + 2, in which it is blocked, and the SU's
first packet from *E* + 3. A breakpoint matches in every cycle in which the core runs and no window
opened in an earlier cycle is open. It takes precedence over an interrupt
request of the same cycle, which stays pending, and its packet does not issue,
so the packet raises no decode trap. When the core halts, START_PC holds the SU
packet that is next to issue, and the sequencer keeps the kernel's next packet.

After a breakpoint has matched the next packet of a stream, no breakpoint
matches in that stream again until the stream issues a packet or a trap or
interrupt entry is taken. For the SU a write of START_PC ends this as well, and
for the sequencer the end or suspension of its kernel. RUN therefore resumes
past the breakpoint that halted the core, and a breakpoint of the other stream
that was not reported halts it again. A breakpoint on the first packet of a
triggered kernel cancels the start, and the entry is late (Meilen-VDSP
Coupling Control datasheet, section 7).

**Watchpoints.** A watchpoint with READ or WRITE set compares the core's own
accesses: with VMEM clear, the DMEM loads and stores of the SU, whose address
is taken as an 18-bit value with bits [17:16] zero, and with VMEM set, the
vector loads and stores of either stream, including ``vld.m`` and ``vst.m``. An
access matches when one of its bytes lies between WP_LO and WP_HI inclusive,
with READ set for a load and WRITE set for a store, compared with the register
values of cycle *t* + 2. The bytes of a vector access are those that the
Meilen-VDSP Instruction Set gives, from EA to EA + size - 1 with the wrap inside
the half, whatever its predicate. A scalar load or store whose predicate is
false is no access and never matches, and neither is one that is misaligned or
outside the DMEM, because it is never performed (its DMEM_ALIGN or DMEM_RANGE
trap is the only effect). A packet cancelled by a precise trap,
its own or an older one (Meilen-VDSP Coupling Control, section 6.2), raises no
request. A match of a packet that a precise trap of its own issue cycle cancels
still blocks issue in *t* + 3, the cycle in which that trap is reported, and
raises no request and sets no DBG_CAUSE bit. Packets issued in *t* + 1 and *t* + 2 complete unless they are held or
blocked, so the core halts a fixed number of cycles after the matching packet
issues. DMA and AXI subordinate accesses are never compared.

**Cause.** DBG_CAUSE sets the bit of each request at the end of the cycle in
which the request is raised, so the bit reads 1 from the next cycle. A breakpoint
sets its BP bit for every match, also for one that a trap drops. A RUN or STEP
write that takes effect clears DBG_CAUSE at the end of its access cycle, and a
write without effect leaves it. A ``halt`` operation and a trap with TRAP_HALT
set no bit.

**Steps in each mode.** In tight mode a step issues one SU packet. In loose
mode it issues the SU packet and the kernel's next packet together, unless one
of them is held in that cycle, in which case the step issues only the other. A
step that meets a pending interrupt issues the first packet of the handler, and
so does a step whose packet has a decode trap, because that packet does not
issue. A step whose packet takes a precise trap halts at the first packet of the
handler without issuing it, or with the trap when TRAP_HALT is set. A step lasts
while both streams are held, for example by a push to a full queue while a
trigger entry is armed, and a HALT write ends it. A halt, a step and a
breakpoint inside a handler behave as outside, and RUN returns to the handler.

2.9 Trace Registers
-------------------

The trace registers are listed in the following table. They have no CSR
numbers, so only the APB reaches them. The words 0xA10 to 0xA1F are reserved.

=======  ==========  ====  ============  ==========================================
Offset   Name        Acc   Reset         Content
=======  ==========  ====  ============  ==========================================
0xA00    TRC_CTRL    RW    0x0000_0000   [0] EN, [1] SU_EN, [2] K_EN, [3] TS_EN
0xA04    TRC_SYNC    RW    0x0000_0400   [15:0] PERIOD, bytes between syncs, 0
                                         for none
0xA08    TRC_ATID    RW    0x0000_0001   [6:0] ATB ID
0xA0C    TRC_STATUS  RO    0x0001_0000   [15:0] OVERFLOWS, [16] EMPTY,
                                         [17] OVERFLOW
=======  ==========  ====  ============  ==========================================

Setting EN starts a trace with a SYNC and clears OVERFLOWS, and clearing it ends
the trace with an END packet. OVERFLOWS counts the overflow events of the trace
and stops at 0xFFFF. EMPTY is 1 when the encoder holds no byte and no open atom,
and OVERFLOW while the encoder drops cycles after an overflow. A write to
TRC_STATUS is ignored without an error. A write to TRC_SYNC takes effect from
the next cycle (for the periodic request, from the events of its own cycle). A
write to TRC_ATID is taken only while EN is clear and EMPTY is set, so that no
packet leaves under two IDs, and is ignored otherwise.

3 AXI Subordinate
=================

3.1 Bursts
----------

The subordinate accepts the three burst types of AXI4 with 1, 2, 4 or 8 bytes
per beat. Their beat addresses are listed in the following table, where *A* is
the burst's address, *S* the beat size in bytes and *N* the number of beats.

=====  ============  ===========================================================
Type   Beats *N*     Address of beat *k* > 0
=====  ============  ===========================================================
FIXED  1 to 16       *A*, so every beat uses the byte lanes of the first
INCR   1 to 256      *A* rounded down to a multiple of *S*, plus *k* x *S*
WRAP   2, 4, 8, 16   *A* + *k* x *S*, wrapped inside the aligned block of
                     *N* x *S* bytes that holds *A*
=====  ============  ===========================================================

The first beat of a FIXED or INCR burst may be unaligned, and a WRAP burst
must start at a multiple of *S*. A WRAP burst of eight 8-byte beats is the
line fill of a 64-byte cache line, which starts with the requested word. A
narrow or unaligned beat moves the bytes of its active byte lanes, from *A* to
the end of its *S*-byte container. Write strobes outside the active lanes are
ignored, and read data outside the active lanes holds the other bytes of the
aligned 8-byte word. The beats of a FIXED write are applied in order, so the
last beat that enables a byte gives its value. The subordinate counts the beats
of a write burst itself. The manager must still drive ``i_s_wlast`` correctly.

A whole burst is checked when it starts, against the AXI subordinate map of the
Meilen-VDSP Memory Map, section 3. A burst that fails the check gets one error
response for all its beats, and none of its beats reaches a memory. An INCR
burst is checked at its first and last byte. FIXED and WRAP bursts stay inside
an aligned block of at most 128 bytes, which never crosses a region boundary,
so they are checked at their first byte, and so is a burst of the reserved type.
For the region check a beat size above 8 bytes counts as 8 bytes. The checks
and their responses are listed in the following table in order of priority.

=====================================================  ========  =====================
Condition                                              Response  Read data
=====================================================  ========  =====================
first or last byte outside every region                DECERR    zero
first and last byte in different regions               DECERR    zero
reserved burst type (3)                                SLVERR    zero
FIXED burst of more than 16 beats                      SLVERR    zero
WRAP burst of other than 2, 4, 8 or 16 beats, or with  SLVERR    zero
an address that is not a multiple of the beat size
beat size above 8 bytes                                SLVERR    zero
template region while the template memory is absent    SLVERR    zero
VMEM read of a byte with bad parity                    SLVERR    data read
otherwise                                              OKAY      data read
=====================================================  ========  =====================

The parity check applies per beat. Only the beats that read a byte with bad
parity in their active lanes are answered with SLVERR, and the other beats of
the burst are answered with OKAY. A write burst gets a single response for the
burst, which is OKAY when every beat was written.

3.2 Memory Access
-----------------

Each region maps onto the external port of its memory, as listed in the
following table. A port moves one line per request, and the subordinate writes
with byte enables and reads whole lines.

===========  ===========================  ================  ===========================
Region       Line index                   Line width        Write
===========  ===========================  ================  ===========================
IMEM         packet, address [15:5]       256 bits          whole packet only
DMEM         line, address [15:5]         256 bits          byte enables
VMEM         half and line, [17:6]        512 bits          byte enables
Templates    template, address [11:6]     384 bits          byte enables
===========  ===========================  ================  ===========================

The IMEM macros have no write mask, so the subordinate always writes whole
packets. Write beats are gathered into a packet buffer until the burst ends or
its next beat lies in another packet, which a WRAP burst of more than 32 bytes
also reaches when it wraps. A WRAP burst of 32 bytes or less stays inside one
packet and is gathered whole. A packet whose 32 bytes were all written is
written in one request. Otherwise the packet is read, the new bytes are merged in, and
the result is written back. This read-merge-write takes five cycles when every
grant is given, so single-beat writes to the IMEM run at a fraction of the rate
of a burst that covers whole packets.

At 4 lanes an address A of the VMEM region reaches byte A[5:0] of line A[16:6]
of half A[17], and only bytes 0 to 15 of each line exist. The other bytes are
dropped by a write and read as zero.

Template bytes 48 to 63 have no storage. Beats there read zero and their writes
are dropped without a request, and the response is OKAY. The template macros
have no write mask either, so the template memory reads the template in the
grant cycle, merges the enabled bytes and writes it back in the next cycle
(Meilen-VDSP Shuffle Unit, section 5.3).

3.3 Ordering and Throughput
---------------------------

Read responses return in the order of the read bursts, and write responses in
the order of the write bursts, whatever their IDs. The read and write channels
are independent, and the subordinate gives no order between a read and a write
that are outstanding at the same time. A write response is sent only after
every beat of the burst has been granted by its memory, so a read that starts
after the write response returns the written data.

The address, write data and response channels are buffered, and memory requests
are pipelined, so a burst moves one beat per cycle while its memory grants every
cycle and the manager keeps its valid and ready signals asserted. Up to eight
read beats are in flight. A read and a write to different memories proceed in
the same cycle, and a read and a write to the same memory take its port in
turn. A request that is not granted is presented again unchanged until the
memory grants it.

3.4 Unit Testbench
------------------

The testbench ``tb_axi_sub`` drives the subordinate through its AXI port
against byte-array models of the four memories with random grants and
parity errors, and compares every response and read beat with a reference of
the AXI4 beat addresses. ``make test-unit_sys_axi_s1`` to ``_s3`` and
``test-unit_sys_axi_vl`` run it. Its cases are listed in the following table.

=============================  ==============================================================
Case                           Content
=============================  ==============================================================
reset                          readies low in reset, a write and a read in the first cycle
                               after it, reset with traffic in flight
burst kinds                    on each memory, WRAP reads of 8 beats of 8 bytes and 4 beats
                               of 4 bytes from inside the block, FIXED reads and writes of
                               narrow unaligned beats, WRAP writes of 8 and 16 beats and a
                               narrow unaligned INCR write, each read back
random epochs                  twelve epochs of FIXED, INCR and WRAP bursts of 1 to 8 bytes
                               per beat with aligned and unaligned starts, random strobes,
                               grants and ready and valid delays, at least 20 of each kind
                               answered OKAY in each direction
errors                         unmapped and region-crossing INCR bursts, the reserved type,
                               FIXED longer than 16 beats, WRAP of a bad length or with an
                               unaligned address, sizes above 8 bytes, the template memory
                               absent, parity errors
4 KiB boundary                 INCR bursts across a 4 KiB boundary inside a region
throughput                     256-beat bursts and single beats at one beat a cycle
=============================  ==============================================================

4 Shared Resources
==================

4.1 Conflicts
-------------

Requests that can meet on one memory, one address or one register are listed in
the following table with their outcome.

===============================================  ==============================================
Case                                             Outcome
===============================================  ==============================================
core and AXI subordinate on one memory port      the core is served, the AXI request waits
                                                 while the core uses the port
delayed-store buffer and AXI subordinate         the buffer is served first
DMA and AXI subordinate on one memory port       the DMA is served first, and an AXI request
                                                 refused in a free cycle of its half is served
                                                 first in the next one
DMA read and DMA write on one DMEM half          the two alternate, while in different halves
                                                 both are served in one cycle
AXI read and AXI write on one memory port        the two alternate
AXI write, then core read of the same bytes      the core reads the new bytes once the write
                                                 response has been sent
core store, then AXI read of the same bytes      the AXI read returns the new bytes once the
                                                 store has left the delayed-store buffer
AXI write to the IMEM while the core runs        fetch sees the new packet only if it reads
                                                 it after the write is granted, and the
                                                 I-Buff is never updated
AXI template write while the core shuffles       a ``vshuf`` issued in or after the grant
                                                 cycle sees the new bytes, an earlier one the
                                                 old
AXI template read and a ``vtm.wr`` of the        the read returns the ``vtm.wr`` data if the
template                                         write committed in or before the grant cycle
AXI template write and a ``vtm.wr`` of the       the write that lands later is kept, the AXI
template                                         write landing one cycle after its grant and
                                                 the grant waiting while a ``vtm.wr`` is at
                                                 age 1, 2 or 3
IMEM read-merge-write and a DMA IMEM write       a DMA write to the packet between the read
                                                 and the write is lost
APB write to START_PC and a halt in one cycle    the halt PC is kept, the APB write is lost
``csrw`` and APB write to one TIU or counter     the core's write takes effect, the APB write
register in one cycle                            is lost
``trig.arm`` or ``trig.dis`` and an APB write    the core's command takes effect, the write
to the same entry in one cycle                   to that entry's time, descriptor, ARM or
                                                 DISARM bit is lost
interrupt or late event and a write that         the event wins and the bit stays set
clears its pending or late bit in one cycle
kernel ``bpop`` and an SU ``csrw`` of a VAGU     the ``bpop`` takes the VAGU's write port, the
register committing in one cycle                 ``csrw`` is lost
``bpush`` and ``csrw`` of BCQ_DATA in a packet   both are pushed, the ``bpush`` word first
prefetch and the AXI subordinate on one IMEM     the prefetch is served, the AXI request waits
block
AXI write to a packet while the prefetch engine  the I-Buff holds the packet as read, old or
copies it                                        new, and a later ``ibpf`` copies it again
APB write of RUN while the core runs             no effect
APB write of HALT while the core is halted       no effect
``csrw`` and APB write to one DMA register in    the ``csrw`` is kept, the APB write is lost
one cycle
ATB flush request, trace disable and overflow    the flush completes as the Instruction Trace
meeting in one cycle                             datasheet, sections 7.3 and 7.4, gives: once
                                                 its FLUSH, and the END of a disable in the
                                                 same cycle, have left the port, or after a
                                                 drop once the next cycle that writes an
                                                 OVERFLOW has left
APB write of TRC_CTRL.EN low during a flush      the flush still completes as above
``i_atready`` low for many cycles                cycles that do not fit are dropped, then
                                                 OVERFLOW and SYNC follow once half the FIFO
                                                 is free
``csrr`` of a TIU, DMA or counter register in    the value that the register would hold in the
the commit cycle of a ``csrw`` to it             next cycle if that write were the only change
                                                 in the cycle, as for the core CSRs
``csrw`` and APB write to two DMA registers in   both writes land
one cycle
write to a DMA descriptor register or to         ignored without an error
CTRL.START while the channel is busy
DMA descriptor write in the cycle of START       used by the transfer that START begins
DMA write and a core or AXI access to the same   order not defined, the program must keep
bytes while the channel is busy                  them apart
two DMA channels writing the same bytes          order not defined
rows of one DMA transfer writing the same bytes  the row moved last is kept
===============================================  ==============================================

Because the core always has priority, a program that uses a memory port in
every cycle stalls the AXI subordinate for as long as it runs. The template
memory counts as busy in a cycle in which V0 and V1 both read a template. The
testbench loads and reads the memories while the core is halted.

The DMA and the AXI subordinate share the cycles that the core leaves free in
the DMEM and the VMEM. A half of either memory is free in a cycle in which no
core access uses it and its delayed-store buffer is empty. The DMA is served
first (Meilen-VDSP Scalar Unit datasheet, section 7.2, and Vector Memory
datasheet, section 6), except in the cycles that the subordinate holds. An AXI
request that is presented in a free cycle
of its half and not granted makes the subordinate hold that memory in the next
cycle in which that half is free. The waiting request is granted in that
cycle, and the DMA requests that the following table names are not granted in
it. In the cycles between, in which the half of the waiting request is not
free, the DMA is served as if the request did not wait.

======  ===========================================================================
Memory  DMA requests held back in a cycle in which the subordinate holds the memory
======  ===========================================================================
VMEM    every DMA request, because the two share one external access a cycle
DMEM    DMA requests to the half of the waiting request, and the DMA read when the
        waiting request is a read, because read data share one bus
======  ===========================================================================

An AXI request to the DMEM or the VMEM is therefore granted no later than the
second free cycle of its half, counted from the cycle in which it is first
presented, and it loses at most one free cycle to the DMA. Each AXI beat to
these memories makes one request, and the read side and the write side of
the subordinate take a contended port in turn (section 3.3), so a beat waits
for at most one request of the other side and its own request. The IMEM has no
DMA port, and there the prefetch engine is served ahead of the subordinate
without a limit, so an AXI request to an IMEM block waits while a prefetch runs
in it.

4.2 Reset
---------

``i_rst_n`` is synchronous and resets every control register of the
subordinate, the control registers and the core. Memory contents are kept. While
``i_rst_n`` is low, ``o_s_awready``, ``o_s_wready``, ``o_s_arready`` and
``o_pready`` are held low, so no port accepts a transfer, and the trace port
starts no transfer and ignores ``i_atready`` and ``i_afvalid``. From the first rising
edge with ``i_rst_n`` high, both bus ports accept transfers, and a transfer
presented in the first cycle after reset is taken in that cycle.

A reset also ends every DMA transfer and clears the DMA registers. Bursts in
flight on the manager port are abandoned, and line writes that the DMA had been
granted stay written, so a DMA destination can be left partly written.

A reset while AXI bursts are outstanding drops them without a response. Beats
already granted by a memory stay written, and the others are lost, so a burst
cut by reset can leave its bytes partly written. The AXI manager must be reset
together with the core, or must abandon every outstanding transaction.
