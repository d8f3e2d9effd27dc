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
- Coupling control: tight and loose mode with `start_l`, `wait` and `vrel`, a
  128-packet I-Buff filled by a prefetch engine in the IMEM cycles that fetch
  leaves free, a table of four resident kernels, a micro-control sequencer with
  its own two loops, a 16-word broadcast queue, the coupling traps, interrupt
  entry that suspends a kernel and `rti` that resumes it (`doc/coupling.rst`).

- Trigger and interrupt unit: 32 edge-triggered lines with enables and fixed
  priority, the request to interrupt entry and `o_irq` to the SoC, and 8
  trigger entries that start a kernel 4 cycles after `i_sys_time` reaches their
  time or record a late event (doc/tiu.rst).
- APB register windows of the DMA, the trigger and interrupt unit and the debug
  counters, each also reached as CSRs, and debug counters of cycles, issued
  packets per stream, hold cycles by cause, late triggers and DMA beats.

Not built yet: the MMRF, the shuffle unit and template memory, the DMA engine,
and the debug features beyond run, halt and the counters. Their operations
raise the illegal-operation trap, as the Known Issues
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
| Unit and top-level tests, simulator and Verilator | 187 passed, 0 failed | `make test` |
| Top-level programs compared with the model cycle by cycle (commit log and memory image) | 121 programs, of which 24 are random on fixed seeds | `make test` |
| Unaligned VMEM loads and stores against a byte-array model, 4 lanes | proved to depth 11 | `make prove` |
| Issue order of SU and kernel packets across `start_l`, `wait`, `vrel`, `ibpf`, interrupts and `rti` | proved to depth 19 | `make prove` |
| Mutants (30 one-line faults, 15 in control logic) | 29 killed, 1 proved equivalent | `make mutants` |
| Full core (16 lanes) at 425 MHz, ASAP7 slow corner, estimate before layout | slack +56 ps, 706,444 cells, 633,149 um2 | `make synth` |
| Lint (Verilator `-Wall`, slang) and elaboration (no latch, loop, undriven or multiply driven net) | clean | `make lint`, `make elab` |
| Interrupt line rise to first handler packet, 1,000 randomized trials in tight mode, with a kernel running and during `wait`, `start_l` and empty-pop holds | 6 cycles in every trial | `make irq-latency` |
| `i_sys_time` reaching an armed time to first kernel packet, 1,000 randomized trials with the time stepping by 1, by 2 to 5, and in mixed steps and holds | 4 cycles in every trial | `make trig-latency` |
| `start_l` to first kernel packet, kernels resident, partly resident and absent | 2 cycles in all 18 `start_l` of 8 programs | `make startl-latency` |

The unit figures of synthesis are in `syn/README.rst`. The latency figures are
measured on the simulator's commit logs (Verification document, section Latency
trials). The FFT cycles and SQNR and the chained demap are not measured yet,
because their units are not built.

## Known Issues

Each line below is a missed target, a feature not built yet, a check not run,
or a weakness that a test, a probe or reasoning found.

- Not built: the MMRF, the shuffle unit and template memory, the DMA engine,
  and debug beyond run, halt and the counters (step, breakpoints,
  watchpoints). Their operations raise ILLEGAL, AXI accesses to the template
  region answer SLVERR, the APB DMA window answers PSLVERR, CTRL.STEP does
  nothing, and the AXI manager port stays idle.
- A trigger prefetch is a single pulse, and the coupling control drops it when
  its prefetch queue is full, so such a kernel may not be resident at its time
  and the trigger goes late. A `csrr` of a TIU or counter register in the commit
  cycle of a `csrw` to it returns the old value, unlike the core CSRs.
- The requirements' targets 1, 3 and the chained demap of target 4 (cycle
  match with DMA at full rate, the 4096-point FFT in 2,500 cycles at 60 dB SQNR)
  are not measured, because their units are not built. The latency trials of
  target 2 and the Start_L latency of target 4 are measured above.
- Only two of the four required proofs exist. Unaligned VMEM access is
  bounded at depth 11 at 4 lanes with 4 lines per half, leaves post-modify, the
  external ports and parity injection out, and did not finish at depth 12
  within 15 minutes. The issue order of both streams across `start_l`, `wait`
  and interrupts (`formal/couple_order.sby`) is bounded at depth 19, the least
  that holds a copied kernel, its suspension and its resume, for a program of
  fixed shape without loops, queue traffic or triggers and with a one-packet
  handler. It took 30 minutes. The same property runs as an assertion in every
  top-level simulation.
- Coupling control: a `loop` with a register count is illegal in a kernel
  packet, an `ibpf` that finds four prefetch requests queued is dropped without
  a trap, and a trigger prefetch that overlaps the running kernel blocks the
  requests behind it until that kernel ends.
- `make coverage`, `make pnr`, the equivalence check of a routed netlist and the
  netlist simulation from X are not set up.
- Synthesis figures are estimates before layout. `mvd_vmem` misses by 31 ps at
  the unit level on its input-to-output path from the issue word to the CSR
  read data, which the core meets (`make synth-unit UNIT=mvd_vmem`).
- The DMEM takes 256 `fakeram7_256x32` macros, four times its capacity, because
  each byte column of 1024 x 8 bits is tiled from macros without a write mask.
- A load that takes a byte from a VMEM delayed-store buffer does not check its
  parity. The model does not track the buffer, so it checks a byte's parity only
  once the store that wrote it is 9 or more cycles old, and takes a newer byte as
  buffered. A test whose load meets a younger injected byte that the hardware
  has already drained would differ from the model in its trap.
- The model times a prefetch against the IMEM block of the SU's next packet,
  not of the exact address that fetch presents two packets ahead, so a kernel
  copied from the block in which the SU crosses a block boundary or branches
  could arrive a cycle apart from the hardware. It does not model a trigger
  prefetch that waits at the head of the queue for the running kernel to end.
- The front end evaluates a loop END two cycles ahead of issue. A `loop` that
  rewrites an active loop whose END is in the next two packets, or an LP CSR
  write fewer than 6 cycles before the END is fetched, takes effect late. The
  model reports both as program errors, for the sequencer's loops as well.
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
