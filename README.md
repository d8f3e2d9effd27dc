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
```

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
  vector-to-scalar moves.
- Matrix register file: 16 x 16 words configured as one 16x16, four 8x8 or
  sixteen 4x4 matrices, row and column access, written by V slots and straight
  by vector loads, read by V slots and straight by vector stores
  (`doc/mmrf.rst`).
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
  (`doc/tiu.rst`).
- DMA: 8 channels with 3-D descriptors, a 256-bit AXI4 manager with INCR
  bursts of up to 16 beats, no 4 KiB crossing and at most 16 bursts in flight,
  round-robin service, local ports to the VMEM and DMEM in the bank cycles the
  core leaves idle, and done and error status with events to the interrupt
  lines. The cycle of every step, of DONE, STATUS, the events and `o_irq` is
  architected from the manager-port handshakes and the free memory cycles
  (`doc/dma.rst`, section 7).
- Debug: CTRL.HALT, RUN and STEP stop and resume both streams at one packet
  boundary, four breakpoints on an SU PC or a kernel packet's IMEM address,
  two watchpoints on a DMEM or VMEM byte range, and DBG_CAUSE
  (`doc/interface.rst`, section 2.8).
- 64-bit AXI4 subordinate for loading and reading IMEM, DMEM, VMEM and the
  templates, with INCR, FIXED and WRAP bursts, narrow and unaligned beats, and
  an APB4 port for run, halt, step, trap status, parity injection, breakpoints
  and watchpoints, the DMA and TIU register windows and debug counters.
  `include/mvd_regs.h` gives every APB register and CSR number.
- Receive-chain kernels in the core's assembly, as test programs: `kb_fft`
  (the 4096-point radix-4 FFT with block floating point, 90 packets run by the
  sequencer), `kb_chest` (least-squares channel estimation at the pilots,
  started by a trigger), `kb_eq` (maximum-ratio combining of four antennas
  with linear interpolation of the channel) and a scalar QPSK and 16-QAM hard
  demap (`doc/verification.rst`, sections 8 and 11).

## Running

The CI entry is `bash .ci/run`, which runs the test command
`make lint elab test coverage latency prove mutants-ci`. The targets are:

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every shipped file list, and the format check of every RTL file |
| `make elab` | synthesis elaboration check: no latch, loop, undriven or multiply driven net |
| `make test` | every unit and top-level test, in the simulator, a subset in Verilator, and the random programs at 4 lanes |
| `make coverage` | line, branch and cover-point coverage of the Verilator runs, against 90% of lines and branches |
| `make sim TEST=name` | one test |
| `make latency` | the Start_L, interrupt and trigger latency trials, measured on the simulator's commit logs |
| `make prove` | every SymbiYosys proof in `formal/` |
| `make mutants`, `make mutants-ci` | the mutant table, all rows or those of `mutants/ci_units.txt` |
| `make fft-seeds` | the FFT benchmark on seeds 1 to 30 in the simulator |
| `make rx-chain` | the chained demap beside the FFT, and each of the two alone |
| `make synth`, `make synth-unit UNIT=m` | synthesis and timing of the core or of one unit |
| `make pnr`, `make pnr-unit UNIT=m` | layout of the units of `syn/pnr/units.mk` with the equivalence check, outside CI |
| `make netlist-sim` | the synthesized core from unknown values through reset, and a program on the netlist (which does not run yet) |

Which tool runs each step, with its version, is given in `tools/README.rst`.

## Results

The figures below were measured on this revision. Each names the make target
that measured it.

| Measure | Result | Target |
| --- | --- | --- |
| Unit and top-level tests, simulator and Verilator | 483 passed, 0 failed | `make test` |
| Top-level programs compared with the model cycle by cycle (commit log, memory image and every debug counter), beside background DMA at full rate unless the program drives the DMA itself | 290 programs, of which 50 are random on fixed seeds and 23 poll or wait for their own DMA with the model timing every transfer; 9 more break a rule on purpose and run on the model alone | `make test` |
| Random programs of every area at 4 lanes | 29 programs compared cycle by cycle | `make test` |
| Line and branch coverage of the RTL over every Verilator run, and the test plan's cover points | 97.9% of lines and 99.8% of branches (targets 90% and 90%), 429 of 429 cover bins | `make coverage` |
| `start_l` to first kernel packet, kernels resident, partly resident and absent | 2 cycles in all 18 `start_l` of 8 programs | `make latency` |
| Interrupt line rise to first handler packet, 1,000 randomized trials in tight mode, with a kernel running and during `wait`, `start_l` and empty-pop holds | 6 cycles in every trial | `make latency` |
| `i_sys_time` reaching an armed time to first kernel packet, 1,000 randomized trials with the time stepping by 1, by 2 to 5, and in mixed steps and holds | 4 cycles in every trial | `make latency` |
| 4096-point radix-4 FFT with block floating point as the 90-packet kernel `kb_fft`, VMEM to VMEM, QPSK input at -12 dBFS, cycles from the `start_l` to the commit of the last store | 2,237 cycles and 66.13 dB SQNR against NumPy (targets 2,500 cycles and 60 dB) | `make sim TEST=fft4096` |
| The same over seeds 1 to 30, every seed on the simulator | 2,237 cycles for every seed, worst 60.95 dB, mean 63.29 dB | `make fft-seeds` |
| Scalar demap of the previous symbol beside `kb_fft` of the current one, and each run alone | FFT alone 2,240 cycles, demap alone 2,005, the pair 2,240: the pair takes 1.000 times the longer kernel (target at most 1.05) | `make rx-chain` |
| One OFDM symbol of four antennas: four FFTs, `kb_chest` on its trigger, `kb_eq`, the demap of the previous symbol, the next symbol and the results moved by the DMA | 14,219 cycles per symbol (budget about 15,000), the four FFTs in 8,970; FFT 59.7 to 62.7 dB per antenna, combining 56.7 dB, every demapped bit right | `make sim TEST=rx_symbol` |
| DMA full rate, AXI to VMEM and VMEM to AXI at once with free banks | a beat each way in each of 497 consecutive cycles | `make sim TEST=dma_full_rate_vmem` |
| DMA full rate, AXI to DMEM and DMEM to AXI at once in different halves | a beat each way in each of 617 consecutive cycles | `make sim TEST=dma_full_rate_dmem` |
| AXI bursts in flight with a 40-cycle AXI latency | 16, never more | `make sim TEST=dma_inflight_limit` |
| Every SU packet and kernel packet issues once and in order across `start_l`, `wait`, `vrel`, `ibpf`, `bpush`, `bpop`, loops, interrupts, `rti` and trigger starts, for every program of a 16-packet IMEM, 4 lanes | proved to depth 11, and to depth 17 through kernel suspend and resume for a fixed program | `make prove` |
| A shuffle by template *t* gives the pattern last written to *t* by `vtm.wr` or the AXI subordinate, 4 lanes | proved to depth 9 | `make prove` |
| Decompressed template equals its expanded pattern, every grain, 4 lanes | proved for all depths (induction) | `make prove` |
| MMRF words read back by row and column after row and column writes, every order, 4 lanes | proved for all depths (property-directed reachability) | `make prove` |
| Unaligned VMEM loads and stores against a byte-array model, 4 lanes | proved to depth 11 | `make prove` |
| Mutants (54 one-line faults, 27 in control logic) | 54 killed, none waived | `make mutants-ci` |
| Full core (16 lanes) at 425 MHz, ASAP7 slow corner, estimate before layout | slack +57 ps, 953,726 cells, 244 macros, 607,191 um2 | `make synth` |
| Lint (Verilator `-Wall`, slang, format) and elaboration (no latch, loop, undriven or multiply driven net) | clean | `make lint`, `make elab` |
| `bash .ci/run` on a clean clone, 8 cores | 489 passed, 0 failed in 32 minutes, of which the test step took 24 | `.ci/run` |

Each proof's property also runs as an assertion in every top-level simulation.

The unit figures of synthesis and the layout are in `syn/README.rst`. The
latency figures are measured on the simulator's commit logs (Verification
document, section Latency trials).

## Layout

`make pnr` lays out the units of `syn/pnr/units.mk` one after another at
425 MHz, at the slow (WC) and fast (BC) corners, and proves each routed netlist
equal to its RTL. The lane array runs at 1 lane, the vector memory at 4 lanes
and 512 lines, the shuffle unit and the MMRF at 4 lanes (`syn/README.rst`,
section 6). The runs that reached the end are listed below
(slack in ps, printed by `syn/pnr/layout_table.py`).

| Run | Cells | Macros | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Unrouted | Equivalence |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| mvd_csr | 2,087 | 0 | 207.4 | 17.9 | 587.0 | 11.2 | 0 | 0 | proved |
| mvd_fetch | 36,273 | 8 | -52.5 | 39.9 | 513.0 | 17.5 | 0 | 0 | proved |
| mvd_lane_array, 1 lane | 47,220 | 0 | 138.4 | 59.9 | 556.2 | 26.9 | 0 | 0 | proved |
| mvd_dispatch | 4,005 | 0 | 145.9 | 26.6 | 553.2 | 14.7 | 0 | 0 | proved |
| mvd_ctrl | 1,912 | 0 | 312.6 | 18.5 | 639.9 | 12.5 | 0 | 0 | proved |
| mvd_dbg | 1,652 | 0 | 487.7 | 25.5 | 729.7 | 17.3 | 0 | 0 | proved |
| mvd_counters | 2,784 | 0 | 482.4 | 56.1 | 720.7 | 26.9 | 0 | 0 | proved |
| mvd_tiu | 11,057 | 0 | 351.6 | 69.9 | 658.6 | 25.8 | 0 | 0 | proved |

The runs of the fetch unit and the lane array were made before their timing
changes of this revision, and those of the counters and the TIU before the
change of their CSR read in the commit cycle of a write.

## Known Issues

Each line below is a missed target, a step not finished, a check not run, or a
weakness that a test, a probe or reasoning found.

- `bash .ci/run` took 32 minutes on 8 cores, above the aim of 30, and its
  test step 24 minutes, above the aim of about 10. The longest single job is
  the Verilator build of the system testbench with line, branch and cover
  point counting (about 11 minutes beside the other jobs, at -O0). The run on
  a machine with 2 cores was not measured and will take well over an hour.
- `make pnr` is not finished, so release 1.0 is not stated. Eight of the
  fifteen units of `syn/pnr/units.mk` were laid out to the end at both
  corners with the routed netlist proved equal to the RTL. `mvd_fetch` missed
  setup at the slow corner in both of its runs (best figure -6.9 ps, on paths
  from the CSR write port, which were shortened in the RTL afterwards and have
  not been laid out again). `mvd_vmem` at 4 lanes and 512 lines missed setup
  by 204 ps on the parity trap output and hold on 2,711 input-fed registers
  after global routing (one run). `mvd_scalar` was stopped before routing.
  `mvd_axi_sub`, `mvd_couple`, `mvd_vissue`, `mvd_shuf`, `mvd_mmrf` and
  `mvd_dma` were not laid out (`syn/README.rst`, section 6.4).
- No program runs on the synthesized netlist yet. The trace nets that the
  testbench reads now survive synthesis, but the netlist top that
  `syn/sim/netlist_top.py` builds still looks them up under the unit output
  names and stops (`make netlist-build`). The reset check from unknown values
  passes (`make netlist-reset-x`).
- The `make synth` figure of the core was taken before the last change of
  `mvd_ibuf`, whose own unit run meets with 41 ps.
- A trigger prefetch that overlaps a kernel which must be copied again after
  `rti` can hang the core without a trap: the trigger prefetch waits at the
  queue head for that kernel to end, while the kernel waits for its copy
  (design review record, section 6, finding 1, open). A second open point of
  that review is which entry leaves a full resident table when an accepted
  request removes an overlapping entry in the cycle a descriptor enters.
- The FFT's SQNR margin is 0.95 dB at the worst of 30 seeds, because the block
  floating point scale steps by powers of two. `kb_fft` needs its data in VMEM
  half 0 and its scratch in half 1, so the next symbol, which the DMA brings
  into half 1, cannot be transformed in place there. The chain and symbol
  programs, which run beside the background DMA, demap a window that their load
  image places in the DMEM, and only `rx_dma_demap` takes its demap input
  from the DMA. The combining is not exercised with unequal FFT exponents.
- DMA: program channels that run beside the background DMA are not timed by the
  model, so 16 programs compare no CNT_DMA_BEATS. A two-sided AXI-to-AXI burst
  needs two credits at once, so beside the one-sided background bursts such a
  channel moves slowly (16 bursts took about 31,000 cycles in a probe). The
  32-bit wrap of the counters is covered by the counter unit testbench only,
  because the counters are read-only and a wrap takes 2^32 events.
- At 4 lanes the background DMA is off, the DMA's VMEM endpoint is not compared,
  and the model reports a vector access above 32 KiB of a half instead of
  aliasing it. That the AXI subordinate reaches only bytes 0 to 15 of each
  64-byte AXI line at 4 lanes follows from the specification but is not stated
  in it.
- The SLVERR answers to illegal FIXED and WRAP bursts are tested in the unit
  testbench only, and the testbench's subordinate checker does not check the
  4 KiB rule.
- Coverage: Verilator 5.052 counts a case item or an `if` whose body is a
  function `return` as never run, and does not count the constant word map of
  `mvd_tiu`, so these lines are reported as unhit (`mvd_decode`, `mvd_loop_ctl`,
  `mvd_axi_sub`, `mvd_tiu`). A `csrr` of CYCLE_HI and an APB write of CTRL with
  byte strobe 0 clear are not run.
- Proofs: the issue-order proof is bounded at depth 11 for programs of a
  16-packet IMEM that repeats every 16 packets, so it cannot tell an I-Buff
  entry copied from an address with the same low bits, and it takes no trapping
  packet. Resume after `rti` is proved to depth 17 for one fixed program. The
  template proof (depth 9) takes reset only at the start. The unaligned-access
  proof is bounded at depth 11 at 4 lanes with 4 lines per half and leaves
  post-modify, the external ports and parity injection out. Registers without
  reset start at zero in the proofs.
- The model checks the loop rule only against the next two addresses in
  issue order, so a loop packet at the END of the active loop that it rewrites,
  with a two-packet body, is not reported.
- `mvd_dma` meets with 2 ps by the synthesis estimate, on CSR read paths. The
  VMEM uses 9 of the 39 bits of each of its 128 `fakeram7_2048x39` macros. The
  last flags `o_s_rlast` and `o_m_wlast` are unknown after reset while their
  valid is low.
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
- An IMEM packet written over AXI while it is being fetched may be fetched with
  its old contents. Partial-packet IMEM writes take a read-merge-write, so their
  throughput is below one beat per cycle. The AXI subordinate waits without
  bound while the core uses a memory port in every cycle or the DMA uses both
  DMEM halves at full rate.
- The Verilator testbench builds use `-Wno-fatal`, so testbench style warnings
  do not fail them.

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
