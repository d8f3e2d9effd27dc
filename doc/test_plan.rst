=============================
Meilen-VDSP Test Plan
=============================

1 Method
========

Top-level tests are assembly programs run on the RTL and on the reference model,
compared by commit log and memory image (Verification document, section 1). Unit
testbenches cover the scalar unit, the lane array, the vector memory and the MMRF
against references written from the specification, and SymbiYosys proves the properties
of section 4. Every test runs with assertions on, in the simulator and, for line
and branch coverage, in Verilator.

2 Feature Tests
===============

The tests and their state are listed in the following table.

========================  ==================================================================  ========
Area                      Cases                                                               State
========================  ==================================================================  ========
Scalar compute            every S0 and S1 operation and function, immediates, corners (shift  built
                          by 0 and 31, clz of 0, abs of -2^31), MAC latency
Predication               true, false, negated, p0, predicated branches, stores and traps     built
DMEM                      every size and sign, post-modify, indexed, a store then loads of    built
                          its lines in each of the next 6 packets
Control                   branches, ``jal``, ``jr``, LP0 and LP1, nesting, shared END, one-   built
                          packet bodies, count 0, CSR access, ``halt``, a ``loop`` at an END
                          that rewrites its own loop in the last pass, and its own loop or
                          the outer loop of that END over a two-packet body (program
                          errors, ``ctl_err_loop_*``)
Traps                     every decode trap and precise trap of the built units, with         built
                          TRAP_HALT and with a handler and ``rti``
Random scalar             generated legal programs on fixed seeds                             built
Bus ports                 reset in mid-traffic on APB and AXI, an access in the first cycle   built
                          after reset, DECERR, bursts, IDs, random ready and valid
AXI burst kinds           narrow INCR bursts of 1, 2 and 4 bytes, unaligned first beats,      built
                          FIXED and WRAP bursts of every size, reads and writes into IMEM,
                          DMEM, both VMEM halves and the templates with strobes inside the
                          active lanes, against the testbench's byte-array model
                          (``bus_axi_narrow``, ``bus_axi_unaligned``, ``bus_axi_fixed``,
                          ``bus_axi_wrap``)
AXI burst errors          FIXED bursts of more than 16 beats, WRAP bursts of other lengths    built
                          or with unaligned starts, beats above 8 bytes and the reserved
                          type beside their legal neighbours, each as a write that must
                          leave every byte alone and a read of zero data, DECERR ahead of
                          them, INCR bursts across 4 KiB inside and at the end of a region,
                          with the core halted and beside a program and four DMA channels
                          (``bus_axi_illegal``, ``bus_axi_illegal_busy``)
Lane array                every vector operation at every grain, saturation and rounding,     built
                          accumulator wrap at 40 bits, butterflies with -j and both scales,
                          ``vbfp``, ``vcmac`` chains, mixed-latency producers
Radix-4 group             four ``vcbfly`` against NumPy                                       built
Vector memory             every offset 0 to 63, wrap at the end of each half, sizes,          built
                          predicates, store then loads, every VAGU mode, parity trap,
                          HALF_CONFLICT, AXI read of a bad byte, reset in AXI traffic
Random vector             generated legal vector programs on fixed seeds, from seed 100 with   built
                          shuffle-adds, add-shifts of every form, BCQ pushes and data that
                          leans to the saturation ends
MMRF                      row writes read by column and column writes read by row for every   built
                          matrix and index of the 16x16, 8x8 and 4x4 orders, by ``mwr``,
                          ``mrd``, ``vld.m`` and ``vst.m``, the transpose of the FFT against
                          NumPy, two reads and a write in one packet, reads 6 cycles after
                          their writes, writes cancelled by a trap, ``mcfg`` 6 cycles before
                          a use and 5 (a program error), MMRF_DOUBLE, a third read, J and K
                          out of range in V and VL slots, order code 3, ``vbfp`` of both
                          slots in one packet, random programs with and without shuffles,
                          and from seed 100 with shuffle-adds
Shuffle                   every grain in V0 and V1 with random templates from the load image  built
                          and from ``vtm.wr``, a template rewritten 4 cycles before a
                          shuffle and 3 (a program error), two template writes in one
                          packet, a predicated template write, AXI writes and reads of
                          templates while the core shuffles
Shuffle unit              unit bench at 16 and 4 lanes: random templates at every grain,      built
                          both slots, ``vtm.wr`` then ``vshuf`` 4 cycles apart (checked)
                          and 1 to 3 apart (logged only), two and predicated template
                          writes, kill at ages 1 to 4, a reset, AXI reads and writes
                          beside core shuffles, ``vshadd``, ``vshadds`` and ``vshsubs``
                          at every grain in both slots with both saturation ends reached
Fused operations          every shuffle-add and add-shift operation, form and grain in V0     built
                          and V1 and both in one packet, shifts 0, 1, half the element width
                          and the largest, the largest and most negative elements at every
                          grain and shift (``vsubsh`` of them by 1 included), predicated
                          lanes, ``.vq`` pops in tight mode and, held on an empty pop, in a
                          kernel in loose mode, both beside ``bpop`` in one packet,
                          templates rewritten by ``vtm.wr`` and by an AXI write between two
                          shuffle-adds, interrupts while fused operations issue in every
                          packet in tight mode and in a kernel,
                          every illegal field taken by a handler, fused operations cancelled
                          by a precise trap, vb of a shuffle-add read in flight and a
                          template read 3 cycles after ``vtm.wr`` (program errors),
                          shuffle-adds of registers loaded in part with the elements that
                          take unwritten bytes masked, at 16 and 4 lanes (``fused_*``)
Shuffle-add reduction     sums across the lanes of words and of complex samples, wrapping     built
                          and saturated, by one ``vshadd`` or ``vshadds`` for each halving
                          with fixed templates in a kernel, against NumPy at 16 and 4 lanes
                          (``fusedsum_s1``, ``fusedsum_s2``)
Coupling                  ``start_l`` to first packet with the kernel resident, partly        built
                          resident and absent, prefetch eviction on accept, ``wait`` and
                          ``vrel`` in both modes, sequencer loops, queue pushes, pops,
                          ``bpop`` and CSRs in both modes, an empty pop in each mode, every
                          coupling trap (deadlock on ``start_l`` and ``wait``, full push in
                          tight and loose mode, KERNEL_OVERWRITE, HANDLER_COUPLING,
                          LOOSE_VECTOR), the software pipeline, a kernel refused while an
                          overlapping ``ibpf`` of the same or an aliased address lands
                          (``couple_resident_landing``, ``couple_resident_alias``), a
                          handler's trigger prefetch over the suspended kernel accepted
                          before and after the resumed kernel's request
                          (``couple_trig_pf_before_rti``, ``couple_trig_pf_after_rti``), one
                          over a held ``start_l``'s kernel (``couple_trig_pf_startl``), one
                          waiting over a running kernel that an interrupt suspends
                          (``couple_trig_pf_irq``), a
                          landing in a full table in the cycle in which an accepted
                          request removes another entry (``couple_resident_full_overlap``),
                          random programs (``rand_couple``, whose handlers from seed 100
                          arm triggers over the suspended kernel, and whose kernels and
                          tight blocks from seed 300 draw add-shifts with queue pops)
Interrupts                entry state, priority, nesting, a line rising from 3 cycles before  built
                          to 3 after ``start_l``, a kernel suspended and resumed,
                          re-prefetch after ``rti``, a handler that saves and refills the
                          queue, a handler that moves the resume packet in ESEQ 10 packets
                          on and one that names another kernel and packet there
                          (``irq_eseq_skip``, ``irq_eseq_other``), parity
                          traps in the interrupt window in both modes, SC0, SC1 and BEXP
                          writes cancelled by a trap, 6-cycle latency over 1,000 trials in
                          five states (``rand_irqlat``), ``rti`` with IE set (a program
                          error, ``irq_rti_ie_set``)
Interrupt entry order     a line rising from 2 cycles before to 2 after a ``csrw`` that       built
                          clears STATUS.IE and around one that sets it again, with a second
                          line rising as the handler starts, a nesting handler that clears
                          IE as line 0 rises and restores its state before line 2 rises, a
                          handler whose restores follow its clear at once with line 0
                          rising 1 and 2 cycles after the clear, a ``csrw`` of IVEC, EPC,
                          ESTATUS or ESEQ in the packet issued as the line rises, the first
                          four also at 4 lanes (``irq_inflight_*``), a ``csrr`` of STATUS, a
                          ``csrw`` that clears IE and one that sets it in the target packet
                          of ``rti``, the last two with a line pending, the first also at 4
                          lanes (``irq_rti_*``), and a lower line that preempts a nesting
                          handler at once and, with its enable cleared first, only after
                          the handler's ``rti`` (``irq_nest_enable``)
Trap entry order          a ``csrw`` of STATUS.IE, TVEC, EPC, ESTATUS or ESEQ in the SU       built
                          packet issued beside a kernel decode trap, the ESEQ naming a
                          kernel packet that the trap handler's ``rti`` resumes, a set of
                          IE there with TRAP_HALT set and a line pending, resumed by RUN,
                          and a handler's ``rti`` beside the ILLEGAL packet of a kernel
                          that the handler started, with a line pending, also at 4 lanes
                          (``trap_inflight_*``), an ``rti`` and a ``csrw`` that sets or
                          clears IE in a packet that a misaligned scalar access traps, with
                          a line pending at the ``csrw`` (``trap_precise_rti``), and a
                          loose-mode ``rti`` there that would resume or drop the suspended
                          kernel (``trap_precise_rti_kernel``), an ``rti`` that ends a
                          kernel beside its ILLEGAL packet, which is discarded, in tight
                          mode and with an ESEQ resume (``trap_rti_illegal_*``), and an
                          ``rti`` that would end one kernel and resume another, cancelled
                          by a trap in its packet (``trap_rti_cancelled_swap``)
Coupling unit             the issue-order proof ``couple_order`` and ``unit_couple``, which    built
                          runs kernels, queue pops and prefetches through the coupling
                          control alone
Triggers                  start 4 cycles after the time is reached, literal and register      built
                          time, armed in the past, due in tight mode, with the sequencer
                          busy, in a handler, with the kernel not resident, overtaken by an
                          interrupt, several due at once, time stepping by 2, holding and
                          jumping, a full push held by an armed entry, 4-cycle latency over
                          1,000 trials (``rand_triglat``), a start met in each cycle from
                          its claim to its first packet by an ``rti``, a precise or decode
                          trap, an interrupt, a debug halt and a breakpoint, with a free,
                          held and trapping first packet, and an ``rti`` in the due cycle
                          of a first or resumed kernel packet (Verification document,
                          section 2.14), random programs of 40 such ``rti`` trials each
                          (``rand_rti``)
DMA unit                  every pair of endpoints in 3-D with odd and negative strides,       built
                          rows across 4 KiB, ACNT, BCNT and CCNT at their limits, eight
                          channels at once, invalid descriptors, SLVERR, DECERR, VMEM
                          parity, STOP, SU and APB writes to one register in one cycle,
                          writes to a running channel, 16 bursts in flight reached, one
                          beat a cycle in each direction, reset under traffic and an access
                          in the first cycle after it, against a reference of the 3-D
                          address sequence (``unit_dma_s1``, ``unit_dma_s2``,
                          ``unit_dma_vl``)
DMA programs              3-D transfers between every pair of endpoints with odd and          built
                          negative strides, AXI rows across 4 KiB and longer than a burst,
                          ACNT, BCNT and CCNT at their limits, eight channels at once,
                          checked by the model and a Python reference (``dma_pairs_*``,
                          ``dma_split_4k``, ``dma_limit_*``, ``dma_all_channels``)
DMA manager port          16 bursts in flight reached and never passed, one beat a cycle      built
                          each way, random delays on all five channels, responses out of
                          order, protocol checker on every test (``dma_inflight_limit``,
                          ``dma_full_rate_*``, ``dma_random_delays``, ``dma_reorder``)
DMA errors                SLVERR and DECERR on reads and writes, first and later bursts,      built
                          parity on a VMEM read, invalid descriptors (``dma_axi_errors*``,
                          ``dma_parity_read``, ``dma_invalid_*``)
DMA control               SU and APB write one register in one cycle, ``wait`` while the      built
                          DMA writes the other half, reset with bursts in flight and an
                          access in the first cycle after it (``dma_su_apb_same_cycle``,
                          ``dma_wait_other_half``, ``bus_dma_reset``)
DMA completion            DONE and SUMMARY polled and the destination copied out for VMEM,    built
                          DMEM and AXI destinations, an AXI destination read back by a
                          second transfer, two channels ending close together, polling in
                          loose mode beside a kernel, a channel started again once DONE
                          reads 1 and polled too soon after (a program error), polls that
                          load from the destination's memory in every packet, STOP in the
                          cycle after START, random AXI delays and reordering, every
                          STATUS value read before DONE compared in every cycle with the
                          model's engine (``dma_poll_*``)
DMA STOP and discards     STOP at fourteen distances from START on three endpoint pairs and   built
                          after the end, rounds of SLVERR reads, SLVERR and DECERR writes
                          and STOP that discard more bursts than either buffer has slots,
                          then clean transfers through both buffers, in every cycle
                          (``dma_stop_points``, ``dma_discard``)
DMA interrupts            line 29 from DONE_IE with the destination copied by the handler,    built
                          line 30 from SLVERR, DECERR, an invalid descriptor and STOP, two
                          done events with one entry, lines 29 and 30 entered once each,
                          both enables on one channel, a second event with DONE still set,
                          STOP of an idle channel, line 29 while a kernel runs, ``o_irq``
                          through IRQ_OUT_EN with the line enabled in the core and not,
                          entries and ``o_irq`` compared in every cycle (``dma_irq_*``)
DMA credit share          a copy from AXI to AXI started beside four one-sided channels at    built
                          full rate, with the AXI memory at full rate, with random delays
                          and reordering, with a long latency that uses up the credits,
                          and with a second copy, every channel timed by the model and the
                          reads of other channels between two of the copy counted
                          (``dma_axi_share*``)
DMA source classes        a one-beat DMEM copy beside channels from AXI to the VMEM and from  built
                          AXI to AXI with one AR handshake in ten cycles, every channel
                          timed by the model and the reads of the AXI reader between two of
                          the copy from AXI to AXI counted (``dma_class_share``)
Subordinate beside DMA    subordinate reads and writes in both halves of the DMEM and the     built
                          VMEM while two DMA channels run in that memory, each wait at most
                          2 cycles above the same traffic with the DMA idle
                          (``bus_sub_wait``)
Subordinate on busy half  subordinate reads of a VMEM or DMEM half that a program keeps busy   built
                          in 15 cycles of 16, beside two DMA channels in the other half, the
                          DMA's beats compared with the same window without the reads
                          (``bus_sub_busy``)
Known outputs             every output of the top 0 or 1 in every cycle after the first       built
                          clock edge in reset, in every four-state test (assertions of
                          ``tb_top``)
Same-cycle ``csrr``       ``csrr`` in the commit cycle of a ``csrw`` to the same register:    built
                          descriptor, CFG, CTRL with START, without it and with STOP,
                          STATUS W1C and SUMMARY of the DMA, IRQ_ENABLE, IRQ_SET,
                          IRQ_PENDING W1C, IRQ_OUT_EN and a trigger entry's time and
                          descriptor, CNT_CTRL with RUN and CLEAR (``dma_csrr_commit``,
                          ``irq_csrr_commit``, ``cnt_csrr_commit``)
Background DMA            channels 4 to 7 move data between the AXI memory and both halves    built
                          of the VMEM and DMEM beside every program test, checked at the
                          end
Parity injection          the core's VMEM parity trap against the model, with a store held    built
                          in the buffer and injection changed by a mid-run APB write
                          (``dma_core_parity_trap``)
TIU unit                  edges, priority, enables, acknowledge, IRQ_SET, ``o_irq``, time     built
                          stepping by 1, by random steps, holding and moving back, entries
                          armed in the past, several due at once, start refused, start
                          cancelled, crossing of 2^32, APB and CSR writes to one register
                          and a command with an APB write to its entry in one cycle, reset
                          in mid-operation and an access in the first cycle after reset,
                          each against a reference of the datasheet (``unit_tiu_s1`` to
                          ``_s3``, ``unit_tiu_vl``)
APB windows               every access in the debug, DMA, TIU and counter windows reaches     built
                          its unit alone with its offset, data and strobes, and returns its
                          data and error, and the STEP pulse (``unit_sys_ctrl``)
Debug unit                register file with strobes and reserved words, every breakpoint     built
                          and watchpoint kind, range edges, the wrap in each half, LO above
                          HI, a stream passing over its matched breakpoint, step, kill and
                          trap, DBG_CAUSE, against a reference of the datasheet
                          (``unit_dbg_s1`` to ``_s3``, ``unit_dbg_vl``)
Debug counters unit       every counter against a reference with random events, RUN and       built
                          CLEAR from both ports in one cycle, reset in mid-run
                          (``unit_counters_s1``, ``unit_counters_vl``)
Trace encoder unit        every packet type, order within a cycle, atom packing and runs,     built
                          positions, SYNC contents and requests, TS on and off, the worst
                          cycle at 58 and 57 bytes free, overflow and recovery, flush in
                          mid-stream, in the overflow state and in the disable cycle,
                          disable and enable, stream enables, SYNC.PERIOD 1 and 0xFFFF,
                          the ATB handshake with the sink stalled at random and in long
                          stretches, reset in mid-stream with a transfer and a flush
                          request in the first cycle after it, each against a reference
                          of the datasheet (``unit_trace_s1`` to ``_s3``,
                          ``unit_trace_vl``)
Debug counters            every counter compared with the model at the end of every program   built
                          test, CNT_DMA_BEATS with the manager port in every test and with
                          the model in every test without a program channel or random
                          delays beside the background DMA, ``csrr`` of every word of
                          the window, each hold cause (``wait`` in both modes, ``start_l``,
                          full push, empty pop, refill after ``rti`` of a resident and an
                          absent kernel, halted cycles across a debug halt and RUN), no
                          hold counted in a cycle with a decode trap of either stream, for
                          COUPLING on an empty pop in kernel packet 0 or 4 beside ``wait``
                          issued 1 to 5 packets after ``start_l`` or beside a held
                          ``start_l``, with and without TRAP_HALT, for kernel decode traps
                          while the SU is held on ``wait``, ``start_l`` or a full push and
                          while it issues, and for an SU decode trap beside an empty pop
                          (``cnt_coupling_pop``, ``cnt_coupling_pop_halt``,
                          ``cnt_hold_decode_trap``), issues
                          of both streams cancelled by a trap, late triggers, RUN and CLEAR
                          by ``csrw`` and APB, a ``csrw`` and an APB write in one cycle, the
                          model's program errors (``cnt_*``)
Debug                     CTRL.HALT and RUN in tight mode, in loose mode with a kernel        built
                          running and with the SU held on ``wait``, in a handler, in an
                          interrupt window and with a line pending at RUN, steps in both
                          modes, with the SU held, into a pending interrupt, a decode trap
                          and a precise trap with and without TRAP_HALT, SU and kernel
                          breakpoints on loops, a branch target, a held ``wait``, a pop of
                          the empty queue, START_PC and two streams in one cycle, resumed
                          past, and one dropped by a trap, DMEM and VMEM watchpoints for
                          loads, stores and both at their edges, a wrapping access, a
                          predicated store, ``vld.m``, a kernel packet, trapping and
                          cancelled accesses, register writes in *t* + 1 and *t* + 2,
                          DBG_CAUSE and START_PC after every halt, HALT and a breakpoint
                          before a trigger's first packet, reset in a triggered kernel with
                          an access in the first cycle after reset, CTRL writes without
                          effect, random halts, steps and breakpoints on coupling programs
                          (from seed 300 with add-shifts), a step that both streams hold
                          until HALT, STEP and watchpoint requests in a decode-trap
                          window, a kernel breakpoint on the
                          resume packet of an evicted kernel, ``vst.m`` watchpoints, LO
                          above HI, triggers due while halted and in the cycles after RUN,
                          random programs whose kernels load and store (``dbg_*``,
                          ``bus_dbg_reset``, ``rand_dbg``, ``rand_dbgmem``)
4 lanes                   the random programs of every area on a 4-lane build of the          built
                          testbench and the model at 4 lanes (``*_l4``)
FFT benchmark             ``fft4096``, the ``kb_fft`` kernel run by the sequencer: cycles     built
                          from ``start_l`` to the last store commit in the simulator's log
                          and SQNR against NumPy, seed 1 in ``make test`` and seeds 1 to 30
                          on the simulator in ``make fft-seeds``, and in every program that
                          calls the kernel each byte that it writes against D and S of the
                          call (``dv/check_fft_stores.py``)
Receive chain             ``kb_chest`` started by ``trig.arm q0, 0x1_0000, kb_chest``, the    built
                          estimate table against least squares in NumPy (``rx_chest``),
                          interpolation and combining of four antennas against NumPy
                          (``rx_eq``), the scalar demap of QPSK and 16-QAM REs byte for byte
                          (``rx_demap``), the requirements' example lines as written
                          (``rx_req_lines``)
Chained demap             demap beside ``kb_fft`` within 5% of the longer kernel alone, each  built
                          alone in its own run (``rx_chain``, ``rx_chain_fft``,
                          ``rx_chain_demap``, ``make rx-chain``)
Receive symbol            four FFTs, ``kb_chest`` on its trigger, ``kb_eq`` and the demap of  built
                          the previous symbol, the next symbol and the results moved by the
                          DMA, a ``wait`` while the DMA writes the other half, cycles per
                          symbol against the budget (``rx_symbol``), the demap of words that
                          the DMA moved into the DMEM, with the DMA timed by the model
                          (``rx_dma_demap``)
Coverage holes            queue and scalar forms of the vector operations in both V slots,    built
                          ``bpop`` from the SU, circular and bit-reversed stores, a parity
                          trap of the VL1 load, decode traps of kernel packets taken by a
                          handler, an rti cancelled by a trap, LP registers written by
                          ``csrw`` (``cov_*``)
Instruction trace         every program traced and its capture decoded against the commit     built
                          log, sink stalls at random and in long stretches to overflow, sync
                          periods 1, 0xFFFF and off, flushes in mid-stream, in a stall, in
                          overflow and in a 10,000-cycle polling loop, disable and enable,
                          TS on and off, each stream alone, entries as kernels start, traps
                          and interrupts in loose mode, trigger kernels armed by ``csrw``
                          and APB, dropped trigger starts, predicated loops, loop registers
                          restored by a handler, SYNCs inside nested loops and over a
                          suspended kernel, debug halt, step and RUN from a new START_PC,
                          reset in mid-trace, TS_EN changed during the run, ``apbr`` of the
                          trace registers, each row of the ``rti`` rule for a running,
                          suspended, nested and trigger-claimed kernel, random programs
                          with sink stalls (``trace_*``, ``rand_*_stall_*``,
                          ``bus_trace_reset``, Verification document, section 15)
Trace largest cycle       the largest cycle of the trace datasheet packet by packet, and a    built
                          full FIFO with the port held (``unit_trace_largest_s1``,
                          ``unit_trace_largest_vl``)
========================  ==================================================================  ========

3 Cover Points
==============

The cover points are covergroups of the system testbench, bound into
``mvd_top`` in the Verilator build and counted by ``make coverage`` over every
program run in Verilator (Verification document, section 13). A cover point is
met when every one of its bins has at least one hit. An opcode bin counts a
packet that issues with that opcode in the slot, from the SU stream for S0,
S1, SLS and CTL and from either stream for the vector slots. A clamp bin counts
a committed element, wholly written under vp, whose exact result lies outside
the signed range of the element. An add-shift clamps only at shift 0 and, in
``vsubsh``, at shift 1 (Verification document, section 14.1), so the largest
shift is covered by its extreme operands instead. The cover points
and their state are listed in the following table.

======================  =======================================================  ====  =======
Cover point             Values                                                   Bins  State
======================  =======================================================  ====  =======
S0 opcodes              every S0 operation and NOP (``bpush`` is S1 only)        15    met
S1 opcodes              every S1 operation and NOP (``mul`` is S0 only)          15    met
SLS opcodes             every SLS operation and NOP                              19    met
CTL opcodes             every CTL operation and NOP                              17    met
V0 and V1 opcodes       every V operation and NOP, in each slot                  74    met
VL0 and VL1 opcodes     every VL operation and NOP, in each slot                 12    met
Shuffle grains          byte, halfword and word ``vshuf`` in V0 and in V1        6     met
Fused operations        each shuffle-add and add-shift opcode by grain (27       39    met
                        crosses and their 12 values)
Add-shift shifts        shift 0, 1, another and the largest by grain (12         19    met
                        crosses and their 7 values)
Shuffle-add clamps      a ``vshadds`` and a ``vshsubs`` element clamped at each  19    met
                        end, by grain (12 crosses and their 7 values)
Add-shift clamps        a ``vaddsh`` and a ``vsubsh`` element clamped at each    19    met
                        end at shift 0, by grain (12 crosses and their 7
                        values)
Add-shift clamp at 1    a ``vsubsh`` element clamped at the positive end at      3     met
                        shift 1, by grain
Add-shift extremes      a ``vaddsh`` and a ``vsubsh`` element at the largest     19    met
                        shift whose operands are both at the ends that give the
                        largest or the smallest exact result, by grain (12
                        crosses and their 7 values)
Trap causes             the 12 causes of the trap table                          12    met
Interrupt entry         tight idle, tight with a suspended kernel, loose idle,   4     met
                        loose with a kernel running
Coupling states         the same four states                                     4     met
Coupling transitions    ``vrel`` or ``rti`` to loose, ``start_l`` from tight,    9     met
                        ``wait`` or entry to tight, start in loose, kernel end,
                        trap in a kernel, suspend, resume, drop
Hold causes             ``wait``, ``start_l``, full push, debug, empty pop,      6     met
                        refill
MMRF accesses           each order by read and write and by row and column       19    met
                        (12 crosses and their 7 values)
VAGU post-modify        linear, stride, circular and bit-reversed, by load and   14    met
                        store (8 crosses and their 6 values)
Trigger outcomes        start, refused request, armed in the past, several due   6     met
                        in one cycle, start cancelled, disarm
Debug requests          HALT, STEP, SU breakpoint, kernel breakpoint, DMEM       6     met
                        watchpoint, VMEM watchpoint
DMA ends                done, SLVERR, DECERR, PARITY, INVALID, STOPPED, the      8     met
                        done event and the error event
Loops                   LP0 and LP1 active at once, one END shared by both       2     met
VMEM offsets            offsets 0 to 63 by load and store (128 crosses and       194   met
                        their 66 values)
VMEM wrap               an access past the end of half 0 and of half 1           2     met
Store-buffer merge      a load merged from the buffer in half 0 and in half 1    2     met
AXI subordinate wait    an AXI subordinate access delayed by a core access       1     met
Trace packets           every packet type on the ATB port, KSTART of             20    met
                        ``start_l`` and of a trigger, ENTRY of a trap and of an
                        interrupt
Trace overflow path     SYNC or END after OVERFLOW, a flush done after the port  4     met
                        was held and after an overflow
======================  =======================================================  ====  =======

4 Proofs
========

The proofs of the following table run at 4 lanes where the unit has a lane
count. Their depths and what they leave out are given in the Verification
document, section Proofs, and each property also runs as an assertion in every
top-level simulation.

==========================================  ==============================  ===========
Property                                    Proof                           State
==========================================  ==============================  ===========
Unaligned loads and stores match a          ``formal/vmem_unaligned.sby``   built
byte-array model at every offset
MMRF row writes read back by column,        ``formal/mmrf_readback.sby``    built
and column writes by row, in every order
Decompressed template equals its pattern    ``formal/shuf_pattern.sby``     built
at every grain, for any template bits
A shuffle by template t gives the pattern   ``formal/shuf_template.sby``    built
last written to t by ``vtm.wr`` or AXI
A shuffle-add gives the pattern of its      ``formal/shuf_fused.sby``       built
template plus or minus vb, saturated
where the operation says, every grain
No packet lost or duplicated across         ``formal/couple_order.sby``     built
``start_l``, ``wait`` and interrupts, for
every program of a 16-packet IMEM
The same through a kernel's suspension      ``formal/couple_resume.sby``    built
and resume, for a program of fixed shape
The trace FIFO loses and duplicates no      ``formal/trace_fifo.sby``       built
byte
A dropped trace cycle is followed by an     ``formal/trace_overflow.sby``   built
OVERFLOW before any later byte
==========================================  ==============================  ===========
