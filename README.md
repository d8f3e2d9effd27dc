# Meilen-VDSP

Meilen-VDSP is a 16-lane VLIW vector DSP core in synthesizable SystemVerilog
for a 5G radio-unit SoC. A 256-bit packet of eight slots issues every cycle,
every operation has a fixed latency, and the core never stalls on a data
hazard, so each program retires every packet in a cycle that the reference
model predicts exactly. The scalar unit and the SIMD side run coupled in tight
mode or decoupled in loose mode, where a micro-control sequencer issues kernels
from an instruction buffer while the scalar unit runs on. The target is
425 MHz on ASAP7.

```
   APB4 ──► mvd_ctrl (run, halt, step, windows) ──► mvd_dbg (breakpoints, watchpoints),
                                                    mvd_counters, DMA and TIU registers
  AXI4 sub 64 ──► mvd_axi_sub (read path, write path, IMEM collector)
                        │      ──► IMEM, DMEM, VMEM, templates (cycles the core leaves free)
                        │
  IMEM 64 KiB ──► mvd_fetch ──► mvd_dispatch ──► mvd_scalar (SRF, ALUs, MAC, SAGU) ──► DMEM 64 KiB
        │         (LP0, LP1)       │   ▲   └── mvd_csr (CSRs, traps, interrupt entry, kill)
        │                          │   │
        └──► mvd_couple ───────────┤   └── BCQ (bpush)             i_irq, i_sys_time
             (I-Buff 128, prefetch,│                                      │
              sequencer, BCQ)      ▼                                      ▼
                              mvd_vissue ──► mvd_lane_array x LANES    mvd_tiu (32 lines,
                                   │         (VRF, ALU, 2 CMACs, BFP)   8 triggers) ──► o_irq
                                   │              │  ▲
                                   │              ├──► mvd_mmrf (16 x 16 words, rows and columns)
                                   │              └──► mvd_shuf (64 templates, crossbar)
                                   └──► mvd_vmem (VAGU, 2 halves x 16 banks, rotators, parity)
                                            ▲
                  AXI4 mgr 256 ◄── mvd_dma (8 channels, 3-D) ──► DMEM (read and write ports)

  issue and control taps of both streams ──► mvd_trace (packets, 256-byte FIFO) ──► ATB 32
```

## Status

Release 1.0 built every unit of the requirements, wired into `mvd_top` and
tested there against the reference model. This revision adds two items of the
requirements' later work to it: the fused shuffle-add and add-shift operations
(Instruction Set, section 5.7) and the instruction-trace encoder (Instruction
Trace, section 1). Each is specified, modeled, tested at the top level against
the model, proved at 4 lanes, covered by mutants, synthesized and laid out.
Interrupt acceptance sees a `csrw` of STATUS.IE from the cycle after its
issue, an interrupt or trap entry is ordered after the packet still in flight
(Programming Model, sections 6.1 and 6.2), and no hold is counted in a cycle
in which either stream reports a decode trap (Interface, section 2.6). The
outcome of a trigger start for each cause, and of an `rti` in the cycle in
which a first or resumed kernel packet is due, is stated once (Coupling
Control, sections 6.3 and 7) and tested in each cycle from the claim to that
packet, and at a precise trap ESTATUS never shows a late start. The
receive chain runs symbol after symbol across both VMEM halves, every unit
passes `make pnr` at both corners with its routed netlist proved equal to its
RTL, and programs run on the synthesized netlist of the core. The known issues
below are missed figures, checks not run and documented limits, and none of
them is a known hang or data corruption in the core. The results of this
revision are given under Results and Layout.

## Features

Every unit below is built, wired into `mvd_top` and tested there against the
reference model.

- Fetch from a 64 KiB IMEM, taken branches with a 3-cycle target issue, two
  nested zero-overhead loops with no loop-back bubble, and trap entry and
  return (`rti`).
- Dispatch of all eight slots with every decode trap of the specification.
- Scalar unit: 64 predicated registers with full bypass, ALUs in S0 and S1, a
  32-bit MAC, the SAGU with offset, indexed and post-modify addressing, and a
  64 KiB DMEM in two halves of byte-writable register-file macros, with
  delayed-store buffers and load merge.
- Commit at issue + 4 and precise traps that cancel the faulting packet and
  every younger one in both streams.
- Lane array: 32 vector registers per lane, integer, saturating and complex
  ALU operations at byte, halfword and word grain, compare and select, two
  complex 16x16 MACs per lane with four 2 x 40-bit accumulators, butterflies
  with -j and two block floating point scale registers, reductions and
  vector-to-scalar moves, and the add-shift operations `vaddsh` and `vsubsh`,
  which add or subtract a register, a scalar or a BCQ pop, round by a shift of
  0 to the element width less 1 and saturate at every shift
  (Vector Issue and Lanes, section 4).
- Matrix register file: 16 x 16 words configured as one 16x16, four 8x8 or
  sixteen 4x4 matrices, row and column access, written by V slots and straight
  by vector loads, read by V slots and straight by vector stores
  (Matrix Register File, section 1).
- Shuffle unit: 64 templates of binary source indices, expanded into one-hot
  byte selects that drive a 64 x 64 byte crossbar at byte, halfword and word
  grain, written by `vtm.wr` and by the AXI subordinate, and the shuffle-add
  operations `vshadd`, `vshadds` and `vshsubs`, which add vb to the shuffled
  elements, or subtract it, with wrap or saturation after the crossbar and
  keep the V-slot latency of 4 (Shuffle Unit, sections 3 and 4).
- Vector memory: 256 KiB in two halves of 16 banks of 8 KiB, unaligned 64-byte
  access at any byte offset with wrap inside a half, access sizes and
  predicates, the VAGU with linear, stride, circular and bit-reversed
  post-modify, byte parity with a precise trap, and delayed-store buffers. The
  even and odd lines of the 16 banks of a half are held in two RAMs of
  register-file macros with a bit write mask, because an access reaches only
  lines L and L + 1 (Vector Memory, section 1).
- Coupling control: tight and loose mode with `start_l`, `wait` and `vrel`, a
  128-packet I-Buff filled by a prefetch engine in the IMEM cycles that fetch
  leaves free, a table of four resident kernels, a micro-control sequencer with
  its own two loops, a 16-word broadcast queue, the coupling traps, and
  interrupt entry that suspends a kernel and `rti` that resumes it. A trigger
  prefetch that would wait on a kernel which itself waits for its copy is
  dropped, and a held `start_l` or a resumed kernel is copied within a stated
  number of free IMEM cycles (Coupling Control, sections 3.3 to 3.5).
- Trigger and interrupt unit: 32 edge-triggered lines with enables and fixed
  priority, `o_irq` to the SoC, and 8 trigger entries that start a kernel when
  `i_sys_time` reaches their time or record a late event (Trigger and
  Interrupt Unit, section 4).
- DMA: 8 channels with 3-D descriptors, a 256-bit AXI4 manager with INCR
  bursts of up to 16 beats, no 4 KiB crossing and at most 16 bursts in flight,
  round-robin service in two source classes with a credit hold, so that a
  channel from AXI to AXI gets its share beside one-sided channels, local
  ports to the VMEM and DMEM in the bank cycles the core leaves idle, and done
  and error status with events to the interrupt lines. The cycle of every step, of DONE, STATUS, the events and `o_irq` is
  architected from the manager-port handshakes and the free memory cycles
  (DMA Engine, section 7).
- Debug: CTRL.HALT, RUN and STEP stop and resume both streams at one packet
  boundary, four breakpoints on an SU PC or a kernel packet's IMEM address,
  two watchpoints on a DMEM or VMEM byte range, and DBG_CAUSE
  (Interface, section 2.8).
- 64-bit AXI4 subordinate for loading and reading IMEM, DMEM, VMEM and the
  templates, with INCR, FIXED and WRAP bursts, narrow and unaligned beats,
  which shares the free cycles of the DMEM and VMEM with the DMA and is
  granted by the second free cycle of its half (Interface, section 4.1), and
  an APB4 port for run, halt, step, trap status, parity injection, breakpoints
  and watchpoints, the DMA and TIU register windows and debug counters.
  `include/mvd_regs.h` gives every APB register and CSR number.
- Instruction trace: `mvd_trace` compresses the issue order of the SU and the
  sequencer into atoms, positions and state packets, which a decoder holding
  the program image turns back into the IMEM address of every issued packet.
  It reads registered copies of the issue events and never holds either
  stream, and it drains a 256-byte FIFO onto a 32-bit ATB port with flush,
  overflow marking and periodic syncs (Instruction Trace, sections 6 and 7).
- Every output port is known from the first clock edge in reset, but for two
  payloads that carry memory bytes never written and the AXI read response of
  a VMEM beat that covers such a byte (Interface, section 1).
- Receive-chain kernels in the core's assembly, as test programs: `kb_fft`
  (the 4096-point radix-4 FFT with block floating point, 92 packets run by the
  sequencer), `kb_chest` (least-squares channel estimation at the pilots,
  started by a trigger), `kb_eq` (maximum-ratio combining of four antennas
  with linear interpolation of the channel by `vshadds.h` and `vshsubs.h`)
  and a scalar QPSK and 16-QAM hard demap. Each kernel takes its data and
  scratch in either VMEM half, and `rx_steady` runs symbol after symbol in
  alternating halves with the DMA moving the next symbol in and the results
  out, demapping every data subcarrier of each symbol (Verification, sections 8
  and 11).

## Running

The CI entry is `bash .ci/run`, which runs the test command
`make lint elab test coverage latency prove mutants-ci`. The targets are:

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every shipped file list, and the format check of every RTL file |
| `make elab` | synthesis elaboration check: no latch, loop, undriven or multiply driven net |
| `make test` | every unit and top-level test, in the simulator, a subset in Verilator, the random programs at 4 lanes, and the model's own checks |
| `make coverage` | line, branch and cover-point coverage of the Verilator runs, against 90% of lines and branches |
| `make sim TEST=name` | one test |
| `make latency` | the Start_L, interrupt and trigger latency trials, measured on the simulator's commit logs |
| `make trace-rate` | full 4-byte ATB transfers in consecutive cycles while the trace encoder offers more than the port carries |
| `make prove` | every SymbiYosys proof in `formal/` |
| `make mutants`, `make mutants-ci` | the mutant table, all rows or those of `mutants/ci_units.txt` |
| `make fft-seeds` | the FFT benchmark on seeds 1 to 30 in the simulator |
| `make rx-chain` | the chained demap beside the FFT, and each of the two alone, with the FFT data in each half |
| `make rx-steady` | four symbols through the receive chain in alternating halves, with the cycles per symbol |
| `make synth`, `make synth-unit UNIT=m` | synthesis and timing of the core or of one unit |
| `make pnr`, `make pnr-unit UNIT=m [PNR_PARAMS='NAME=VALUE ..']` | layout of the units of `syn/pnr/units.mk` with the equivalence check, outside CI |
| `make pnr-table [PNR_TABLE_RUNS='run ..']` | the layout table of every unit, failing on a missing report |
| `make rtl-equiv UNIT=m` | proves the RTL of one unit equal to that of an earlier revision (`EQUIV_BASE`, main by default) |
| `make netlist-sim` | the synthesized core from unknown values through reset (`make netlist-reset-x`), and programs on the netlist (`make netlist-test`) |

Which tool runs each step, with its version, is given in `tools/README.rst`.

## Results

The figures below were measured on this revision unless a row says
otherwise. Each names the make target that measured it.

| Measure | Result | Target |
| --- | --- | --- |
| Unit and top-level tests, simulator and Verilator, and the model's own checks | 901 passed, 0 failed, with no known failure listed | `make test` |
| Top-level programs compared with the model cycle by cycle (commit log, memory image and every debug counter), beside background DMA at full rate unless the program drives the DMA itself | 533 programs, of which 102 are random on fixed seeds (8 of them with ATB sink stalls and 8 of them `rti` trials around a kernel's due packet) and 29 poll or wait for their own DMA with the model timing every transfer; 16 more break a rule on purpose and run on the model alone (counted from the run logs of `make test`) | `make test` |
| Programs at 4 lanes | 103 programs compared cycle by cycle, 37 of them random, 10 of them the fused-operation programs, 6 of them the programs of the entry order, 12 of them precise traps beside a kernel start, resume, drop or end and an `rti` that ends a kernel, and 38 of them programs that meet a kernel's first or resumed packet with an `rti`, a trap, a window or a watchpoint (Verification document, section 2.14) | `make test` |
| Fused operations at the top level: every operation, form and grain, shifts 0, 1 and the largest on the saturation ends, predicated lanes, both slots, templates rewritten by `vtm.wr` and over the AXI subordinate between two shuffle-adds, BCQ pops in tight and loose mode, interrupts and traps as they issue | 21 programs compared cycle by cycle beside background DMA, and 2 more that stop on their program error in the model; 60 cover bins of saturated results at both ends of every saturating operation and grain | `make test` (`dv/tests/lists/fused.txt`) |
| Cross-lane sum of 16 words by four `vshadd` | equal to NumPy and to the model at 16 and 4 lanes | `make sim TEST=fusedsum_s1`, `make sim TEST=fusedsum_s1_l4` |
| Every program traced, with the capture decoded into both streams and compared with the model's commit log | every program compared with the model, at 16 and at 4 lanes, with no decode skipped and no program run with the trace off; 51 of them trace programs with sink stalls, overflows, flushes, disables, sync periods, timestamps on, off and changed during the run, the trace registers read back with `apbr`, traps, interrupts, triggers, halt and step, an `rti` beside a running, ended, suspended, nested or trigger-claimed kernel, and 8 random programs with random and long sink stalls; the MODE and HANDLER bits of every SYNC, the trigger bit of every KSTART and the kernel position of every RETURN compared with the model; the unit bench of the encoder against a reference of the datasheet (`unit_trace_s1` to `_s3`, about 192,000 checks each) | `make test` |
| Line and branch coverage of the RTL over every Verilator run, and the test plan's cover points | 99.9% of lines (5,273 of 5,276) and 99.8% of branches (1,585 of 1,588) (targets 90% and 90%), 589 of 589 cover bins; per unit 99.7% to 100% of lines, the coupling control, the shuffle unit and the lanes 100% of both, the front end 100% of lines and 99.6% of branches, `mvd_trace` 99.8% of lines and 99.0% of branches | `make coverage` |
| `start_l` to first kernel packet, kernels resident, partly resident and absent | 2 cycles in all 18 `start_l` of 8 programs | `make latency` |
| Interrupt line rise to first handler packet, 1,000 randomized trials in tight mode, with a kernel running and during `wait`, `start_l` and empty-pop holds | 6 cycles in every trial | `make latency` |
| `i_sys_time` reaching an armed time to first kernel packet, 1,000 randomized trials with the time stepping by 1, by 2 to 5, and in mixed steps and holds | 4 cycles in every trial | `make latency` |
| 4096-point radix-4 FFT with block floating point as the 92-packet kernel `kb_fft`, VMEM to VMEM, QPSK input at -12 dBFS, cycles from the `start_l` to the commit of the last store | 2,239 cycles and 66.13 dB SQNR against NumPy with the data in half 0 and scratch in half 1, and the same with the halves swapped (targets 2,500 cycles and 60 dB) | `make sim TEST=fft4096`, `make sim TEST=fft4096_h1` |
| The same over seeds 1 to 30, data in half 0, every seed on the simulator | 2,239 cycles for every seed, worst 60.95 dB, mean 63.29 dB | `make fft-seeds` |
| Scalar demap of the previous symbol beside `kb_fft` of the current one, and each run alone, with the FFT data in each half | FFT alone 2,242 cycles, demap alone 2,005, the pair 2,242: the pair takes 1.000 times the longer kernel (target at most 1.05), in both placements | `make rx-chain` |
| One OFDM symbol of four antennas: four FFTs, `kb_chest` on its trigger, `kb_eq`, the demap of the previous symbol, the next symbol and the results moved by the DMA | 13,698 cycles per symbol (budget about 15,000), the four FFTs in 8,978, `kb_eq` 3,103 with the fused operations (3,621 before); FFT 59.7 to 62.7 dB per antenna, combining 56.7 dB, every demapped bit right | `make sim TEST=rx_symbol` |
| Four symbols of four antennas in alternating VMEM halves: the next symbol in and the results out by the program's own DMA channels timed by the model, the demap of every data subcarrier of the previous symbol beside the kernels from the words the DMA moved into the DMEM, `kb_chest` on its trigger in every symbol, antenna gains that make the FFT exponents differ | 13,581 cycles per symbol in steady state, symbols 1 and 2 (budget about 15,000 for four FFTs with room for channel estimation): four FFTs 8,978, `kb_chest` 1,188, `kb_eq` 3,102 with the fused operations (3,620 before); FFT 58.0 to 63.8 dB over the 16 antenna symbols, *z* / *g* 45.6 to 51.8 dB against NumPy (at least 40 dB), all 15,360 demapped resource elements (3,840 a symbol) equal to NumPy with no bit error, the demap beside the FFT within 1.000 of the FFT alone in both halves, `kb_chest` 4 cycles after its armed time in every symbol | `make rx-steady` |
| DMA full rate, AXI to VMEM and VMEM to AXI at once with free banks | a beat each way in each of 496 consecutive cycles | `make sim TEST=dma_full_rate_vmem` |
| DMA full rate, AXI to DMEM and DMEM to AXI at once in different halves | a beat each way in each of 616 consecutive cycles | `make sim TEST=dma_full_rate_dmem` |
| AXI bursts in flight with a 40-cycle AXI latency | 16, never more | `make sim TEST=dma_inflight_limit` |
| A 16-burst AXI-to-AXI copy beside four one-sided channels at full rate: bursts of other channels between two of its own (limit 14), and with ARREADY high one cycle in ten beside a local and an AXI-to-VMEM channel (limit 2, the DMA datasheet's class share) | 0 to 1, and at most 1 | `make sim TEST=dma_axi_share`, `make sim TEST=dma_class_share` |
| AXI subordinate reads and writes of the DMEM and VMEM while the DMA uses both halves at full rate, core halted | longest wait 9 cycles for a read and 4 for a write, 2 more than with the DMA idle (limit +2) | `make sim TEST=bus_sub_wait` |
| Every output port known in every cycle from the first clock edge in reset, but for the two payloads that the Interface, section 1, exempts | every program and bus test in the simulator | `make test` |
| Every SU packet and kernel packet issues once and in order across `start_l`, `wait`, `vrel`, `ibpf`, `bpush`, `bpop`, loops, interrupts, `rti` and trigger starts, and no request waits at the prefetch queue head on a kernel that waits for its copy, for every program of a 16-packet IMEM, 4 lanes | proved to depth 11, and to depth 17 through kernel suspend and resume for a fixed program | `make prove` |
| The head invariant on the I-Buff with its request sources abstracted | proved for all depths (property-directed reachability) | `make prove` |
| A held `start_l` or a resumed kernel copied within the bound of the Coupling Control, section 3.5, and a resumed kernel issuing 2 cycles after it is resident, kernels of 1 or 2 packets | proved to depth 33 and 34 (bound 22 free cycles at that size) | `make prove` |
| A shuffle or shuffle-add (zero vb) by template *t* gives the pattern last written to *t* by `vtm.wr` or the AXI subordinate, 4 lanes | proved to depth 9 | `make prove` |
| Decompressed template equals its expanded pattern, every grain, 4 lanes | proved for all depths (induction) | `make prove` |
| A `vshuf`, `vshadd`, `vshadds` or `vshsubs` returns the pattern of its template applied to va, plus or minus vb at the grain, saturated where the operation says, exactly at age 4 unless killed, 4 lanes | proved for all depths (induction at depth 6) | `make prove` |
| The trace FIFO (8 bytes, 4-byte writes) loses, duplicates and reorders no byte, and after a dropped cycle no byte is written before the next OVERFLOW | proved to depth 16 each | `make prove` |
| MMRF words read back by row and column after row and column writes, every order, 4 lanes | proved for all depths (property-directed reachability) | `make prove` |
| Unaligned VMEM loads and stores against a byte-array model, 4 lanes | proved to depth 11 | `make prove` |
| Bytes that `kb_fft` writes outside its data and scratch buffers, from the commit log of every program that calls it | none in `fft4096`, `fft4096_h1`, seeds 1 to 30, the four chain programs that run the FFT, `rx_req_lines`, `rx_symbol` (4 calls) and `rx_steady` (16 calls); the kernel before its stage 4 fix wrote 255 bytes past its scratch in every call | `make sim TEST=fft4096`, `make fft-seeds`, `make rx-chain`, `make rx-steady` |
| The model's own checks: element arithmetic, MMRF geometry of every order and shuffles at every grain at 16 and 4 lanes against NumPy, and the loop program rules | 68,113 of 68,113 arithmetic cases, 10 of 10 geometry cases, 14 of 14 rule cases | `make sim TEST=model_check` (part of `make test`) |
| AXI subordinate at the top level: illegal FIXED and WRAP lengths, unaligned WRAP starts, beats above 8 bytes and the reserved type beside their legal neighbours, DECERR ahead of them, INCR bursts across 4 KiB, with the 4 KiB rule and the answer of every burst checked | 80 cases in each of 5 windows with the core halted, and each once beside a program and four DMA channels, every answer, read beat and untouched byte as the Interface gives | `make sim TEST=bus_axi_illegal`, `make sim TEST=bus_axi_illegal_busy` |
| Mutants (92 one-line faults) | 92 killed, none waived, all by `make mutants-ci`; rows 103 and 104 drawn on trap control's rule that ESTATUS.SEQ_BUSY never shows a late trigger start, killed by `trig_edge_trap_window` and `trap_precise_seq_rti_trigger`, and the other rows of trap control at their new lines | `make mutants-ci` |
| Full core (16 lanes) at 425 MHz, ASAP7 slow corner, estimate before layout | slack +72 ps, 1,012,606 cells, 122,701 registers, 404 macros, 265,006 um2; worst path in the lane array's add-shift (the same lane array RTL gave +43, +109 and +52 ps in runs on the three revisions before) | `make synth` |
| VMEM (16 lanes, 2,048 lines per half) | 288 `fakeregfile_128x64` macros and 92,118 um2, was 128 `fakeram7_2048x39` and 440,760 um2; slack +42 ps | `make synth-unit UNIT=mvd_vmem` |
| Lint (Verilator `-Wall`, slang, format) and elaboration (no latch, loop, undriven or multiply driven net) | clean | `make lint`, `make elab` |
| `bash .ci/run` on a clean clone of 96007e4 (the RTL, tests and scripts of this revision), 6 cores (`taskset -c 2-7`, 6 jobs), beside the 2-core run below | 907 passed, 0 failed (901 tests and 6 steps, exit 0) in 20.0 minutes (limit 30 on 8 cores), of which the test step took 18.0 and the proofs 11.4 beside it; coverage, latency and 92 of 92 mutant rows killed as above | `.ci/run` |
| `bash .ci/run` on a clean clone of 96007e4, 2 cores (`taskset -c 0,1`, 2 jobs), beside the 6-core run above | 907 passed, 0 failed (exit 0) in 55.1 minutes (limit 90), of which the test step took 50.7 with the proofs beside it | `.ci/run` |

Each proof's property also runs as an assertion in every top-level simulation.

The instruction trace is checked as follows. Every program runs with the
trace on, and `dv/trace_decode.py` rebuilds both streams from the captured
ATB bytes and the load image and compares them with the model's commit log
(Verification document, section 15). The figures below were measured on this
revision.

| Measure | Result | Target |
| --- | --- | --- |
| ATB port while the encoder offers more than it carries (a SYNC due after every byte) | 4-byte transfers in 879 consecutive cycles, 4 bytes a cycle, 1.70 GB/s at 425 MHz (datasheet: 4 bytes a cycle) | `make trace-rate` |
| Largest cycle of the trace datasheet written by the encoder, and its FIFO with the port held | 58 bytes in the datasheet's 13 packets and order (datasheet: 58), 249 bytes written before the first dropped cycle (a drop needs fewer than 58 free of 256) | `make sim TEST=unit_trace_largest_s1` |

The receive-chain kernels take the cycles of the following table before and
after the fused operations, each measured with the kernel's first and last
packet in the program named. `kb_chest` is bound by the MMRF write port and
`kb_fft` by the VMEM slots, so the new operations do not shorten them.

| Kernel or figure | Program | Before | After | Target |
| --- | --- | --- | --- | --- |
| `kb_eq` | `rx_eq` | 3,622 | 3,100 | `make sim TEST=rx_eq` |
| `kb_eq` | `rx_symbol` | 3,621 | 3,103 | `make sim TEST=rx_symbol` |
| `kb_eq` | `rx_steady` | 3,620 | 3,102 | `make rx-steady` |
| `kb_chest` | `rx_symbol` | 1,188 | 1,188 | `make sim TEST=rx_symbol` |
| `kb_fft` | `fft4096` | 2,239 | 2,239 | `make sim TEST=fft4096` |
| cycles per symbol | `rx_symbol` | 14,230 | 13,698 | `make sim TEST=rx_symbol` |
| cycles per symbol, steady state | `rx_steady` | 14,113 | 13,581 | `make rx-steady` |

The "before" figures of `rx_steady` were measured on release 1.0, where it
demapped 1,920 resource elements a symbol, and those of `rx_eq` and
`rx_symbol` by the release programs on the RTL of this revision.

The unit figures of synthesis and the layout are in `syn/README.rst`. The
latency figures are measured on the simulator's commit logs (Verification
document, section Latency trials).

## Layout

`make pnr` lays out every unit of `mvd_top` (`syn/pnr/units.mk`) one after
another at 425 MHz, at the slow (WC) and fast (BC) corners, with separate
minimum and maximum delays on every port, and proves each routed netlist
equal to its RTL. The lane array runs at 1 lane, the vector memory at 4 lanes
and 512 lines, the shuffle unit and the MMRF at 4 lanes (`syn/README.rst`,
section 6). All seventeen units were laid out to the end, with every net
routed, no router DRC violation and no negative setup or hold slack at either
corner, and every routed netlist was proved equal to its RTL. The shuffle
unit was also laid out at 16 lanes, outside `make pnr`, with
`make pnr-unit UNIT=mvd_shuf PNR_PARAMS=LANES=16` on 4 cores, and met every
check with the settings of the other units. The table below
holds the latest `make pnr-unit` run of each unit (areas in square
micrometres with the macros, slack in ps). The rows of fetch, dispatch and
`mvd_ctrl` come from runs on the RTL with both the fused operations and the
trace taps, those of trap control, the coupling control and `mvd_trace` from
runs on the RTL of this revision, in which trap control keeps the sequencer
state ahead of a cancelled kernel change for ESTATUS, the sequencer ends a
running kernel at an `rti` and RETURN carries the kernel position, that of the
lane array from a run on lane array RTL that is unchanged since, those of the
shuffle unit from its runs on the carry-select add, and those of `mvd_scalar`
and `mvd_dma` from their runs after the DMEM RAM and DMA scheduler change. The other rows were printed by `make pnr-table` on RTL that
is unchanged since. After these runs the functions of `mvd_decode`,
`mvd_loop_ctl` and the AXI subordinate package and the word map of `mvd_tiu`
were rewritten with one exit each, so that the coverage tool counts them, and
`make rtl-equiv` proved `mvd_fetch`, `mvd_dispatch`, `mvd_tiu` and
`mvd_axi_sub` equal to the RTL that was laid out.

| Run | Cells | Macros | Cell area | Die area | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Unrouted | Equivalence |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| mvd_csr | 2,275 | 0 | 258.1 | 721.4 | 193.3 | 21.8 | 599.5 | 24.6 | 0 | 0 | proved |
| mvd_fetch | 27,593 | 8 | 25,187.2 | 63,186.9 | 86.1 | 29.4 | 479.1 | 3.8 | 0 | 0 | proved |
| mvd_vmem, 4 lanes, 512 lines | 45,810 | 24 | 11,894.1 | 28,628.6 | 71.9 | 35.3 | 455.3 | 21.2 | 0 | 0 | proved |
| mvd_scalar | 83,321 | 64 | 27,439.9 | 64,040.9 | 40.2 | 26.8 | 397.0 | 22.3 | 0 | 0 | proved |
| mvd_lane_array, 1 lane | 49,407 | 0 | 5,595.4 | 14,248.2 | 126.5 | 48.4 | 565.3 | 18.4 | 0 | 0 | proved |
| mvd_dispatch | 3,937 | 0 | 427.3 | 1,061.2 | 153.9 | 14.9 | 543.4 | 23.7 | 0 | 0 | proved |
| mvd_ctrl | 1,879 | 0 | 199.9 | 577.8 | 275.4 | 16.5 | 605.5 | 33.1 | 0 | 0 | proved |
| mvd_dbg | 1,605 | 0 | 175.8 | 564.6 | 449.9 | 30.4 | 690.2 | 38.6 | 0 | 0 | proved |
| mvd_counters | 2,616 | 0 | 306.0 | 932.1 | 450.4 | 39.0 | 674.8 | 40.3 | 0 | 0 | proved |
| mvd_tiu | 10,316 | 0 | 1,323.9 | 3,409.7 | 259.6 | 27.5 | 577.1 | 15.9 | 0 | 0 | proved |
| mvd_axi_sub | 12,815 | 0 | 1,476.3 | 3,469.6 | 643.6 | 18.5 | 781.7 | 24.4 | 0 | 0 | proved |
| mvd_couple | 18,760 | 4 | 3,392.5 | 8,320.9 | 132.5 | 14.4 | 496.1 | 13.6 | 0 | 0 | proved |
| mvd_vissue | 1,449 | 0 | 159.5 | 388.2 | 1,329.5 | 11.2 | 1,476.0 | 30.0 | 0 | 0 | proved |
| mvd_dma | 63,061 | 16 | 11,855.9 | 28,233.7 | 114.7 | 31.9 | 481.2 | 9.8 | 0 | 0 | proved |
| mvd_shuf, 4 lanes | 29,568 | 24 | 8,792.0 | 21,293.8 | 368.8 | 22.3 | 612.8 | 16.6 | 0 | 0 | proved |
| mvd_shuf, 16 lanes | 115,526 | 24 | 18,748.9 | 40,930.1 | 272.6 | 26.6 | 541.1 | 20.1 | 0 | 0 | proved |
| mvd_mmrf, 4 lanes | 10,711 | 0 | 1,333.4 | 3,374.7 | 598.0 | 31.8 | 751.1 | 18.3 | 0 | 0 | proved |
| mvd_trace | 34,176 | 0 | 4,196.6 | 10,386.1 | 322.1 | 40.2 | 667.7 | 12.9 | 0 | 0 | proved |

The port budgets are timed against a virtual clock that follows the unit's
own clock tree, so that ports and registers see one balanced tree as inside
the core, and the register-file macros are read with their M4 obstruction
over the whole macro (`syn/README.rst`, sections 6.2 and 6.3). Each run was
made with `make pnr-unit` on 1 to 4 cores, as
`syn/README.rst`, section 6.5, gives for each. Five units without
register-file macros (`mvd_dbg`, `mvd_counters`, `mvd_tiu`, `mvd_vissue` and
the MMRF) were laid out before that obstruction was added, which does not
change them.

The synthesized core of this revision passes the netlist checks of
`make netlist-sim` (`syn/README.rst`, section 7): started from unknown values
it leaves reset with all 39 output ports known in each of 500 cycles
(`make netlist-reset-x`), the ATB trace port among them, and four programs
(`couple_bcq_kernel` and `couple_startl_resident`, which start kernels of two
to six packets, and `dma_poll_dmem` and `dma_pairs_axi`) match the model's
commit log on the 16-lane netlist (`make netlist-test`), with the trace of the
netlist's ATB port decoded against it.

## Known Issues

Each line below is a missed target, a check not run, a documented limit, or a
weakness that a test, a probe, a review or reasoning found. None of them is a
known hang or data corruption.

- Instruction trace: a SYNC cannot be found from an arbitrary byte of the
  stream, because its header byte can also be a payload byte, so a decoder
  must start at the first byte after an enable or a reset (Instruction
  Trace, section 11). TS carries the low 32 bits of the time. The fit check
  counts 8 bytes of atoms in every cycle, so a cycle can be dropped that would
  just have fitted, and a program that writes a loop register in every cycle holds
  off the periodic SYNC. The encoder meets 425 MHz with 36 ps in
  `make synth-unit UNIT=mvd_trace`, and its slack moved between 3 and 66 ps
  over revisions of similar RTL. The FIFO proof is bounded at depth 16 on an
  8-byte FIFO, and the overflow proof at depth 16. The decoder compares the
  MODE and HANDLER bits of a SYNC at the cycle that its time gives, so with a
  time held over several cycles any of them passes, and it pairs a KSTART
  after a gap with the next claim of the same kernel. The SYNC requested when
  the SU position reaches 2,048 is reached by the unit bench only, the eight
  random programs with sink stalls all use sink seed 1 and three of them
  overflow, and the largest-cycle bench checks one cycle and one full FIFO.
  An `apbr` of TRC_STATUS is compared with the model on its reserved bits
  only, and TRC_ATID cannot be read back after a write between two traces,
  because STATUS.EMPTY decides that write. An AXI write to the IMEM while the
  core runs changes the image and is not traced. The decoder takes an ENTRY
  whose drop count exceeds the packets it walked for a stretch that began
  inside the cancel window and restarts at the next SYNC, so a kernel position
  that is too small just before a precise trap can pass unnoticed; only
  `trace_rti_cancelled` counts its precise entries to guard against this.
- Fused operations: `make pnr` lays out the shuffle unit at 4 lanes. Its
  16-lane crossbar with the adder behind it is laid out only by
  `make pnr-unit UNIT=mvd_shuf PNR_PARAMS=LANES=16` (clean at both corners,
  proved equal, hold slack 26.6 ps at the slow corner and 20.1 ps at the fast one). The `shuf_fused` proof takes free templates, so a
  shuffle-add with a non-zero vb is proved without template writes, and the
  template path is proved with vb zero (`shuf_template`). The
  model keeps AXI template writes 64 cycles from the shuffle-adds that read
  them, so closer AXI timing is tested in the shuffle unit bench only. The shuffle
  unit adds each byte for both carries and selects the carry at the element
  boundary, so an unknown byte stays in its own element in four-state
  simulation. An add-shift cannot saturate
  at the largest shift, so that shift is covered by its extreme operands.
  `kb_chest` (bound by the MMRF write port) and `kb_fft`
  (bound by the VMEM slots) are not shortened by the new operations, and no
  kernel of the chain sums across lanes, so the four-`vshadd` reduction runs
  as a test program only.
- Interrupts and traps: the core has no in-service
  priority: any enabled pending line preempts a handler that has set IE, so a
  handler holds back lower lines through IRQ_ENABLE, where the plan nested by
  priority (design review, section 11, finding 12). The packet in flight at an
  entry keeps its C record of a write of STATUS, EPC, ESTATUS or ESEQ in the
  commit log, in its commit cycle, although the entry redirects or drops that
  write. The model does not undo a prefetch request of a resume that a
  precise trap cancels.
- Coupling control: the issue-order check stops following a kernel at any
  write of ESEQ until the next claim, also where a handler saves and restores
  ESEQ unchanged, and at an `rti` that ends the kernel, so the order of the
  ESEQ kernel that such an `rti` resumes is checked by the commit log alone.
  The issue-order proof (`couple_order`) and the issue-order check excuse
  the start latency of a first kernel packet that an `rti` discards, so that
  the packet never issues afterwards is checked by the sequencer's own
  `a_rti_ends_kernel` and the commit log. A copy that was accepted for a
  resumed kernel that an `rti` then ends still lands, and in a full resident
  table it pushes out the oldest kernel (Coupling Control, section 6.3). The
  random `rti` programs (`rand_rti`) arm their trigger entries before RUN, so
  a program holds at most 8 trigger trials.
- The testbench's `a_outputs_known` requires `o_s_rresp` to be known in every
  cycle, where the Interface, section 1, lets it be unknown on a VMEM read
  beat that covers a byte never written, so a four-state test of such a read
  would fail without a fault of the core.
- Coupling control: the bound of 778 free IMEM cycles for the copy of a held
  `start_l` or a resumed kernel holds for one unbroken stretch of its wait. A
  blocked cycle, an accepted `ibpf` or trigger prefetch, or a trigger start
  ends the stretch, so a stream of such events, triggers armed over the APB
  included, can delay the kernel without bound (Coupling Control, sections
  3.5 and 10). A free cycle is one in which fetch does not read the kernel's
  IMEM block, so an SU that keeps reading that block in loose mode delays the
  copy for as long. A trigger prefetch of exactly the held `start_l`'s kernel
  is dropped, and the `start_l` requests its kernel again a few cycles later.
- Proofs: the head invariant of the prefetch queue is proved over every
  program of a 16-packet IMEM to depth 11 and without bound on the I-Buff
  with its request sources abstracted. The progress bound is proved for
  kernels of one or two packets in the first 8 I-Buff entries (depths 33 and
  34, with B = 22), and its harness leaves out traps, nested interrupts and
  debug halts. The full bound of 778 is checked by an assertion in every
  simulation only. The issue-order proof takes no trapping packet and cannot
  tell I-Buff entries copied from addresses with the same low bits. Resume
  after `rti` is proved to depth 17 for one fixed program. The template proof
  (depth 9) takes reset only at the start. The unaligned-access proof is
  bounded at depth 11 at 4 lanes with 4 lines per half, reads a flop copy of
  the bank RAM, and leaves post-modify, the external ports and parity
  injection out. Registers without reset start at zero in the proofs.
- DMA: the model does not time the AXI subordinate, so its share of the free
  cycles (one held cycle per waiting request) is checked at the ports only,
  by `bus_sub_wait` and `bus_sub_busy`, with the core halted or keeping one
  half busy, not with the core running freely. The DMEM phase of
  `bus_sub_busy` gives the same count with the sharing rule of this revision
  and with the one before it. The class share is checked at the ports against
  a limit of 2 bursts (`dma_class_share`), and the bound of 16 consecutive
  fitting cycles in the unit bench only. Program channels that run beside the
  background DMA are not timed by the model, so 16 programs compare no
  CNT_DMA_BEATS. The testbench's background fills before RUN go through the
  subordinate while background channels run, which the model does not time.
  The 32-bit wrap of the counters is covered by the counter unit testbench
  only, because the counters are read-only and a wrap takes 2^32 events.
- The IMEM prefetch still goes ahead of the AXI subordinate on an IMEM block
  without a limit, and the core keeps its priority on every memory port, so a
  program that uses a port in every cycle stalls the subordinate for as long
  as it runs (Interface, section 4.1). An IMEM packet written over AXI while
  it is being fetched may be fetched with its old contents, and partial-packet
  IMEM writes take a read-merge-write.
- Receive chain: the FFT's SQNR margin is 0.95 dB at the worst of 30 seeds,
  because the block floating point scale steps by powers of two, and the 30
  seeds run with the data in half 0 (half 1 on seed 1). `rx_steady` demaps
  the first passes of a symbol's window beside the first two FFTs of the
  symbol after the next, because the window takes about two FFTs to reach the
  DMEM. The three kernels (256 packets) do not fit
  in the I-Buff together, so each symbol copies them again (about 300 idle
  SIMD cycles). The trigger times of `rx_steady` are placed from model runs,
  and its generator fails if a `kb_chest` misses its time. Both VMEM halves
  are nearly full in that program. The steady-state figure covers symbols 1
  and 2. `rx_symbol` and the chain programs still demap a window that their
  load image places in the DMEM. A predicated-off FFT store addresses up to
  192 bytes past its buffer, and in stage 4 up to 255 bytes past its scratch
  (S + 0x3FFF to S + 0x40FE), without writing them. The model reports such a
  store into the bytes of a running DMA transfer as a program error, so
  buffers are placed apart from DMA targets, and `rx_steady` still moves the
  first 256 bytes of its equalizer words to the DMEM before the next FFT
  (Verification, sections 8.2 and 11.8). `kb_fft` now also writes the
  predicates `vp6` and `vp7`.
  The demap of `rx_steady` finishes a symbol's first passes two symbols
  later, the last symbol's demap runs about 15,000 cycles with no kernel
  beside it, and its paired loop takes 92 cycles against a bound of 91.
- The 16 banks of 8 KiB of each VMEM half are stored by line parity in two
  RAMs of 72 register-file macros each, not as 16 separate RAMs, because an
  access reaches only lines L and L + 1. Every bit of the VMEM write data
  drives 16 macro pins, so with ideal clocks and wire loads by fan-out the core
  misses by 2,908 ps before buffering (`make synth` on the RTL of this
  revision, whose log gives that figure but not the path behind it).
- Layout: the port clock carries one early and one late latency for both
  corners, so hold at the inputs is pessimistic at the slow corner. The layout
  reads copies of the register-file macro abstracts with the M4 obstruction
  over the whole macro. The GDS merge is not run. Four units of more than
  40,000 cells are laid out whole. The netlist programs run without delays
  on seed 1.
- At 4 lanes the background DMA is off, the DMA's VMEM endpoint is not compared,
  and the model reports a vector access above 32 KiB of a half instead of
  aliasing it.
- The illegal-burst tests of the AXI subordinate compare, after an illegal
  write, the 128-byte block of its first byte and the 512-byte window of the
  test only, try each WRAP length at one size, and run on seed 1. After any
  parity injection every VMEM read may be answered with SLVERR by the
  checker's rule.
- Coverage: Verilator 5.052 counts no point in a package function and reads a
  function `return` inside a case item or an `if` as never run, so the
  functions of `mvd_decode`, `mvd_loop_ctl` and the AXI subordinate package are
  written with one exit and the word map of `mvd_tiu` in an `always_comb`,
  each proved equal to the earlier RTL (`make rtl-equiv`). A `csrr` of
  CYCLE_HI is checked at the value 0 only, and the model follows APB writes
  with byte strobes clear only for CTRL. The model answers APB reads of the
  control registers only while the core is halted.
- The model follows only the loop registers when it counts the next two
  packets in issue order for the loop rule, not a taken branch, as the
  issue-order proof does. A `loop` in the END of the loop that it rewrites is
  legal in the last pass, and in an earlier pass over a body of three or more
  packets (Programming Model, section 4.5). The RTL runs such programs for the
  SU and the sequencer (`ctl_loop_end_rewrite`, `ctl_loop_end_rewrite_pass`,
  `couple_slp_end_rewrite` and the others of the Design Review, section 10). A
  `loop lp0` in an LP1 END that branches back over three or more packets is
  illegal while LP0 ends on the next address, although that END issues after
  the setup lands, because the rule counts addresses as well (Design Review,
  section 10, finding 7).
- Debug: a watchpoint match whose own packet takes a precise trap still blocks
  issue in *t* + 3, as the specification states. An APB write of START_PC with
  every byte strobe clear still ends a breakpoint's pass-over of the SU.
- Coupling control: a `loop` with a register count is illegal in a kernel
  packet, an `ibpf` that finds four prefetch requests queued is dropped without
  a trap, and a trigger prefetch that overlaps the running kernel blocks the
  requests behind it until that kernel ends.
- A load that takes a byte from a VMEM delayed-store buffer does not check its
  parity. The store-buffer depth bound of the VMEM (three entries) rests on
  reasoning and assertions in random tests, not on a proof.
- The front end evaluates a loop END two cycles ahead of issue. A `loop` that
  rewrites an active loop whose END is in the next two packets, or an LP CSR
  write fewer than 6 cycles before the END is fetched, takes effect late. The
  model reports both as program errors.
- The Verilator testbench builds use `-Wno-fatal`, so testbench style warnings
  do not fail them. The known-output assertion runs in the four-state
  simulator only.
- Mutants: the mutant build check elaborates a mutated copy in slang and the
  simulator, not in Verilator, and the mutant baselines and latency trials
  reuse the test step's runs by file times, so a test step run with another
  SEED would still be reused.

## Folders

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL and file lists (`mvd_top.f`, and `mvd_top_sim.f` with the macro models) |
| `dv/` | reference model, assembler, testbench, tests (`dv/tests/cases`), coverage |
| `doc/` | specification and unit datasheets (reStructuredText) |
| `formal/` | proofs |
| `syn/` | constraints, synthesis notes, layout settings and netlist simulation |
| `mutants/` | mutant table and scripts |
| `tools/` | tool-specific commands |
