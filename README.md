# Meilen-VDSP

Meilen-VDSP is a 16-lane VLIW vector DSP core in synthesizable SystemVerilog
for a 5G radio-unit SoC. A 256-bit packet of eight slots issues every cycle,
every operation has a fixed latency, and the core never stalls on a data
hazard, so each kernel retires every packet in a cycle that the reference
model predicts exactly. The target is 425 MHz on ASAP7.

```
            APB4 ──► mvd_ctrl (run, halt, trap status, parity injection)
  AXI4 sub 64 ──► mvd_axi_sub ──► IMEM, DMEM, VMEM (cycles the core leaves free)
                       │
  IMEM 64 KiB ──► mvd_fetch ──► mvd_dispatch ──► mvd_scalar (SRF, 2 ALUs, MAC, SAGU) ──► DMEM 64 KiB
                  (LP0, LP1)       │    ▲
                                   │    └── mvd_csr (CSRs, traps, kill, run and halt)
                                   ▼
                              mvd_vissue ──► mvd_lane_array x LANES (VRF, ALU, 2 CMACs, BFP)
                                   │                 ▲ │
                                   └──► mvd_vmem ────┘ └── store data
                                        (VAGU, 2 halves x 16 banks, rotators, parity,
                                         delayed-store buffers)
```

## Features

The following parts are built, wired into `mvd_top` and tested there:

- Fetch from a 64 KiB IMEM, taken branches with a 3-cycle target issue, two
  nested zero-overhead loops with no loop-back bubble, and trap entry and
  return (`rti`).
- Dispatch of all eight slots with every decode trap of the built units.
- Scalar unit: 64 predicated registers with full bypass, ALUs in S0 and S1, a
  32-bit MAC, the SAGU with offset, indexed and post-modify addressing, and a
  64 KiB DMEM in two halves with delayed-store buffers and load merge.
- Commit at issue + 4 and precise traps that cancel the faulting packet and
  every younger one.
- Lane array: 32 vector registers per lane, integer, saturating and complex
  ALU operations at byte, halfword and word grain, compare and select, two
  complex 16x16 MACs per lane with four 2 x 40-bit accumulators (back-to-back
  accumulation on one accumulator), butterflies with -j and two block floating
  point scale registers, reductions and vector-to-scalar moves.
- Vector memory: 256 KiB in two halves of 16 banks, unaligned 64-byte access at
  any byte offset with wrap inside a half, access sizes and predicates, the VAGU
  with linear, stride, circular and bit-reversed post-modify, byte parity with a
  precise trap, and delayed-store buffers.
- 64-bit AXI4 subordinate for loading and reading IMEM, DMEM and VMEM, and an
  APB4 port for run, halt and trap status.

Not built yet: coupling control (I-Buff, sequencer, `start_l`, `wait` in loose
mode, broadcast queue), the MMRF, the shuffle unit and template memory, the DMA
engine, the trigger and interrupt unit, and the debug features beyond run and
halt. Their operations raise the illegal-operation trap, as the Known Issues
list below says.

## Running

The CI entry is `bash .ci/run`, which runs the test command
`make lint elab test prove mutants-ci`. The targets are:

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every shipped file list |
| `make elab` | synthesis elaboration check: no latch, loop, undriven or multiply driven net |
| `make test` | every unit and top-level test, in the simulator and a subset in Verilator |
| `make sim TEST=name` | one test |
| `make prove` | every SymbiYosys proof in `formal/` |
| `make mutants`, `make mutants-ci` | the mutant table, all rows or those of `mutants/ci_units.txt` |
| `make synth`, `make synth-unit UNIT=m` | synthesis and timing of the core or of one unit |

Which tool runs each step, with its version, is given in `tools/README.rst`.

## Results

The figures below were measured on this revision. Each names the make target
that measured it.

| Measure | Result | Target |
| --- | --- | --- |
| Unit and top-level tests, simulator and Verilator | 110 passed, 0 failed | `make test` |
| Top-level programs compared with the model cycle by cycle (commit log and memory image) | 59 programs, of which 16 are random on fixed seeds | `make test` |
| Unaligned VMEM loads and stores against a byte-array model, 4 lanes | proved to depth 11 | `make prove` |
| Mutants (30 one-line faults, 15 in control logic) | 29 killed, 1 proved equivalent | `make mutants` |
| Full core (16 lanes) at 425 MHz, ASAP7 slow corner, estimate before layout | slack +56 ps, 706,444 cells, 633,149 um2 | `make synth` |
| Lint (Verilator `-Wall`, slang) and elaboration (no latch, loop, undriven or multiply driven net) | clean | `make lint`, `make elab` |
| Background DMA beside the directed programs (channels 4 to 7, AXI memory at full rate), manager-port beats per cycle from RUN to the halt | 1.00 read and 0.98 write beats a cycle over 96 program runs, lowest 0.86 (`irq_tight`) | `make test` |
| DMA full rate, AXI to VMEM and VMEM to AXI at once with free banks | a beat each way in each of 497 consecutive cycles (512-beat transfers) | `make sim TEST=dma_full_rate_vmem` |
| DMA full rate, AXI to DMEM and DMEM to AXI at once | a beat in each of 386 consecutive cycles, shared by the two directions | `make sim TEST=dma_full_rate_dmem` |
| AXI bursts in flight with a 40-cycle AXI latency | 16, never more on any test | `make sim TEST=dma_inflight_limit` |

The unit figures of synthesis are in `syn/README.rst`. The requirements'
performance targets (FFT cycles and SQNR, trigger and interrupt latency, Start_L
latency and the chained demap) are not measured yet, because their units are
not built.

## Known Issues

Each line below is a missed target, a feature not built yet, a check not run,
or a weakness that a test, a probe or reasoning found.

- Not built: coupling control (I-Buff, prefetch, sequencer, `start_l`, `vrel`,
  loose-mode `wait`, broadcast queue), the MMRF, the shuffle unit and template
  memory, the DMA engine, the trigger and interrupt unit, and debug beyond run
  and halt (step, breakpoints, watchpoints, counters). Their operations raise
  ILLEGAL (the `.vq` forms raise BCQ_EMPTY), AXI accesses to the template region
  answer SLVERR, the APB DMA and IRQ windows answer PSLVERR, CTRL.STEP does
  nothing, and the AXI manager port stays idle.
- The requirements' targets 1 to 4 (cycle match with DMA at full rate, trigger
  and interrupt latency trials, the 4096-point FFT in 2,500 cycles at 60 dB
  SQNR, Start_L latency and the chained demap) are not measured, because their
  units are not built.
- Only one of the four required proofs exists (unaligned VMEM access). It is
  bounded at depth 11 at 4 lanes with 4 lines per half, leaves post-modify, the
  external ports and parity injection out, and did not finish at depth 12
  within 15 minutes.
- `make coverage`, `make pnr`, the equivalence check of a routed netlist and the
  netlist simulation from X are not set up.
- Synthesis figures are estimates before layout. `mvd_vmem` misses by 31 ps at
  the unit level on its input-to-output path from the issue word to the CSR
  read data, which the core meets (`make synth-unit UNIT=mvd_vmem`).
- The DMEM takes 256 `fakeram7_256x32` macros, four times its capacity, because
  each byte column of 1024 x 8 bits is tiled from macros without a write mask.
- A load that takes a byte from a VMEM delayed-store buffer does not check its
  parity. The model follows the buffers cycle by cycle to predict this, and its
  reading of two unstated details (an emptied entry is dropped, a committed
  store drains from the next cycle) is given in the Verification document.
- DMA timing is not architected, so the program tests compare DMA results only
  after the halt. No program polls DONE, and the done and error events and
  interrupt lines 29 and 30 are not checked at the top level. STOP is not
  modelled and is covered only by the DMA unit testbench.
- The DMEM has one DMA port, so AXI to DMEM and DMEM to AXI share one beat a
  cycle, while the requirements ask for a beat a cycle in each direction.
- The front end evaluates a loop END two cycles ahead of issue. A `loop` that
  rewrites an active loop whose END is in the next two packets, or an LP CSR
  write fewer than 6 cycles before the END is fetched, takes effect late. The
  model does not report either case.
- An IMEM packet written over AXI while it is being fetched may be fetched with
  its old contents. Partial-packet IMEM writes take a read-merge-write, so their
  throughput is below one beat per cycle.
- The AXI subordinate waits without bound while the core uses a memory port in
  every cycle, and a half whose store buffer is not empty holds external
  accesses to the DMEM.
- The BEXP update of `vbfp` has no commit-log event, and the cycle counters are
  not compared with the model.
- At 4 lanes `vmov.s` takes its lane from fn[1:0], while the specification makes
  a lane at or above `LANES` illegal. Top-level tests run at 16 lanes only; the
  4-lane builds are covered by the unit testbenches.
- AXI FIXED and WRAP bursts and narrow transfers are answered with SLVERR and are
  not exercised at the top level. The Verilator testbench builds use
  `-Wno-fatal`, so testbench style warnings do not fail them.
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
