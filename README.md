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
  debt, including the close of every host or dump stripe, and the capacitor
  health measurement.
- GC with a cost-benefit sweep compared by cross-multiplication, victim
  reads, relocation through the GC stream and conditional remap.
- Dump sequencer with the power-fail synchronizer, filter and latch, and the
  five phases in order.
- Format, and mount with anchor search, the mount-number page rule, checked
  staging and replay. Each mount closes or frees the dump superblock of the
  mount before it, continues the log on good dies only, and ends with
  `MOUNT_FAILED` on a fatal fault.
- Power cuts at the top level: a chain of simulator runs, one per cut, each
  restarting the block from random state on the flash the previous run left,
  mounting and reading back every acknowledged LPA against the reference
  model (`make test` runs short chains, `make powercut` the long campaign).
- APB4 registers, interrupts and event counters, with a C register header in
  `sw/include/ppl_regs.h`.

## Build and test

The test command is `make ci`, which runs lint, synthesis lint, the C model's
self-test, the formal proofs, the mutants of every unit and every test, and
ends with a line `N passed, N failed`. `.ci/run` installs what is missing and
calls it. The tools behind each step, and their versions, are listed in
`tools/README.rst`. The targets are described in `doc/build.rst`.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped build |
| `make elab` | synthesis lint: no latch, loop, undriven or multiply driven net |
| `make test` | unit and top-level tests and short power-cut chains on fixed seeds, assertions on |
| `make formal` | the SymbiYosys proofs, each with its covers |
| `make mutants` | the one-line faults of the mutant table, each on a copy |
| `make coverage` | every test in Verilator with line, branch and cover-point coverage (outside CI) |
| `make powercut` | the power-cut campaign, `POWERCUT_CUTS` cuts on each seed of `dv/top/powercut_seeds` (outside CI) |
| `make steady` | the long steady-state run at 7% overprovisioning (outside CI) |
| `make dump8m` | the 8 MiB dump with GC relocating at the cut (outside CI) |
| `make model` | the Murphi protocol models (outside CI) |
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
| replay in the mount unit test, deltas per cycle | at least 0.5 | 0.96, and 0.96 when LPAs repeat densely | `make test T=rcv_mount` |
| replay at the top level, deltas per cycle, 120-cycle DRAM, a segment in most pages | at least 0.5 | 0.478 | `make test T=chain/top_replay_rate_segments` |
| energy estimate against the double model, every ADC code | within 0.25%, never above | 0.0087%, never above | `make test T=nrg` |
| capacitance measurement, 20% to 100% of nominal | within 1% | 0.23% | `make test T=nrg` |
| `make test` runs (unit tests, 48 top-level tests and 19 power-cut chains, on their seeds) | all pass | on this version before it was merged: all 63 unit-test runs and 86 of the 96 top-level runs passed and none failed; the rest and the chains had not finished on the loaded machine | `make test` |
| power cuts, every acknowledged LPA read back after each mount | 2,000 cuts | a first run of the campaign, on the RTL before the last merges, has made 157 cuts over 8 seeds, all passing; the campaign has not finished | `make powercut` |
| mutants | every one killed | 26 killed, 1 proved equivalent (row 15), 1 survives (row 18), 2 waived, of 30 rows | `make mutants` |
| formal proofs | all proved | 3 of 4: hazard tracker ordering by k-induction (depth 3), map entry rule bounded (depth 18), dump progress bounded (depth 200); the block manager's erase safety is not proved | `make formal` |
| synthesis of each unit alone, production configuration, slow corner, bare netlist | 320 MHz | met in every unit: worst slack `ppl_map` +76 ps, `ppl_blk` +59 ps, `ppl_nrg` +24 ps, `ppl_rcv` +58 ps, `ppl_wbuf` +85 ps, `ppl_cmd` +184 ps, `ppl_jrnl` +244 ps, `ppl_gc` +351 ps, `ppl_fop` +368 ps, `ppl_csr` +490 ps, `ppl_dump` +617 ps | `make synth.UNIT` |
| layout of `ppl_blk` alone, reduced configuration, both corners | 320 MHz, no violation | routed with no violation, setup +115 ps and +383 ps, hold +73 ps and +16 ps, equivalence proved | `make pnr PNR_UNIT=ppl_blk` |

## Known issues

Every failing test, proof or mutant below is listed in
`dv/known_failures.txt`, which keeps it in the run without failing CI.

- Replay at the top level runs at 0.478 deltas per cycle
  (`make test T=chain/top_replay_rate_segments`), below the 0.5 target. The
  mount unit test, whose map answers at once, reaches 0.96. At the top the
  step is bound by the DRAM's acceptance of map writes and by gaps in
  recovery's supply of replays between pages.
- A run of unclean stops, each before a checkpoint round completes, costs log
  space that only a completed round gives back. `LOG_RESERVE` at its reset
  value of 32 is 2 pages short of the bound that makes any number of such
  stops safe in the test configuration, and in production the bound (about
  one round, 228,908 pages) cannot be met by a log of 12 superblocks, which
  holds two rounds. The rule and its numbers are in the design document,
  section Log space. A larger log or a replay start that follows segments rather than
  rounds would close it.
- Seed 2 of the power-cut chain at an anchor erase
  (`make test T=chain/top_anchor_rollover_cut`) fails: in a log superblock
  whose pass saw six dies fail, the writer left the other two dies unwritten
  after the first row, nothing durable names them, and the mount continues
  the log on one of them out of page order. The recovery rules have no case
  for a die whose earlier pages of the pass are unwritten.
- The block manager's erase-safety proof is not proved: induction does not
  end in the time limit and the bounded pass reaches no erase. The map proof
  and the dump-progress proof are bounded (depths 18 and 200), not complete.
- Mutant row 18 (reset value of the estimator's code register) survives. No
  port shows it, and the equivalence checker gave no answer on it.
- Coverage (`make coverage`) is outside CI: it runs every test a second time
  in Verilator, and CI with it takes more than twice its half-hour aim.
- CI takes longer than its half-hour aim on a loaded machine.
- `make coverage` has completed for the unit tests only, before the last
  timing changes: 97.1% of lines and 96.5% of branches of the RTL. Its
  top-level part, which holds the plan's cover points, has not completed.
- The 2,000-cut campaign (`make powercut`) has not finished. The cuts made
  so far all pass (table above).
- The long steady-state run (`make steady`) has not finished. At 971,073 of
  its 2,166,189 host writes (1.3 passes over the 722,063 LPAs), with GC
  running without pause (1,673 victims) and a write amplification of 3.4,
  every checkpoint's rebuild of the map and superblock states matched the
  block. The short run in `make test` covers the same checks.
- Synthesis of `ppl_top` at full size has not been repeated on this version.
  Each unit alone meets the clock (table above). The layout of `ppl_blk`
  runs on this version; the layouts of the other units ran on earlier RTL.
- Synthesis warns that some indexed reads can run past the end of their
  array (`ppl_csr`, the recovery reader and the 1R1W RAM wrapper). Each read
  is guarded by a range check, so none happens in operation.
- Row 20 of the design review table names a test of discarded pages across two
  later mounts, `top_discarded_pages_remount`, that is not yet written.
