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
| replay in the mount unit test, deltas per cycle | at least 0.5 | 0.96, and 0.96 with every LPA repeating | `make test T=rcv_mount` |
| replay at the top level, deltas per cycle, 120-cycle DRAM with backpressure, full pages with segments | at least 0.5 | 0.542 | `make test T=chain/top_replay_rate_segments` |
| replay at the top level with a quarter of the writes on 8 hot LPAs | at least 0.5 | 0.467, measured before recovery's staging ring and not repeated since | `make test T=chain/top_replay_rate_dense` |
| energy estimate against the double model, every ADC code | within 0.25%, never above | 0.0087%, never above | `make test T=nrg` |
| capacitance measurement, 20% to 100% of nominal | within 1% | 0.23% in the unit test, 0.43% at the top under saturating writes | `make test T=nrg`, `make test T=top/top_health_test_aged` |
| dump energy used of the energy granted at the cut, 8 MiB of acknowledged data | at most 85% | 46.7% and 47.0% (two seeds); 35.9% and 35.6% with a GC victim relocating at the cut | `make test T=top/top_dump_energy_8mib`, `make dump8m` |
| highest debt against the estimate times the headroom, saturating writes with GC and reads, sampled every 0 to 20 cycles | at most 1 | 0.880 | `make test T=top/top_admission_saturate_gc` |
| `make test` runs (unit tests, 50 top-level tests and 19 power-cut chains, on their seeds) | all pass | 193 of 195 pass; the other 2 are the listed known failure `top_discarded_pages_remount` | `make test` |
| power cuts, every acknowledged LPA read back after each mount | 2,000 cuts | 252 cuts made, all passed: 157 on the RTL of two merges before this version (92 s per cut at two jobs) and 95 on the previous version (28 s per cut at one job); the campaign has not been run to its end | `make powercut` |
| steady state at 7% overprovisioning, map and superblock states rebuilt from flash at every checkpoint | three passes over the logical space | stopped after 983,962 host writes (1.36 passes over 722,063 LPAs), 1,981 GC victims, write amplification 3.40; checkpoints 1 to 5 all matched | `make steady` |
| mutants | every one killed | 26 killed, 1 proved equivalent (row 15), 1 survives (row 18), 2 waived, of 30 rows | `make mutants` |
| formal proofs | all proved | 3 of 4: hazard tracker ordering by k-induction (depth 3), map entry rule bounded (depth 19), dump progress bounded (depth 200); the block manager's erase safety is not proved | `make formal` |
| line and branch coverage of the RTL | 90% each | 97.7% of lines and 97.4% of branches from the unit tests and 23 of the 48 top-level tests, 16 of 40 cover points; the full run has not completed | `make coverage` |
| synthesis of each unit alone, production configuration, slow corner, bare netlist | 320 MHz | met in every unit: worst slack `ppl_map` +76 ps, `ppl_blk` +59 ps, `ppl_nrg` +24 ps, `ppl_rcv` +53 ps (before its last end-search change), `ppl_wbuf` +85 ps, `ppl_cmd` +306 ps, `ppl_jrnl` +244 ps, `ppl_gc` +351 ps, `ppl_fop` +368 ps, `ppl_csr` +490 ps, `ppl_dump` +617 ps | `make synth.UNIT` |
| synthesis of `ppl_top`, production configuration, slow corner, bare netlist, before the last write buffer, command and recovery changes | 320 MHz | 589,367 cells, 282 macros, 203,717 um2; missed in `ppl_nrg` (-356 ps, the debt register), `ppl_cmd` (-211 ps) and `ppl_rcv` (-86 ps), met in the other units | `make synth` |

Layout of each unit alone (`make pnr PNR_UNIT=ppl_<unit>`). Every unit
routed with no router violation and its routed netlist was proved equal to
its RTL. Slacks are in ps at the slow (WC) and fast (BC) corners. Units over
40,000 cells are laid out at the reduced size described in `doc/build.rst`.

| unit | size | cells | macros | setup WC / BC | hold WC / BC |
|---|---|---|---|---|---|
| `ppl_blk` | reduced | 33,927 | 20 | +115 / +383 | +73 / +16 |
| `ppl_cmd` | reduced | 37,564 | 8 | +293 / +475 | +68 / +14 |
| `ppl_csr` | production | 5,960 | 0 | +592 / +1,124 | +88 / +37 |
| `ppl_dump` | production | 461 | 0 | +620 / +1,102 | +68 / +32 |
| `ppl_fop` | reduced | 46,988 | 24 | +872 / +1,253 | +72 / +12 |
| `ppl_gc` | production | 46,602 | 5 | +755 / +1,178 | +51 / +4 |
| `ppl_jrnl` | reduced | 81,032 | 33 | +399 / +511 | +16 / +24 |
| `ppl_map` | production | 29,320 | 9 | +276 / +538 | +39 / +11 |
| `ppl_nrg` | production | 26,720 | 0 | +107 / +368 | +56 / +22 |
| `ppl_rcv` | reduced | 84,131 | 8 | +120 / +382 | +65 / +28 |
| `ppl_wbuf` | production | 35,264 | 73 | +516 / +571 | +56 / +13 |

## Known issues

Every failing test, proof or mutant below is listed in
`dv/known_failures.txt`, which keeps it in the run without failing CI.

- Timing of the whole top: the full-size synthesis, run before the last
  write buffer, command and recovery changes, misses 320 MHz in the energy
  unit's debt register (-356 ps), the command unit (-211 ps) and recovery
  (-86 ps), although each unit alone meets it. The command unit alone is now
  at +306 ps; the top has not been synthesized again. The layouts above ran
  on RTL a little older than this version (recovery's staging ring and end
  search, and the command unit's last change, are not in them), and a
  reduced-size layout does not show that the unit meets timing at full size.
  `ppl_blk` at production size still has 47 router violations.
- The equivalence checks of ten units treat x values of the RTL reference as
  free, so they do not prove behaviour where the RTL reads past an array's
  end. Synthesis warns of such reads in `ppl_csr`, the recovery reader and
  the 1R1W RAM wrapper. Each is guarded by a range check, so none happens in
  operation.
- Replay with densely repeating LPAs was measured at 0.467 deltas per cycle
  (`make test T=chain/top_replay_rate_dense`, outside CI), before recovery's
  staging ring, and has not been measured since.
- A run of unclean stops, each before a checkpoint round completes, costs log
  space that only a completed round gives back. `LOG_RESERVE` at its reset
  value of 32 is 2 pages short of the bound that makes any number of such
  stops safe in the test configuration, and in production the bound (about
  one round, 228,908 pages) cannot be met by a log of 12 superblocks, which
  holds two rounds. The rule and its numbers are in the design document,
  section Log space. A larger log or a replay start that follows segments
  rather than rounds would close it.
- When a dump enters a log superblock, the anchors keep that superblock's
  older die mask for the rest of its pass. Recovery copes with this (its end
  search skips every die named bad), but the writer does not correct the mask.
- `top_discarded_pages_remount`, the test of design review row 20, fails
  because its case does not arise: a torn log page leaves at most three later
  pages, and the mount then writes seven, so no discarded page is numbered
  past the new log end. The rule it would check is covered in the mount unit
  test only.
- The block manager's erase-safety proof is not proved: induction does not
  end in the time limit and the bounded pass reaches no erase. The map proof
  and the dump-progress proof are bounded, not complete.
- Mutant row 18 (reset value of the estimator's code register) survives. No
  port shows it, and the equivalence checker gave no answer on it.
- Three unit tests fail only in the Verilator build, which `make coverage`
  uses: `rcv` on every seed (assertion `a_response_after_retire` of the apply
  stage in the fourth cycle), `jrnl` seed 3 (`a_dump_finds_room`) and `blk`
  seed 3 (the testbench's sweep check). They pass in the simulator that
  `make test` uses, and have not been analysed yet.
- Coverage (`make coverage`) is outside CI, because it runs every test a
  second time in Verilator, and its full run has not completed (table above).
  CI without it still takes longer than its half-hour aim.
- The 2,000-cut campaign (`make powercut`) has not been run to its end. The
  252 cuts made so far all passed (table above); the target reports such a
  partial run as failed. After about five cuts a chain's free pool sits at
  the host reserve, so most later runs write little before their cut (182 of
  the 252 made fewer than 50 writes), which weakens the campaign as a test.
- The long steady-state run (`make steady`) cannot complete in a working
  session: under GC the host reaches about 5,000 writes in 2 million cycles,
  so three passes take many hours. The short run in `make test` makes the
  same checks on a small configuration.
- Event counter wrap at 2^32 is not reached in simulation, and
  `CNT_ADMIT_HELD` is only checked to rise.
- `ppl_pkg.sv` and `ppl_top.sv` are not yet Verible-formatted, and
  `ppl_pkg` still gives some record fields bare widths that the log writer's
  record casts repeat. Four unit outputs are left open in `ppl_top`
  (`staged_records` and `pages_in_flight` of the log writer, the scheduler's
  per-class counts and the energy unit's low-energy event): the unit tests
  read them, no unit does.
- One of the protocol models' counterexamples, records counted by full pages,
  has no top-level test yet. It needs a log filled with single-record pages.
