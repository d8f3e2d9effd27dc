==========================================
Meilen-VDSP Trigger and Interrupt Unit
==========================================

1 Design
========

The trigger and interrupt unit (TIU, ``mvd_tiu``) collects the 32 interrupt
lines of the core, requests interrupt entry from the trap control in
``mvd_csr``, and holds the 8 trigger entries that start kernels at a system
time. Its registers are reached by the APB host through the window at 0x800
and by the scalar unit through the CSR window at 0x200. The unit is built from
the modules listed in the following table.

=================  =================================================================
Module             Contents
=================  =================================================================
``mvd_tiu``        register window, write arbitration and read multiplexers
``mvd_tiu_irq``    line sampling, pending and enable registers, priority, ``o_irq``
``mvd_tiu_trig``   trigger entries, two-stage time compare, start decision, late
                   events, prefetch requests
``mvd_tiu_pkg``    word indices of the window and the internal write type
=================  =================================================================

Every register of the unit is a flip-flop. The 64-bit system time is
registered at the port, and the compare against the 8 entries is split over two
stages, so that no stage holds more than a 32-bit compare.

2 Ports
=======

The ports of ``mvd_tiu`` are listed in the following table. Every output that
the table marks combinational depends only on registers of the unit, except the
CSR and APB read data.

======================  =====  ==================  =================================================
Port                    Dir    Type                Description
======================  =====  ==================  =================================================
``i_irq``               in     32 bits             interrupt lines, sampled
``i_sys_time``          in     64 bits             system time, registered at the port
``o_irq``               out    1 bit               request to the SoC, registered
``o_irq_req``           out    1 bit               an enabled line is pending, combinational
``o_irq_line``          out    5 bits              that line of highest priority, combinational
``i_irq_ack``           in     1 bit               interrupt entry taken
``i_irq_ack_line``      in     5 bits              line of the entry taken
``i_dma_done``          in     1 bit               DMA done event, one cycle
``i_dma_error``         in     1 bit               DMA error event, one cycle
``i_trig_cmd``          in     ``trig_cmd_t``      ``trig.arm`` or ``trig.dis`` in its commit cycle
``o_trig_req``          out    ``trig_req_t``      start request of the decision cycle
``i_trig_rsp``          in     ``trig_rsp_t``      answer of the coupling control
``o_trig_armed``        out    1 bit               an entry is armed or a claim is open
``o_trig_prefetch``     out    ``trig_req_t``      prefetch request of a newly armed entry
``i_csr_rd_addr``       in     ``csr_addr_t``      CSR read number
``o_csr_rd_data``       out    32 bits             CSR read data, 0 outside the window
``i_csr_wr``            in     ``csr_wr_t``        CSR write in its commit cycle
``i_apb_req``           in     ``apb_win_req_t``   APB access phase inside the window
``o_apb_rsp``           out    ``apb_win_rsp_t``   read data and error of that access
``o_late_count``        out    4 bits              late events of the cycle, for the debug counters
======================  =====  ==================  =================================================

3 Interrupts
============

3.1 Pending Bits
----------------

A line that is low in cycle *T* - 1 and high in cycle *T* sets its pending bit
at the end of cycle *T*. The lines are sampled through reset as well, so a line
that rises in the first cycle after reset sets its bit, and a line that was
high during reset does not. Lines 29, 30 and 31 are also set by the DMA done
event, the DMA error event and a late trigger event, each at the end of the
cycle of the event. A write of 1 to a bit of IRQ_SET sets that pending bit in
the same way, which lets software raise a line.

A pending bit is cleared by a write of 1 to IRQ_PENDING or by the entry of its
interrupt. An edge, an event or an IRQ_SET bit in the same cycle as the clear
wins, so a second event is never lost.

3.2 Request and Entry
---------------------

``o_irq_req`` is asserted while any pending bit is also enabled in IRQ_ENABLE,
and ``o_irq_line`` gives the lowest such line, because line 0 has the highest
priority. Both are combinational from the two registers, so a line whose edge
is in cycle *T* is requested from cycle *T* + 1. The global enable STATUS.IE and
the entry itself belong to ``mvd_csr``. When the entry is taken, ``i_irq_ack``
names the line with ``i_irq_ack_line``, and the pending bit is cleared at the
end of that cycle. For a line high in cycle *T* whose entry starts at once,
that cycle is *T* + 3 (Meilen-VDSP Front End datasheet, section 4.1), and an
event of lines 29 to 31 in cycle *E* counts as a line high in *E*. A trap that takes precedence gives no acknowledge, and the
line stays pending. The entry window of ``mvd_csr`` holds the line it sampled,
so a write that clears the pending bit while the entry is under way does not
stop the entry. IRQ_NEXT reads the values of ``o_irq_req`` and
``o_irq_line``.

3.3 Request to the SoC
----------------------

``o_irq`` tells the SoC about the internal events. It is a register that is set
while any of the pending bits of lines 29, 30 and 31 is set and enabled in
IRQ_OUT_EN, so it rises in the cycle in which such a bit reads as set and falls
in the cycle after the bit is cleared. IRQ_OUT_EN is independent of IRQ_ENABLE,
so the events can go to the SoC, to the core or to both.

4 Triggers
==========

4.1 Arming
----------

An entry holds a 64-bit time, a kernel descriptor and an armed bit. It is armed
in one of three ways, each taking effect at the end of cycle *C*:

* ``trig.arm`` in its commit cycle *C*, with the time and kernel of the
  operation.
* A ``csrw`` of TRIG_ARM committing in *C*, with the entry's TRIG_TIME and
  TRIG_DESC registers.
* An APB write of TRIG_ARM whose access phase is in *C*, in the same way.

``trig.arm`` of an armed entry replaces its time and kernel and arms it afresh.
A TRIG_ARM bit of an armed entry has no effect. ``trig.dis`` and TRIG_DISARM
clear the armed bit, and the time and descriptor stay readable. TRIG_ARMED
shows an entry from cycle *C* + 1. In cycle *C* + 1 the unit sends the kernel
descriptor on ``o_trig_prefetch`` so that the coupling control can prefetch it.
Entries armed in one cycle are sent one per cycle in index order, and an entry
that is disarmed or decided before its turn is not sent.

4.2 Time Compare
----------------

Let *time(t)* be the value of ``i_sys_time`` at the port in cycle *t*. The
compare runs in the stages listed in the following table, for every entry in
every cycle.

=======  ===========================================================================
Cycle    Step
=======  ===========================================================================
*t*      ``i_sys_time`` is registered
*t* + 1  upper and lower halves of *time(t)* are compared against the entry
*t* + 2  the halves are joined into "*time(t)* at or above the entry's time", and
         the entry decides against the result of the cycle before
=======  ===========================================================================

An entry armed at the end of cycle *C* first decides in cycle *C* + 3, when both
results in flight were made against its new time. In a decision cycle *D* the
current value is *time(D* - 2) and the previous value *time(D* - 3). The entry
is due in *D* if the previous value is below its time and the current value is
at or above it. If the first decision finds the previous value, *time(C)*,
already at or above the time, the entry is late at once. A time that holds or
steps by more than one is handled by the same rule, and a time that moves
backwards only delays the crossing.

4.3 Start and Late Events
-------------------------

In a cycle *D* with a due entry, ``o_trig_req`` carries the lowest due entry and
its kernel, and the coupling control answers ``start_ok`` in the same cycle. On
acceptance the entry is disarmed and the start is claimed. The kernel's first
packet is due in *D* + 2, which is 4 cycles after the cycle in which
``i_sys_time`` reached the armed value. In that cycle the coupling control
closes the claim with ``started`` or ``cancelled``. The cause of a refusal or a
cancel is given in the Meilen-VDSP Coupling Control datasheet, section 7.

Every other due entry of cycle *D*, a refused request, an entry late at once
and a cancelled start each record a late event. For each such entry its bit in
TRIG_LATE is set, TRIG_LATE_LO and TRIG_LATE_HI take its armed time, the entry
is disarmed, and pending line 31 is set. This happens at the end of the
decision cycle, or for a cancelled start at the end of the cycle of
``cancelled``, so a read in that cycle still returns the earlier values. A late
entry never starts, and a start closed with ``started`` is never late.

``o_trig_armed`` is asserted while any entry is armed, from the cycle after the
arm, and while a claim is open, which is in *D* + 1 and *D* + 2 up to the
``started`` or ``cancelled`` pulse. A first packet that holds after *D* + 2
does not extend it, because the sequencer then runs the kernel. The coupling
control uses the signal to hold a full broadcast push in loose mode instead of
trapping.

5 Register Window
=================

The register map is given in the Meilen-VDSP Interface, section 2.5. The APB
host and the core write through two ports, and both writes take effect at the
end of their cycle. When both name the same register in one cycle, the core's
write takes effect and the APB write is lost. A ``trig.arm`` or ``trig.dis`` in
its commit cycle takes its entry in the same way, and an APB write to that
entry's time, descriptor, ARM bit or DISARM bit in that cycle is lost. A
``csrw`` and a trigger command never commit in one cycle.

APB writes honour the byte strobes, and a CSR write writes the whole word.
Reserved words of the window answer an APB access with ``o_pslverr`` and have no
effect. Reads have no side effects. An APB read returns the value held during
its cycle, and a ``csrr`` in the commit cycle of a ``csrw`` to the same register
returns the register with that write applied, as the Meilen-VDSP Interface,
section 4.1, states.

6 Reset
=======

``i_rst_n`` clears every pending, enable, armed and late bit, every time,
descriptor and late time, ``o_irq`` and the claimed start. An APB access in the
first cycle after reset is served. An entry armed in that cycle decides from
the third cycle after it, as any other.

7 Timing and Area
=================

The unit meets 425 MHz in the slow corner of ASAP7. The result of
``make synth-unit UNIT=mvd_tiu`` is listed in the following table.

=======  =========  ===========  ======  ============================================
Cells    Registers  Area (um2)   Slack   Worst path
=======  =========  ===========  ======  ============================================
7,890    1,471      1,141.4      30 ps   ``i_csr_rd_addr`` to ``o_csr_rd_data``
=======  =========  ===========  ======  ============================================

The worst path enters and leaves the unit in one cycle, so it carries both port
budgets of the constraints. The start decision also crosses the unit boundary,
from ``o_trig_req`` through the coupling control's ``start_ok`` back to the late
event and the entry registers, and it is not timed as one path until the core is
synthesized with the coupling control in place.
