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
  AXI4 sub 64 ──► mvd_axi_sub ──► IMEM, DMEM, VMEM, templates (cycles the core leaves free)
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
```

## Features

Every unit below is built, wired into `mvd_top` and tested there against the
reference model. No unit is tied off.

- Fetch from a 64 KiB IMEM, taken branches with a 3-cycle target issue, two
  nested zero-overhead loops with no loop-back bubble, and trap entry and
  return (`rti`).
- Dispatch of all eight slots with every decode trap of the specification.
- Scalar unit: 64 predicated registers with full bypass, ALUs in S0 and S1, a
  32-bit MAC, the SAGU with offset, indexed and post-modify addressing, and a
  64 KiB DMEM in two halves with delayed-store buffers and load merge.
- Commit at issue + 4 and precise traps that cancel the faulting packet and
  every younger one in both streams.
- Lane array: 32 vector registers per lane, integer, saturating and complex
  ALU operations at byte, halfword and word grain, compare and select, two
  complex 16x16 MACs per lane with four 2 x 40-bit accumulators, butterflies
  with -j and two block floating point scale registers, reductions and
  vector-to-scalar moves.
- Matrix register file: 16 x 16 words configured as one 16x16, four 8x8 or
  sixteen 4x4 matrices, row and column access, one write and two reads a
  cycle, written by V slots and straight by vector loads, read by V slots and
  straight by vector stores (`doc/mmrf.rst`).
- Shuffle unit: 64 templates of binary source indices, expanded into one-hot
  byte selects that drive a 64 x 64 byte crossbar at byte, halfword and word
  grain, written by `vtm.wr` and by the AXI subordinate (`doc/shuffle.rst`).
- Vector memory: 256 KiB in two halves of 16 banks, unaligned 64-byte access at
  any byte offset with wrap inside a half, access sizes and predicates, the VAGU
  with linear, stride, circular and bit-reversed post-modify, byte parity with a
  precise trap, and delayed-store buffers.
- Coupling control: tight and loose mode with `start_l`, `wait` and `vrel`, a
  128-packet I-Buff filled by a prefetch engine in the IMEM cycles that fetch
  leaves free, a table of four resident kernels, a micro-control sequencer with
  its own two loops, a 16-word broadcast queue, the coupling traps, and
  interrupt entry that suspends a kernel and `rti` that resumes it
  (`doc/coupling.rst`).
- Trigger and interrupt unit: 32 edge-triggered lines with enables and fixed
  priority, `o_irq` to the SoC, and 8 trigger entries that start a kernel 4
  cycles after `i_sys_time` reaches their time or record a late event
  (`doc/tiu.rst`). `trig.arm` takes its time from a register pair or as a
  literal (`trig.arm q0, 0x1_0000, kb_chest`).
- DMA: 8 channels with 3-D descriptors, a 256-bit AXI4 manager with INCR
  bursts of up to 16 beats, no 4 KiB crossing and at most 16 bursts in flight,
  round-robin service, local ports to the VMEM and DMEM in the bank cycles the
  core leaves idle (a read and a write port on the DMEM, so both directions
  move a beat a cycle when they use different halves), done and error status
  with events to the interrupt lines, which programs poll or take as
  interrupts (`doc/dma.rst`).
- Debug: CTRL.HALT, RUN and STEP stop and resume both streams at one packet
  boundary, four breakpoints on an SU PC or a kernel packet's IMEM address halt
  before that packet issues, two watchpoints on a DMEM or VMEM byte range halt
  a fixed 3 cycles after a matching load or store issues, and DBG_CAUSE tells
  which request halted the core (`doc/interface.rst`, section 2.8).
- 64-bit AXI4 subordinate for loading and reading IMEM, DMEM, VMEM and the
  templates, and an APB4 port for run, halt, step, trap status, parity
  injection, breakpoints and watchpoints, the DMA and TIU register windows and
  debug counters of cycles, issued packets per stream, hold cycles by cause,
  late triggers and DMA beats. `include/mvd_regs.h` gives every APB register
  and CSR number.

## Running

The CI entry is `bash .ci/run`, which runs the test command
`make lint elab test latency prove mutants-ci`. The targets are:

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every shipped file list |
| `make elab` | synthesis elaboration check: no latch, loop, undriven or multiply driven net |
| `make test` | every unit and top-level test, in the simulator and a subset in Verilator |
| `make sim TEST=name` | one test |
| `make latency` | the Start_L, interrupt and trigger latency trials, measured on the simulator's commit logs |
| `make prove` | every SymbiYosys proof in `formal/` |
| `make mutants`, `make mutants-ci` | the mutant table, all rows or those of `mutants/ci_units.txt` |
| `make synth`, `make synth-unit UNIT=m` | synthesis and timing of the core or of one unit |

Which tool runs each step, with its version, is given in `tools/README.rst`.

## Results

The figures below were measured on this revision. Each names the make target
that measured it.

| Measure | Result | Target |
| --- | --- | --- |
| Unit and top-level tests, simulator and Verilator | 383 passed, 0 failed | `make test` |
| Top-level programs compared with the model cycle by cycle (commit log, memory image and every debug counter), each beside background DMA at full rate unless it opts out | 236 programs, of which 44 are random on fixed seeds, and 8 more that break a rule on purpose and run on the model alone | `make test` |
| DMA polls and completion interrupts, compared by final state | 18 programs | `make test` |
| `start_l` to first kernel packet, kernels resident, partly resident and absent | 2 cycles in all 18 `start_l` of 8 programs | `make latency` |
| Interrupt line rise to first handler packet, 1,000 randomized trials in tight mode, with a kernel running and during `wait`, `start_l` and empty-pop holds | 6 cycles in every trial | `make latency` |
| `i_sys_time` reaching an armed time to first kernel packet, 1,000 randomized trials with the time stepping by 1, by 2 to 5, and in mixed steps and holds | 4 cycles in every trial | `make latency` |
| 4096-point radix-4 FFT with block floating point, VMEM to VMEM, QPSK input at -12 dBFS | 1,783 cycles and 67.13 dB SQNR against NumPy (targets 2,500 cycles and 60 dB); 63.28 dB at the worst of seeds 1 to 30, of which 2 to 30 ran on the model | `make sim TEST=fft4096` |
| DMA full rate, AXI to VMEM and VMEM to AXI at once with free banks | a beat each way in each of 497 consecutive cycles | `make sim TEST=dma_full_rate_vmem` |
| DMA full rate, AXI to DMEM and DMEM to AXI at once in different halves | a beat each way in each of 617 consecutive cycles | `make sim TEST=dma_full_rate_dmem` |
| AXI bursts in flight with a 40-cycle AXI latency | 16, never more | `make sim TEST=dma_inflight_limit` |
| Unaligned VMEM loads and stores against a byte-array model, 4 lanes | proved to depth 11 | `make prove` |
| MMRF words read back by row and column after row and column writes, every order, 4 lanes | proved for all depths (property-directed reachability) | `make prove` |
| Decompressed template equals its expanded pattern, every grain, 4 lanes | proved for all depths (induction) | `make prove` |
| Every SU packet and kernel packet issues once and in order across `start_l`, `wait`, `vrel`, `ibpf`, interrupts and `rti` | proved to depth 19 | `make prove` |
| Mutants (54 one-line faults, 27 in control logic) | 53 killed, 1 waived | `make mutants-ci` |
| Full core (16 lanes) at 425 MHz, ASAP7 slow corner, estimate before layout | slack +11 ps, 936,085 cells, 675,579 um2 | `make synth` |
| Lint (Verilator `-Wall`, slang) and elaboration (no latch, loop, undriven or multiply driven net) | clean | `make lint`, `make elab` |

The unit figures of synthesis are in `syn/README.rst`. The latency figures are
measured on the simulator's commit logs (Verification document, section Latency
trials).

## Known Issues

Each line below is a missed target, a feature not built yet, a check not run,
or a weakness that a test, a probe or reasoning found.

- The chained demap of the requirements' target 4 is not measured, because no
  demap program exists. The FFT program is unrolled (1,779 packets) and runs in
  tight mode, so it cannot serve as a 128-packet kernel beside a scalar demap.
  Its SQNR margin is 3.3 dB at the worst of 30 seeds with -12 dBFS taken
  against a full-scale complex tone (60.54 dB on the model for seed 1 with full
  scale taken per part), and the program assumes input parts below 2^14.
  Target 1 is measured only for the directed programs that run beside the
  testbench's background DMA, which most programs do.
- DMA timing is not architected, so a program that polls DONE or takes lines
  29 and 30 is compared by its final state (memory image, final status,
  interrupt entries and `o_irq` changes, without their cycles). The cycle
  relations between DONE, the events and `o_irq` are not checked at the top
  level, and a STOP is modelled only where it lands while the channel is sure
  to be running.
- One mutant is waived: a DMA buffer slot lost on a discarded burst shows only
  after 16 discarded bursts, which no test reaches.
- Debug: a watchpoint match whose own packet takes a precise trap still blocks
  issue in *t* + 3, as the specification now states. DBG_CAUSE and START_PC are
  compared only where a program reads them. No program covers a step that both
  streams hold until a HALT ends it, a STEP or watchpoint request inside a
  decode-trap window, a breakpoint on a kernel packet that must be prefetched
  again after `rti`, a `vst.m` watchpoint, a watchpoint with LO above HI, or a
  trigger falling due while the core is halted. The random debug programs'
  kernels make no memory accesses.
- Debug counters: CNT_DMA_BEATS of the background DMA is compared with the
  testbench's own count of manager-port beats, not with the model. The 32-bit
  wrap is covered only by the counter unit testbench, and programs compared by
  final state compare no counters.
- Smaller gaps found while testing: the STATUS values that a polling program
  reads before DONE are not compared; the one-half DMEM sharing of the DMA is
  measured at its rate only in the DMA unit testbench; an APB write of START_PC
  with every byte strobe clear still ends a breakpoint's pass-over of the SU;
  `mvd_dma` times with -56 ps with ideal clocks on channel address paths,
  which the estimate with repair meets, so these paths must be watched in
  layout.
- Proofs: the unaligned-access proof is bounded at depth 11 at 4 lanes with 4
  lines per half and leaves post-modify, the external ports and parity
  injection out. The issue-order proof is bounded at depth 19 for a program of
  fixed shape without loops, queue traffic or triggers and with a one-packet
  handler. Its property also runs as an assertion in every top-level
  simulation. The shuffle proof covers decompression and the crossbar, not the
  template memory or its ports.
- Coupling control: a `loop` with a register count is illegal in a kernel
  packet, an `ibpf` that finds four prefetch requests queued is dropped without
  a trap, a trigger prefetch that overlaps the running kernel blocks the
  requests behind it until that kernel ends, one that overlaps the suspended
  kernel is dropped, and one that finds the queue full is dropped, so in both
  cases its kernel may not be resident in time and the trigger goes late.
- A `csrr` of a TIU, DMA or counter register in the commit cycle of a `csrw` to
  it returns the old value, unlike the core CSRs.
- `make coverage`, `make pnr`, the equivalence check of a routed netlist and the
  netlist simulation from X are not set up.
- Synthesis figures are estimates before layout, with the macros timed at the
  typical corner. `mvd_vmem` misses by 31 ps at the unit level on a path that
  the core meets (`syn/README.rst`).
- The DMEM takes 256 `fakeram7_256x32` macros, four times its capacity, because
  each byte column of 1024 x 8 bits is tiled from macros without a write mask.
- A load that takes a byte from a VMEM delayed-store buffer does not check its
  parity. The model follows the buffers cycle by cycle to predict this, and its
  reading of two unstated details (an emptied entry is dropped, a committed
  store drains from the next cycle) is given in the Verification document.
- The front end evaluates a loop END two cycles ahead of issue. A `loop` that
  rewrites an active loop whose END is in the next two packets, or an LP CSR
  write fewer than 6 cycles before the END is fetched, takes effect late. The
  model reports both as program errors, for the sequencer's loops as well.
- An IMEM packet written over AXI while it is being fetched may be fetched with
  its old contents. Partial-packet IMEM writes take a read-merge-write, so their
  throughput is below one beat per cycle.
- The AXI subordinate waits without bound while the core uses a memory port in
  every cycle or the DMA uses both DMEM halves at full rate, and a half whose
  store buffer is not empty holds external accesses to the DMEM.
- AXI FIXED and WRAP bursts and narrow transfers are answered with SLVERR and are
  not exercised at the top level. The Verilator testbench builds use
  `-Wno-fatal`, so testbench style warnings do not fail them.
- The top-level testbench runs at 16 lanes only. The 4-lane behaviour of the
  MMRF, the shuffle unit and `vmov.s` is covered by their unit testbenches and
  the model's own check against NumPy.
- The store-buffer depth bound of the VMEM (three entries) rests on reasoning
  and assertions in random tests, not on a proof.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL and file lists (`mvd_top.f`, and `mvd_top_sim.f` with the macro models) |
| `dv/` | reference model, assembler, testbench, tests (`dv/tests/cases`) |
| `doc/` | specification and unit datasheets (reStructuredText) |
| `formal/` | proofs |
| `syn/` | constraints and synthesis notes |
| `mutants/` | mutant table and scripts |
| `tools/` | tool-specific commands |
