# Pipal-PLP

Pipal-PLP is the flash translation layer and power-loss protection of an
enterprise NVMe SSD controller, written in SystemVerilog. It maps 4 KiB logical
pages over 64 NAND dies on 8 channels through a map in DRAM, journals every map
change to a metadata log in flash, and acknowledges a write only when a
fixed-point estimate of the holdup energy covers the dump that would make it
durable. The map is handled as a renaming table: a buffered write installs a
buffer tag, a program completion replaces the tag only if the map still holds
it, and every delta carries the old address, as a history buffer does.

```
             command (AXI4-Stream)          completion (AXI4-Stream)
                    |                               ^
                    v                               |
 APB4 --> ppl_csr  ppl_cmd  intake, checks, trim, hazard tracker, completions
   irq <--   |      |  ^           |            ^
             |      v  |           | commits    | releases
             |     ppl_map  in-order map pipeline ----> ppl_wbuf  ledger,
             |      |   \  deltas                        stripes, release gate
             |      |    +------> ppl_jrnl  log pages, CRC-32C,  |
             |      |    +------> ppl_blk   superblocks, counts  | placement
             |      |             snapshots, anchors    |  erases|
             |      v                  |                v        v
   DRAM <== AXI arbiter (map, log, recovery)        ppl_fop  per-die queues
   (map, slots, log buffers)                           |  ^
                                                       v  |
                                      8 flash channel request and status queues
 power_fail --> ppl_dump  five-phase dump     ppl_nrg  energy estimate, debt,
 ADC samples ----------------------------->            admission, health test
                ppl_rcv  format, mount and replay     ppl_gc  victim sweep, relocation
```

## Features

Every unit below is connected at the top level and runs in the top-level
testbench, except where the known issues say otherwise.

- Command intake of one WRITE, READ or TRIM descriptor per cycle, with its own
  completion status for every check, slot ownership, background trim
  expansion in chunks of one log page, and a 64-entry hazard tracker with a
  segment lock and a trim range.
- In-order map pipeline with 64 operations in flight against DRAM: lookup,
  tag install with the old value kept or inherited, conditional commit,
  conditional remap, trim and write-only replay, with strobed entry writes.
- Write-buffer ledger with stripe assembly per stream into 16-unit programs,
  idle padding, program-failure return and a single slot release gate.
- Block manager with valid counts at one delta per cycle, per-superblock
  pending commits and GC relocations, release on the durable sequence, a
  read drain before erase, erase before open, a free pool handed out in
  freeing order, and the GC sweep port.
- Flash scheduler with a queue per die, two data places and one log place per
  die, per-die priority, erase ordering on each (die, block), and failure
  handling.
- Metadata log with a 64-bit record sequence, staging SRAM, page assembly
  with CRC-32C, one log page per channel in flight, rewrite of failed pages,
  segment snapshots, block summaries, anchors in mirror pairs and log reclaim.
- Energy estimator, dump debt and admission for every step that raises the
  debt, and the capacitor health measurement.
- GC with a cost-benefit sweep compared by cross-multiplication, victim
  reads, relocation through the GC stream and conditional remap.
- Dump sequencer with the power-fail synchronizer, filter and latch, and the
  five phases in order.
- Format, and mount with anchor search, the mount-number page rule, checked
  staging and replay. Each mount closes or frees the dump superblock of the
  mount before it.
- Power cuts at the top level: a chain of simulator runs, one per cut, each
  restarting the block from random state on the flash the previous run left,
  mounting and reading back every acknowledged LPA against the reference
  model (`make test` runs short chains, `make powercut` the long campaign).
- APB4 registers, interrupts and event counters, with a C register header in
  `sw/include/ppl_regs.h`.

## Build and test

The test command is `make ci`, which runs lint, synthesis lint, the mutants of
the units that have joined and every test, and ends with a line
`N passed, N failed`. `.ci/run` installs what is missing and calls it. The
tools behind each step, and their versions, are listed in `tools/README.rst`.
The targets are described in `doc/build.rst`.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped build |
| `make elab` | synthesis lint: no latch, loop, undriven or multiply driven net |
| `make test` | unit and top-level tests on fixed seeds, assertions on |
| `make mutants` | the one-line faults of the mutant table, each on a copy |
| `make model` | the Murphi protocol models (outside CI); both run to completion with no error, in about a minute each |
| `make synth` | synthesis at the ASAP7 slow corner (outside CI) |
| `make pnr PNR_UNIT=u` | layout and equivalence of one unit (outside CI) |

## Measured results

Figures are printed by the named make target, on the test configuration
unless the row says otherwise.

| figure | target | measured | make target |
|---|---|---|---|
| map operations in flight | 64 | 64 | `make test T=map` |
| map lookups per cycle, 120-cycle DRAM | none stated | 0.48 | `make test T=map` |
| map read-modify-write operations per cycle | none stated | 0.256 | `make test T=map` |
| replay, deltas per cycle, 120-cycle DRAM, a segment in every page | at least 0.5 | 0.52 (0.47 when LPAs repeat within 64 deltas) | `make test T=rcv_mount` |
| energy estimate against the double model, every ADC code | within 0.25%, never above | 0.0087%, never above | `make test T=nrg` |
| capacitance measurement, 20% to 100% of nominal | within 1% | 0.29% | `make test T=nrg` |
| clock, `ppl_map` placed and routed alone, both corners | 320 MHz | met, worst setup +386 ps, worst hold +9.5 ps | `make pnr PNR_UNIT=ppl_map` |
| top-level tests | all pass | 38 of 40 runs (20 tests, 2 seeds) | `make test` |
| mutants | every one killed | 21 killed, 7 survived, 2 waived, of 30 | `make mutants` |

## Known issues

- `top_freed_superblock_reuse` fails: in its run no superblock emptied by
  overwrites is released and erased again, so reuse is never reached. The
  cause is not found yet.
- Seven mutants survive (rows 15, 17, 18, 20, 24, 26 and 27 of the mutant
  table). Five change reset or default values that no test can see yet, one
  a spare field of a GC read that the GC testbench does not check, and one
  the sticky DRAM error flag of recovery's log reader, whose effect the mount
  testbench also sees through another path. Each needs a test or an
  equivalence proof. Rows 8 and 11 are waived as
  equivalent, which uses both waivers allowed.
- No top-level test mounts yet. Mount is tested against models of its peers
  in its own testbench, and the top-level reset test formats again instead.
- Not yet written or run: the 2,000 power cuts, the 8 MiB dump energy run,
  the steady-state run at 7% overprovisioning, the health test at the top
  level, and the top-level tests named "not yet written" in the design review
  table.
- Coverage and formal proofs are not yet part of CI. Every unit is now at the
  top level, so both join next.
- Timing is measured per unit by synthesis alone (`make synth`), where the
  flash scheduler missed 320 MHz by about 240 ps and recovery by 2 ps. The
  write buffer did not route (`make pnr PNR_UNIT=ppl_wbuf`, 21,749 router
  violations). The command unit, write buffer, recovery and flash scheduler
  each exceed 40,000 cells, and no reduced-size configuration exists yet.
  The whole top has not been synthesized.
- The message protocol model found that a GC relocation must count in its
  victim's pending count from its check until its remap retires, or a remap
  can land on a PPA that was freed and written again. The block manager does
  not count it yet. The model's log-space rules (held GC relocation starts at
  the log reserve, free log space counted in pages) are not in the design
  yet either, and its counterexamples are not yet directed tests.
- A GC victim retired for an uncorrectable read is not logged, so after a
  power cut it returns as a closed superblock.
- Each mount leaves the previous dump superblock reserved.
- A snapshot that receives a DRAM error beat takes those entries as
  unmapped. The log stops on the error, so the segment never becomes
  durable.
- The design document does not yet describe the block manager's mount and
  sweep ports, the mount sequence as built, the log writer's idle page close
  or its replay start by checkpoint round.
- The block manager's top module holds more than 600 lines of logic.
- The Verilator build of the energy unit's test takes over ten minutes.
