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
| `make test` runs (unit tests, 46 top-level tests and 13 power-cut chains, on their seeds) | all pass | 161 of 175 pass, the other 14 are the known failures below | `make test` |
| power cuts, every acknowledged LPA read back after each mount | 2,000 cuts | short chains only: 2 seeds of 2 cuts each of `top_powercut`, and one chain per directed cut case; the 2,000-cut campaign has not been run | `make test`, `make powercut` |
| mutants | every one killed | 24 killed, 4 survive (rows 15, 18, 24, 26), 2 waived, of 30 live rows | `make mutants` |
| full-size synthesis of `ppl_top`, production configuration, slow corner | 320 MHz | 541,235 cells, 439 macros, 241,411 um2; worst setup slack -933 ps (write buffer), negative also in the block manager (-462), energy unit (-330), registers (-159), command unit (-154) and recovery (-1.5), measured before the last write buffer and flash scheduler changes | `make synth` |

## Known issues

Every failing test below is listed in `dv/known_failures.txt`, which keeps it
in the run without failing CI.

- Not yet run: the 2,000-cut power-cut campaign (`make powercut`), the long
  steady-state run, and coverage and formal proofs, which are not yet part
  of CI. The short steady-state run in `make test`
  (`top_steady_state_op7`) does not finish within the 900 s test limit.
- Recovery replays about 0.38 deltas per cycle at the top level with a
  segment in 7 of 8 log pages (`chain/top_replay_rate_segments`), below the
  0.5 target. The mount unit test measures 0.52.
- After log pages rewritten up to the rewrite limit and a cut, the next mount
  replays only part of the log and the writer then programs a log block out
  of page order (`chain/top_log_rewrite_window`).
- In the shutdown dump after a DRAM write error, the energy unit's debt
  record count goes negative and its assertion fails
  (`chain/top_dram_error_shutdown`).
- `top_event_counters`: CNT_STRIPES leaves out GC programs, and writes
  acknowledged before a shutdown read unmapped after the next mount.
- `top_health_test_aged`: under saturating writes, the debt rises by one TLC
  program cost above a constant admission ceiling, because the two halves of
  a stripe hand-off reach the energy unit 16 cycles apart.
- `top_freed_superblock_reuse` and `top_gc_host_reserve` fail because of
  their stimulus: the host reserve only holds intake and does not shrink the
  free pool, and a reserve of all free superblocks but three leaves GC no
  room. Both tests are to be changed.
- Four mutants survive (rows 15, 18, 24 and 26), each a reset or default
  value or a spare field that no test observes yet. Rows 8 and 11 are waived
  as equivalent, which uses both waivers allowed.
- Timing: full-size synthesis misses 320 MHz in six units, worst in the write
  buffer's ledger (-933 ps). The write buffer did not route
  (`make pnr PNR_UNIT=ppl_wbuf`, 21,749 router violations before its RAMs
  were regrouped). A reduced-size configuration for the layout of units above
  40,000 cells is described in `doc/build.rst`, and the layout of every unit
  at that size has not been run yet.
- A GC victim retired for an uncorrectable read is logged, but recovery does
  not replay that record yet, so after a power cut it returns as a closed
  superblock.
- The block manager's top module holds more than 600 lines of logic, and the
  block manager, `ppl_pkg` and `ppl_top` are not yet Verible-formatted.
- CI takes longer than its ten-minute aim now that the GC and power-cut tests
  run in `make test`.
