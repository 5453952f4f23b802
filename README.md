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
  segment snapshots, block summaries, a replay start that follows the
  snapshots log superblock by log superblock, anchors in mirror pairs and log
  reclaim.
- Energy estimator, dump debt and admission for every step that raises the
  debt, including the close of every host or dump stripe, an admission hold
  while a new headroom or capacitance passes through the estimator, and the
  capacitor health measurement.
- GC with a cost-benefit sweep compared by cross-multiplication, victim
  reads, relocation through the GC stream and conditional remap, with 32 GC
  slots per die.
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
- APB4 registers, interrupts and event counters that firmware can load and
  that wrap, with a C register header in `sw/include/ppl_regs.h`.

## Build and test

The test command is `make ci`, which runs lint, synthesis lint, the C model's
self-test, the formal proofs, the mutants of every unit, a coverage sample and
the tests, and ends with a line `N passed, N failed`. `.ci/run` installs what
is missing and calls it. CI must end within 60 minutes on two cores, so it
leaves out the runs listed below as outside CI, the erase-safety and
unbounded map proofs, the equivalence proof of mutant row 15 and the runs
named in `dv/top/regression_only`, and runs the top-level tests and chains on
their first seed only. This version's `.ci/run` passed in 1,895 s on a clean clone with an empty `HOME` on eight cores shared with a layout run. Pinned to two cores it passed in 4,195 s, over the 60 minutes (see the known issues). The tools behind each step, and
their versions, are listed in `tools/README.rst`. The targets, and what CI
leaves out with its reasons and figures, are described in `doc/build.rst`
(Build and test flow, section CI time).

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped build |
| `make elab` | synthesis lint: no latch, loop, undriven or multiply driven net |
| `make test` | unit tests on every seed, top-level tests and short power-cut chains on their first seed, assertions on (in CI, without the runs of `dv/top/regression_only`) |
| `make regression` | the same on every seed (outside CI) |
| `make formal` | the SymbiYosys proofs, each with its covers (CI leaves out erase safety and the unbounded map proof) |
| `make mutants` | the one-line faults of the mutant table, each on a copy (CI leaves out the eqy proof of row 15) |
| `make coverage_sample` | the `dump` unit test through the coverage build, merge and report |
| `make coverage` | every test in Verilator with line, branch and cover-point coverage (outside CI) |
| `make powercut` | the power-cut campaign, `POWERCUT_CUTS` cuts on each seed of `dv/top/powercut_seeds`, on one build (outside CI) |
| `make steady` | the long steady-state run at 7% overprovisioning (outside CI) |
| `make dump8m` | the 8 MiB dump with GC relocating at the cut (outside CI) |
| `make log_space_long` | 30 stops in a row before `MOUNTED` and 30 after it, and the replay window over 6,000,000 cycles of writes (outside CI) |
| `make model` | the Murphi protocol models (outside CI) |
| `make synth` | synthesis at the ASAP7 slow corner (outside CI) |
| `make pnr` | layout and equivalence of every unit, then `make gates` (outside CI); `PNR_UNIT=u` lays out one unit alone |
| `make gates` | the synthesized top in `top_smoke` from unknown state with the kit's cell models (outside CI) |

## Measured results

Figures are printed by the named make target, on the test configuration
unless the row says otherwise. "This version" is the RTL of this README.

| figure | target | measured | make target |
|---|---|---|---|
| map operations in flight | 64 | 64 | `make test T=map` |
| map lookups per cycle, 120-cycle DRAM | none stated | 0.48 | `make test T=map` |
| map read-modify-write operations per cycle | none stated | 0.256 | `make test T=map` |
| replay in the mount unit test, deltas per cycle, 120-cycle DRAM | at least 0.5 | full pages 0.93 to 0.96 with a segment and 0.99 to 1.00 without; pages of 230 to 310, 60 and 20 records without a segment 0.98, 0.88 and 0.60; with a segment on every page 0.52 to 0.53, 0.19 and 0.07 (seeds 1 to 3) | `make test T=rcv_mount SEEDS=all` |
| replay at the top level, deltas per cycle, 120-cycle DRAM with 20% backpressure, `SNAP_INTERVAL` 3,836, writes over 512 LPAs, log pages of up to 3,836 records, most with a segment | at least 0.5 | 0.634 in the replay step (23,605 deltas in 8 log pages of 6 to 3,836 records, 6 with a segment), 0.454 from the `CTRL.MOUNT` write to `MOUNTED` | `make test T=chain/top_replay_rate_segments` |
| replay at the top level as above, with a quarter of the writes on 8 hot LPAs | at least 0.5 | 0.615 in the replay step, 0.416 from the `CTRL.MOUNT` write to `MOUNTED` | `make test T=chain/top_replay_rate_dense` |
| replay at the top level on part-full pages, `SNAP_INTERVAL` 0xFFFFFFFF, 20 bursts of 200 to 400 writes each followed by 6,000 idle cycles, 120-cycle DRAM without backpressure | at least 0.5 | 0.936 to 0.940 deltas per cycle over `RCV_CYCLES` (0.938 to 0.947 records per cycle) on seeds 1 to 4, 24 pages replayed, 20 of them log pages of up to 389 records with no segment. The previous version replayed 0.108 to 0.125 | `make test T=chain/top_replay_rate_partial SEEDS=all` |
| energy estimate against the double model, every ADC code | within 0.25%, never above | 0.0087%, never above | `make test T=nrg` |
| capacitance measurement, 20% to 100% of nominal | within 1% | 0.23% in the unit test (worst of three seeds), 0.21% at the top under writes (worst of two seeds) | `make test T=nrg`, `make test T=top/top_health_test_aged` |
| dump energy used of the energy granted at the cut, 8 MiB of acknowledged data | at most 85% | 47.1% and 47.0% (two seeds); 35.9% and 35.6% with a GC victim relocating at the cut (previous version) | `make test T=top/top_dump_energy_8mib`, `make dump8m` |
| SLC stripes of a dump against the buffered slots that the debt charges, cost registers equal to the energy the flash model draws and a capacitor holding exactly the estimate at the cut | at most the sum of `ceil(B_s / 16)` plus one retry | equal to the sum of `ceil(B_s / 16)` on chain seeds 1 and 4 and on five more first-run seeds, 62% to 69% of the estimate used, every LPA read back after the mount. The previous version programmed 6 or 7 stripes for 5 on four seeds of seven | `make test T=chain/top_dump_stripe_debt` |
| highest debt against the estimate times the headroom, saturating writes with GC and reads, sampled every 0 to 20 cycles | at most 1 | 0.998 and 0.996 (two seeds) with 256 GC slots before the admission hold; 0.844 with the hold and 32 GC slots | `make test T=top/top_admission_saturate_gc` |
| admission after a change of `HEADROOM` or of `CAP` by a health test, one write reaching the command port at each offset of 0 to 44 cycles | no grant under the old value | none wrong: 90 writes after `HEADROOM` writes and 45 health tests on each of two seeds. Before the admission hold, writes at offsets 0 to 2 and 0 to 9 were acknowledged under the old ceiling. A cost write while mounted is refused with PSLVERR, and every write of the same sweep is admitted under the old cost | `make test T="top/top_admission_headroom_change top/top_admission_health_test top/top_admission_cost_change"` |
| `make test` in CI: every unit test on every seed, every top-level test and chain on its first seed, without the runs of `dv/top/regression_only` | all pass | 159 passed, 0 failed, and the listed known failure `top_discarded_pages_remount` (its case check only), in `.ci/run` on a clean clone with an empty `HOME` on eight cores shared with a layout run, 1,895 s for the whole of `make ci` | `make test` |
| power cuts, every acknowledged LPA read back after each mount | 2,000 cuts | 474 cuts made on earlier versions, all passed (222 with the present cut flow, each cutting after 32 to 480 acknowledged writes, and 252 with an older flow). A timing sample of the previous version's RTL on the present build flow, 5 cuts on each of seeds 1 and 2, all passed at 21.3 s of processor time a cut. The campaign has not been run on this version | `make powercut` |
| stops in a row, every acknowledged LPA read back after the last mount | 30 before `MOUNTED` and 30 after | 30 stops before `MOUNTED`, at each mount step in turn from the log at the reserve, and 30 after `MOUNTED` with no host traffic, all mounts complete and every LPA read back | `make log_space_long` |
| log-space replay window, log written with a snapshot in nearly every page | one round plus one log superblock | largest distance from the newest anchor to the next page number 82 pages, against 93 (a round of 13, a log superblock of 64 and the 16 pages that can be numbered ahead); largest replay window at a mount 69 pages against 77; lowest `LOG_FREE` 174 | `make test T=chain/top_log_space_window_long` |
| steady state at 7% overprovisioning, map and superblock states rebuilt from flash at every checkpoint, production die times in proportion | three passes over the logical space | 529,704 host writes, 3.00 passes over the 176,568 LPAs of the mid-size configuration, all 6 checkpoints and the shutdown matched (previous version's RTL with 256 GC slots). From the first victim on: 0.00488 host writes and 0.0491 GC units relocated per cycle, write amplification 11.5 (24.8 right after the fill, 4.0 between the last checkpoints), dies programming 30.8%, erasing 39.1% and reading 3.0% of the time. With the earlier 300 and 1,200-cycle program and erase times, the GC slot change also made 3.00 passes with every checkpoint matched (529,800 host writes, 4,889 GC victims, write amplification 10.7, 0.0081 host writes per cycle, 0.077 GC units relocated per active GC cycle). Not run on this version | `make steady` |
| steady state in `make test`, 3,072 LPAs written 3.26 times on a 37.5% overprovisioned configuration, with and without trims | none stated | with 256 GC slots: 0.0235 to 0.0242 host writes and 0.0560 to 0.0576 GC units relocated per cycle, write amplification 3.50 to 3.72, dies programming 20.0% to 20.4% of the time, checkpoints matched. With the former 32 GC slots: write amplification 1.39 to 1.45, 0.029 to 0.030 host writes and 0.010 GC units per cycle | `make test T="top/top_steady_state_short top/top_steady_state_short_trim"` |
| mutants | every one killed | 26 killed, 1 proved equivalent by a proof (row 18, `formal/nrg_code_reset`), 2 waived, and row 15 proved equivalent by eqy on an earlier version and not run on this one, of 30 rows, in CI on a clean clone of this version | `make mutants` |
| formal proofs | all proved | 4 of 6: hazard tracker ordering by k-induction (depth 3), map entry rule bounded (depth 19), dump progress bounded (depth 200), estimator code register reset by k-induction (depth 4). Not proved: the map entry rule without a bound (PDR at two operations in flight, undecided) and the block manager's erase safety (PDR at four superblocks, undecided; bounded to depth 24; its cover, an erase of a superblock that held data, reached at step 86) | `make formal` |
| line and branch coverage of the RTL | 90% each | not run to the end. Partial runs: 97.7% of lines and 97.4% of branches from the unit tests and 23 top-level tests with 16 of 40 cover points (three versions back), and 93.0% and 89.9% with 7 cover points from 10 top-level runs alone (two versions back) | `make coverage` |
| synthesis of each unit alone, production configuration, slow corner, bare netlist, sign-off constraints with clock uncertainty | 320 MHz | met in every unit. This version's runs: `ppl_map` +72.8 ps and `ppl_wbuf` +2.8 ps (a register-to-port path, `cq_req`, as before). Units whose RTL did not change, from the previous version: `ppl_dump` +471.3 ps, `ppl_nrg` +437.0 ps, `ppl_gc` +309.7 ps, `ppl_rcv` +295.2 ps, `ppl_csr` +206.9 ps, `ppl_jrnl` +151.4 ps, `ppl_cmd` +141.7 ps, `ppl_blk` +124.1 ps (port to port, `bevt_apply` to `sum_wr_ready`; every path between registers +198 ps or more) and `ppl_fop` +92.0 ps | `make synth.UNIT` |
| synthesis of `ppl_top`, production configuration, slow corner, bare netlist, sign-off constraints with clock uncertainty | 320 MHz | met: 693,417 cells, 378 macros, 244,344 um2, bare netlist +132.2 ps (from the erase engine of the block manager to the flash scheduler's intake), layout estimate +17 ps. Lowest units: `u_blk` +132.2, `u_gc` +139.4, `u_cmd` +212.7, `u_nrg` +235.5 ps; every other unit +247.2 ps or more. The previous version met by +100.6 ps | `make synth` |
| gate-level test: the synthesized top at the test configuration in `top_smoke`, from unknown state | passes, every control output known after reset | passed on seed 1 (89,212 cycles, 95 checks, 541 s), with the summary of the RTL run | `make gates` |

`make pnr` lays out each unit alone, one after another, against the sign-off
constraints with clock uncertainty and early and late port latencies
(`doc/build.rst`, section Synthesis and layout), and ends with the gate-level
test. Units of more than 40,000 cells at production size are laid out at the
reduced size described in `doc/build.rst` (section Layout sizes), except GC
and the energy unit, which are laid out at production size. Every unit below
was laid out on this version's RTL in a new run of the whole flow, without
an ECO, routed with no router violation, met setup and hold at both corners,
and its routed netlist was proved equal to its RTL. Slacks are in ps at the
slow (WC) and fast (BC) corners. On a clean clone of this version's RTL and
flow, plain `make synth` passed in 171 s and plain `make pnr` passed in
3,001 s on eight cores shared with a CI run, with the figures below and the
gate-level test passing. Only `ppl_map` and `ppl_wbuf` changed since the
previous layout, and the other nine units gave the same figures as before.
`ppl_wbuf` grew from 44,687 to 52,815 cells and by 4% in area. It keeps two
copies of the superseded flags, each a memory of 2,048 bits, and memories of
up to 4,096 bits are built from flops.

| unit | size | cells | macros | setup WC / BC | hold WC / BC |
|---|---|---|---|---|---|
| `ppl_blk` | reduced | 36,180 | 20 | +90 / +191 | +58 / +15 |
| `ppl_cmd` | reduced | 38,693 | 8 | +58 / +177 | +56 / +14 |
| `ppl_csr` | production | 6,764 | 0 | +299 / +922 | +36 / +11 |
| `ppl_dump` | production | 461 | 0 | +349 / +925 | +52 / +18 |
| `ppl_fop` | reduced | 46,148 | 24 | +756 / +1,134 | +19 / +7 |
| `ppl_gc` | production | 54,879 | 81 | +130 / +871 | +49 / +11 |
| `ppl_jrnl` | reduced | 89,360 | 33 | +11 / +137 | +6 / +8 |
| `ppl_map` | production | 31,148 | 9 | +88 / +187 | +67 / +20 |
| `ppl_nrg` | production | 68,869 | 0 | +885 / +1,212 | +76 / +11 |
| `ppl_rcv` | reduced | 114,013 | 12 | +619 / +1,064 | +42 / +8 |
| `ppl_wbuf` | production | 52,815 | 89 | +107 / +197 | +46 / +4 |

## Known issues

Every failing test or proof below is listed in `dv/known_failures.txt` with
the one failure it is known for (the message of its failing check, or
`undecided` for a proof), so any other failure of it still fails CI, and so
does a listed run that passes.

- The top's worst path in synthesis moves by 100 ps or more between runs of
  unrelated changes, because synthesis sizes every operator to its own layout
  estimate. This version meets the clock by +132.2 ps in the bare netlist,
  and on the RTL of the branches that led to it single units fell to between
  -76 and -7 ps in runs before their own changes. A later change can
  therefore make `make synth` fail without touching the failing unit.
  `ppl_wbuf` alone meets the clock by only +2.8 ps on a register-to-port path
  (`cq_req`), and `ppl_blk` alone by +124.1 ps on two port-to-port paths of
  four and five cells (`bevt_apply` to `sum_wr_ready`, `place_req` to
  `place_req_ready`).
- The energy unit's routed outputs have little hold margin at the fast
  corner (+0.6 to +11.4 ps over its last layouts, and -5.6 ps with the
  default repair margin on the `ceiling` output), so its layout repairs hold
  to 40 ps above zero as the map pipeline does. The command intake admits
  its head on the admission grant alone, which is exact only because the
  grant never answers a request that is not raised. An assertion checks
  this in every simulation.
- One set of constraints serves both corners, because the layout reads one
  constraints file, so the port clock's early latency (75 ps, below the
  shallowest fast-corner tree) also applies at the slow corner, where input
  hold is pessimistic. Units with deep trees therefore carry many hold
  buffers: the log writer has about 81,000 for 89,643 cells and needs a
  second hold repair with a higher buffer limit, as does the map pipeline
  (about 16,800 more buffers).
- A reduced-size layout does not show that the unit meets timing at full
  size, and `ppl_blk` at production size, which had 47 router violations on
  an earlier version, was not laid out again. The top has not been laid out
  as one block. The gate-level test runs one test on one seed, and leaves
  out the block manager's and the energy unit's bound checkers and the cover
  points on internal signals, which a netlist does not have (`doc/build.rst`,
  section Gate-level test).
- The equivalence checks of ten units treat x values of the RTL reference as
  free, so they do not prove behaviour where the RTL reads past an array's
  end. Synthesis lint still warns of such reads in the recovery reader
  (`walk_bad`, `resume_bad` and `entered_q`, 12 entries for a 4-bit index),
  the log writer's superblock state (`ppl_jrnl_space`), the write-buffer
  assembler and banked RAM (5 streams and 5 banks) and the flop storage of
  `ppl_fifo`. Each is guarded by a range check, so none happens in
  operation. The registers and the RAM wrappers no longer have any. The
  equivalence checks of this version's layouts treat x values the same way.
- Admission grants leave a register, so one requester gets at most one grant
  every three cycles (interface document, section Debt and admission), and
  host writes are admitted at most at a third of the intake rate.
- GC has 32 GC slots per die (2,048 in production, 8 MiB of DRAM at
  `GC_BASE`), so the slots no longer bound its rate, but the dies are busy
  only 34% (`top_steady_state_short`) and 41% (`make steady`) of the time
  while GC runs, against the 80% it should reach. The bound is now the map
  path and the pass drain: of about 199 GC slots in use in the short run,
  about 118 wait for their GC check and about 30 for their remap to issue,
  the hazard tracker is full in about a third of the cycles in both runs,
  and about a third of each pass follows its last read, because a pass ends
  only when its last remap returns. GC reads take about 420 cycles against
  120 at the die, behind host work in the scheduler (measured with a probe
  on a copy).
- `top_steady_state_short` sets `GC_WATERMARK` above the pool, so GC never
  pauses. With the faster GC it takes nearly full victims, and write
  amplification rises from about 1.4 to about 3.5 while host writes per
  cycle fall by about 18%. No check fails, and no write amplification is
  specified. On the mid-size configuration of `make steady` the small blocks
  (6 TLC pages) make the dies spend about 40% of their time erasing, so its
  figures say little of production.
- `make model` fails. The log-space protocol model times out at its
  300-second limit with no error found in the 1,630,000 states searched, so
  its liveness property (a mount completes after k stops) is not proved at
  its size. No cut-down that keeps two stops, or one, came within the limit.
  The other two models pass (protocol models document, section Results).
- The block manager's erase safety is not proved. At a configuration of
  four superblocks PDR does not finish, k-induction fails without lemmas
  that tie the checker's counts to the block manager's state, and the
  bounded pass (depth 24) is far shorter than the 86 steps of the witness
  of an erase of a superblock that has held data. The map's entry rule is
  proved only to depth 19, because PDR at two operations in flight does not
  finish either. The dump-progress proof is bounded by design (depth 200).
- The longest `SNAP_INTERVAL` assumes full log pages. Pages closed part full
  by the idle timer can bring the log to the reserve sooner, where the
  back-to-back snapshots recover it.
- The top-level testbench writes `LOG_RESERVE` 32 at every start, below the
  bound of 62 in the test configuration, except in the log-space chains,
  which run at the bound. The log-space chains run one seed each.
- Cover points 22a to 22h of the top-level cover module pair an admission
  grant with the eligibility of the same cycle, which the registered grant
  now decides a cycle earlier, so they say less than before.
- A die marked bad in a log superblock between its erase and a dump's entry,
  or a dump that starts before the anchor following that erase is durable,
  leaves the newest anchor with an older walk mask. Recovery then reads
  positions without pages and copes.
- `top_discarded_pages_remount`, the test of design review row 20, fails on
  its check that the case arose ("case not reached"), the only failure its
  entry allows. A torn log page leaves at most three later pages, and the
  mount then writes seven, so no discarded page is numbered past the new log
  end. Its two mounts after the torn page, the replay-against-map checks and
  the read-back of 256 LPAs run and pass on seeds 1 and 2. The rule it would
  check is covered in the mount unit test only.
- Replay stays below 0.5 deltas per cycle on a log whose short pages each
  carry a segment (0.19 at 60 records and 0.07 at 20 in `make test
  T=rcv_mount`), because the copy of each segment into the map waits for the
  older replay writes of its class. A short log is dominated by the probes
  of the first window: the last mount of `chain/top_mount_cuts` replays 310
  deltas in 17 log pages at 0.114 in the replay step, of which about 1,600 of
  2,725 cycles pass before the first page is applied.
- The page check reads only the content and the trailer of a log page, and
  covers the zeros between them in the CRC-32C without reading them, so a
  change confined to those zeros is not detected. Nothing reads those bytes.
- The bounded map proof (depth 19) does not reach a write-back, so the
  write-back and its bound of 4 are checked in simulation only (`make test
  T=map`, the `top_map_error_*` chains). A copy of the map that writes back
  after a dump commit's refused write passes that proof and fails the map
  unit test and the proof's bounded pass to depth 22, which runs outside CI.
- The dump counts DRAM errors from one pulse per cycle, so two error answers
  in the same cycle, for example a refused map read leaving the read queue as
  a refused write of another client is answered, count as one. A dump that
  has seen no error before then keeps running where the interface document
  would end it. This follows from reading the RTL and no test makes it.
- A dump commit reads its slot's superseded flag two cycles before it is
  decided, and the flag is right only if no write or trim of the LPA
  supersedes the slot in between. The hazard tracker's order of operations on
  one LPA rules that out, and an assertion in the top checks it in every
  top-level test. No proof covers it.
- After a fatal error every commit is dropped, and each slot leaves the
  debt's buffered count when its stripe closes while it stays live for the
  dump, so a cut long after the error can find dump stripes that the debt no
  longer reserves (design review row 32). Phase 1 of a dump waits for up to
  `map_inflight` x 4 write-back round trips, and the documents do not say
  that `COST_FIXED` covers them (row 33).
- A DRAM row that refuses every write of a map beat makes every later mount
  fail in replay once a durable delta of an LPA in that beat exists. Firmware
  must move `MAP_BASE` (row 34). What a TRIM that ends `ST_FATAL` leaves
  unmapped, and what becomes of the rest of its range, is not specified
  (row 35).
- Once the block is fatal no snapshot starts. A WRITE or TRIM that passed
  its checks before the error and waits at intake for log space then
  completes with `ST_POWER_FAIL` at the dump instead of `ST_FATAL`, unless
  log space returns first. The chains show that no snapshot reads the
  failed entry's segment after the error, not that a waiting snapshot
  withdrew, which cannot be seen at the ports.
- The recovery's page-to-page sequence add is split at bit 32, and no test
  carries a log's sequence across a multiple of 2^32 (a copy with the carry
  dropped passed `rcv_mount`). No test compares recovery's replay-start
  tracker outputs (`track_*`) with the reference model. The reader's copy of
  the head of the chosen pages has a case (a pop and a push in one cycle on
  a one-entry queue) that no test reaches, checked only by its assertion.
- A format or mount stopped by a fatal fault or a power-fail reports
  `MOUNT_FAILED` once nothing is owed, which the top decides from counts of
  the DRAM bursts and flash operations outstanding and from 64 cycles with
  no new request (interface document, section Errors). A power-fail in a
  format, or in the last step of a mount, leaves the log writer running, so
  the wait ends at its first pause of 64 cycles, and it can still issue work
  after `MOUNT_FAILED`. No bound in cycles is given for the wait.
- After a fatal error, a write whose map operation was dropped stays in the
  buffered count that the debt charges until reset, so the debt stays higher
  than it needs to, which is the safe direction.
- An erase that the flash scheduler holds in a dump keeps its cost in the
  debt until reset, which can only make phase 4 skip a summary it would
  otherwise write.
- A program queued to a die that then fails in the same superblock is still
  issued. Several such programs failing in a dump use retries beyond the one
  per phase that the debt and the dump superblock's spare stripes reserve
  (found by reading, not run).
- GC reads every die of its victim, and an uncorrectable unit on a die that
  is bad in the victim is taken as a failed program's page and retires
  nothing. A live unit on an earlier page of such a die that reads back
  uncorrectable cannot be told apart from it, so it is never relocated, the
  victim never frees, and while it ranks first GC frees no other superblock
  (found by reading, not run). A program failure reported before GC's verify
  read whose mark has not yet reached the block table is not seen, and the
  failed page then retires the victim (found by reading, not run). The sweep
  counts capacity on good dies only, while the valid count includes units
  written to a die before it failed, so such a superblock scores fuller than
  it is.
- `top_gc_failed_die` runs 19,000 writes on a pool of 19 data superblocks
  and `top_gc_failed_die_long` 34,000 on every superblock, because the flash
  model fails a block for good, so at 4% program failures the pool wears out
  after about 24,000 and 39,000 writes even with GC relocating every unit.
- `LOG_RESERVE` is not limited in the RTL. A value above its reset value is
  outside the design's sizing, and one near the size of the log holds WRITE
  and TRIM for good (register map, `LOG_RESERVE`).
- `DEBT` shows twice the fixed part for one cycle after reset, and for a
  cycle after a cost change, before it shows the full value (register map,
  section Energy). Admission is held across cost writes, so only `DEBT` and
  `ENERGY_LOW` see it.
- The stripe test of the dump (`top_dump_stripe_debt`) runs with
  `IDLE_TIMEOUT` 0, so that every stripe closed before the cut is full. With
  the idle timer on, a padded stripe closed but not yet handed to the
  scheduler at the cut cannot be told apart at the ports, and its bound
  would not be sound.
- The steady-state runs of `make test` are on a 37.5% overprovisioned
  configuration, because a configuration at 7% small enough for CI would
  have fewer spare superblocks than the host reserve. `make steady` runs the
  7% mid-size configuration, and `make steady STEADY_FULL=1` (722,063 LPAs)
  has not been run to its end.
- Coverage (`make coverage`) is outside CI and has not been run to its end.
  It runs every test a second time in Verilator. CI runs one unit test
  through the coverage flow (`make coverage_sample`), which shows that the
  build, the merge and the report work but measures nothing of the target.
  In the coverage build the top-level build took about 950 s of processor
  time, and `top_smoke` and a cut of `top_cut_host_flood` 1.6 times their
  processor time in the simulator, so the top-level tests and chains on
  every seed would take about 9,000 s of processor time with their builds
  (an estimate).
- The 2,000-cut campaign (`make powercut`) has not been run on this version.
  At about 21 s of processor time per cut it takes about 12 hours of one
  core. The target reports a partial run, or a sample of fewer cuts, as
  failed.
- CI does not fit 60 minutes on two cores. On a clean clone of this
  version pinned to two cores with an empty `HOME`, `.ci/run` passed (159
  passed, 0 failed, the one listed known failure) in 4,195 s, 70 minutes.
  Lint to `coverage_sample` took 952 s (lint 146, formal 426, mutants 331),
  and `make test` took 3,243 s. On eight cores shared with a layout run the
  whole of `make ci` took 1,895 s, of which `make test` took 1,367 s. The
  chains and top-level tests are the bulk: on the previous version the
  longest top-level test took 150 s, and eleven more took 67 to 111 s each.
- CI runs the top-level tests and chains on their first seed only
  (`make regression` runs every seed), and leaves the erase-safety proof,
  the unbounded map proof and the equivalence proof of mutant row 15 to
  `make formal` and `make mutants`, so that it fits two cores. It has no
  layout sample, and no mutant is tested at the top level alone.
