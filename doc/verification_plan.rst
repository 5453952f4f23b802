Pipal-PLP verification plan
===========================

The block is verified against one transaction-level reference model, written
in C from :doc:`interface`, :doc:`registers` and :doc:`design` by engineers who
do not read the RTL. Where the model and the RTL disagree, the specification
decides which one is fixed. Expected values always come from the model or
from an independent implementation in the testbench, never from the design.

Testbench
---------

The testbench is SystemVerilog, made of plain classes, and runs in the
simulator and in Verilator, which also measures line and branch coverage.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Component
     - Function
   * - Reference model (C over DPI)
     - Predicts the logical content of every LPA, meaning which acknowledged
       write it holds, and every completion and release. Decodes every log
       page, anchor and summary the DUT writes, replays them independently with
       the recovery rules of the design, and compares the result with the DUT's
       map and valid counts after every checkpoint. Computes the energy formula
       in double precision
   * - Host driver
     - Plays the NVMe layer: owns slots, fills them with tokens that identify
       each write, sends WRITE, READ and TRIM, reads buffer hits from the slot
       and read data from the destination, and applies random
       ``m_cpl_tready`` backpressure
   * - DRAM slave model
     - AXI4 slave with a 120-cycle latency, random ready backpressure on every
       channel, in-order return per ID and random interleaving across IDs,
       error responses on request, and a discard of its whole content at a
       power cut
   * - NAND and sequencer model
     - One model per channel with 8 dies at most. Program, erase and read
       times per mode, operations of one die in queue order, spare areas,
       torn pages for the programs in progress when power drops, injected
       program, erase and read failures, factory and grown bad blocks. Flash
       state persists across DUT restarts
   * - Capacitor and ADC model
     - Discharges a capacitor through the holdup load, the test load and the
       energy of each flash operation during a dump. Samples
       ``floor(V / LSB)`` at a random rate with optional noise. Drives
       ``power_fail`` and drops NAND power when the voltage reaches Vmin
   * - APB driver
     - Register accesses with random idle cycles, checks ``apb_pready``
       timing and ``apb_pslverr``
   * - Checkers
     - Protocol checkers on every port, the scoreboards of the model, and
       the concurrent assertions of the RTL

A power cut in a test runs as follows. At a seeded cycle the capacitor model
stops charging and raises ``power_fail``. The dump runs on the energy the
model holds, whose voltage falls with every flash operation and with the
static load. When the dump has ended, or when the voltage reaches Vmin if that
comes first, the NAND model tears the operations in progress, the DRAM model
discards its content, and the flash and the expected contents are saved. A
dump that has not ended at Vmin is a failure, because admission must have
covered it. The DUT restarts in a new simulator run that loads both, with
every flop, RAM and the DRAM model random. Firmware steps reprogram the
registers and mount, and the host driver reads back every LPA. Every read
must return its last acknowledged content, and a trimmed LPA reads unmapped.
After a reset without a dump, an LPA may instead return an acknowledged
version no older than its last durable one.

Configurations
~~~~~~~~~~~~~~

Unit and top-level tests run on ``PPL_CFG_TEST`` unless stated. The 8 MiB dump
energy test needs 2,048 slots and a dump superblock of at least 2,176 SLC
units, and runs on a testbench configuration that differs from ``PPL_CFG_TEST`` only by
2,048 slots, 64 superblocks, and 192 TLC and 64 SLC pages per block. The steady-state test sets the LPA count of
``PPL_CFG_TEST`` to 49,764, so that the 26 data superblocks left after the
reserved ones hold 1.07 times the LPAs in TLC mode. Formal proofs run on
``PPL_CFG_FORMAL``.

That LPA count cannot reach a steady state. Its spare space is 3,484 units,
1.7 superblocks, while the free pool needs ``HOST_RESERVE`` (4 superblocks),
the open superblocks of four host streams and GC, and room up to
``GC_WATERMARK`` (8), about 13 superblocks, so writes would stay held at the
host reserve. The steady-state test therefore runs on ``PPL_CFG_STEADY``:
1,024 superblocks of 6 TLC pages on 8 dies (768 units each), of which 1,006
hold data, and 722,063 LPAs, which is 7.0% overprovisioning. The reserves
are then about 18% of the spare space, close to production, where 1,014 data
superblocks at 7% leave 71 spare superblocks. A block holds 2 SLC pages, a
third of its TLC pages as in production, so the dump superblock holds 256
units and the configuration has 64 slots, which keeps it above the slots
plus one stripe per die. With 89 segments a checkpoint round takes about 90
log pages, and its 16 log superblocks (256 positions) meet the log-space
bound of the design document, section Log space. ``STEADY_FULL=1 make steady`` runs on it.

``make steady`` runs on ``PPL_CFG_STEADY_MID``, which is smaller, so that
three writes of the logical space take hours rather than days: 256 superblocks of
768 units, of which 246 hold data, and 176,568 LPAs, which is again 7.0%
overprovisioning, with 16 spare superblocks and 12 log superblocks. It has
256 GC slots, 32 per die as every configuration has. ``HOST_RESERVE`` and the open superblocks of
four host streams and GC take more than half of its spare space, against
about 18% in ``PPL_CFG_STEADY``, so the room left to GC is smaller than the
overprovisioning suggests.

``make steady`` takes the die times of a production die in proportion.
They are round figures typical of a current enterprise TLC die, not those of
a particular datasheet: TLC program 700 µs, SLC program 200 µs, TLC read
60 µs, SLC read 30 µs and block erase 5 ms. The test scales them to one
cycle per microsecond (700, 200, 60, 30 and 5,000 cycles), which is 1/320 of
real time at 320 MHz, so the block's own latencies, such as the 120-cycle
DRAM, weigh 320 times more against the dies than in production. A block of
the test geometries holds 6 TLC pages where a production block holds 2,048,
so an erase takes longer than programming its whole block, and erases take a
far larger share of die time than they would in production. The short runs
keep programs of 300 and erases of 1,200 cycles.

The short steady-state runs of ``make test`` run on
``PPL_CFG_STEADY_SHORT``, the test configuration with 6 TLC and 2 SLC pages
per block, 64 slots and 8 log superblocks. They are not at 7%
overprovisioning. Its 22 data superblocks hold 16,896 units for 12,288 LPAs
(37.5%), and the runs write 3,072 of them. At 7% this geometry would have 1.4
spare superblocks, less than ``HOST_RESERVE``, and no geometry with room for
the reserves can be written three times within the time of a CI run. The
short runs check the map and the block states with GC running from the first
closed superblock, over three writes of the LPAs they use. The 8 MiB dump test runs on
``PPL_CFG_DUMP8M``. All of these are in ``ppl_pkg``, and ``dv/top/configs`` names the
tests that are built with a configuration other than ``PPL_CFG_TEST``.

Unit tests
----------

Only the primitives and the hardest units have testbenches of their own.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Checks
   * - ``prim_fifo``
     - Ordering, full and empty, random backpressure, from random state
   * - ``prim_rr_arb``
     - Fairness bound and one grant per cycle
   * - ``prim_crc32c``
     - Against a bitwise C implementation on random data and the
       ``123456789`` check value
   * - ``prim_sync``
     - Two-stage latency and no glitch propagation
   * - ``prim_ram_1p``, ``prim_ram_1r1w``
     - Wrapper behaviour against the macro models
   * - ``prim_axi_arb``
     - ID assignment, write data order, response routing with backpressure
   * - ``prim_divider``
     - Iterative divider against integer division, rounding down
   * - ``map_hazard``
     - ``ppl_cmd`` hazard tracker with ``ppl_map`` over the DRAM model. Random
       operations of every kind and source on 8 LPAs with 64 in flight, segment
       lock and trim range, checked against the model's map after every retire.
       The testbench keeps a superseded record per slot, set by an install
       that inherits the slot or a trim that finds its tag and cleared by the
       slot's next install, and answers ``dur_rd_superseded`` from it. Error
       responses to the map reads of a host commit and a host read, and to
       the map writes of installs, commits, dump commits, trims and remaps,
       with DRAM taking the errored write or not, one to eight failing
       operations in flight and up to three failed write-backs before one is
       answered OKAY. Each entry must hold the model's value from before the
       failed operation, a later dump commit of the earlier slot must apply, a
       read of the LPA must find the model's value, and the map must equal the
       model's after a reset. Installs and a trim whose every write-back is refused must issue
       exactly 4 write-backs each, retire dropped, and let the operations
       behind them retire. A dump commit must apply exactly when its slot's
       record says not superseded, also over the tag of another slot (a failed
       install's, or a record set in the testbench), with its delta, and must
       miss on a superseded record over its own tag. A host commit must keep
       the tag rule whatever the record says. A dump commit whose map read or
       write is refused must retire without error, with its outcome, its delta
       and no write-back. ``op_error`` must pulse the cycle after each error
       answer to an operation's own write, and between the answer to its own
       read and its retire, exactly once each, and never for a write-back or
       for either answer of a dump commit
   * - ``wbuf_ledger``
     - ``ppl_wbuf`` alone: supersede and drop, pins, release gate, idle
       padding, program failure requeue, pending-commit accounting, dump mode,
       and commits of two LPAs whose map entries refuse every access. A host
       commit answered with an error sends its slot to the dump queue, and the
       slot must be committed exactly twice, the second time by the dump
       without error, and then released. The dump must end with no live slot
       and no pending commit. Every read of the map port is checked for the
       durable entry and the superseded flag against the testbench's record,
       including reads one and two cycles after an install that inherits the
       slot, a trim, a commit or a drop, and the flag decides each dump commit
   * - ``nrg_estimator_every_code``
     - Every ADC code from 0 to 4,095 with 64 random ``CAP``, ``ADC_LSB`` and
       ``VMIN`` sets, against the double-precision model
   * - ``nrg_admission``
     - Random grants from three requesters against an independent debt
       computation in the testbench, including erase margin and program
       failures, grants whose request a dump withdraws at the pulse, and the
       hold after writes of ``HEADROOM``, ``CAP``, ``ERASE_MARGIN`` and
       ``COST_FIXED``, with every later grant checked against the ceiling of
       the new registers
   * - ``nrg_health_test``
     - Capacitor model from 20% to 100% of nominal, every abort reason
   * - ``fop_order``
     - ``ppl_fop`` pick order, per-die limits, the erase order rule and status
       routing with the sequencer model
   * - ``gc``
     - ``ppl_gc`` alone against models of the block manager, map pipeline,
       flash, energy unit and write buffer: victim choice against the
       reference score, checks, groups, remaps, host wins, exclusion and
       padding, dumps and resets. Victims hold dies that failed a program in
       their own use, with live units before the failed page and torn pages
       from it on, and dies bad before they opened. Every page of every die
       must be read, and a pass that is neither retired nor cut by a dump
       must leave no unit of its victim mapped. An uncorrectable unit on a
       good die must retire the victim, and one on a bad die must not. A
       program of the next victim fails on a good die after its table read,
       reported in the verify read or early in the pass, and the pass that
       reads that page must keep its victim. Every run must reach each of
       these cases and a batch of live units that waits after its victim's
       last read
   * - ``rcv``
     - ``ppl_rcv`` format: the erases, the map fill, the first pages and
       anchor, and the resume of the log writer. Failures by a DRAM error, a
       power-fail, a fatal fault and no good anchor pair, a reset in a
       format, and a mount refused
   * - ``rcv_mount``
     - ``ppl_rcv`` mount over models of the flash, DRAM, map, block manager
       and log writer, against the testbench's own replay of the log. Anchor
       cases, torn and uncorrectable pages, rewrites, pages of an earlier
       mount, valid counts from a summary or the scan, failures, a second
       cut and a reset during the mount. The page check must reject a page
       with one byte changed in a record, in a trailer field that the probe
       does not read or in the segment, and must accept and replay a page
       changed only in the zeros between its content and its trailer, which
       the reference takes as zeros. Pages of 0 to 3 records. Every read of
       a log page is checked against the page in the flash model: a probe
       reads unit 15 alone, and a page fetch reads exactly the units that
       hold the content its trailer sizes, then unit 15, in rising order.
       The replay rate on full pages, on pages of 230 to 310, 60 and 20
       records, each with and without a segment (section Targets)

Top-level tests
---------------

Every top-level test runs with backpressure on every port, from random
initial state and with assertions on. Random tests run on fixed seeds.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Checks
   * - ``top_format_mount``
     - Format with factory bad blocks, mount of an empty volume, geometry
   * - ``top_write_read_random``
     - Mixed random WRITE, READ and TRIM over all LPAs on all streams, GC
       active
   * - ``top_lpa_collisions``
     - All traffic on 4 LPAs: write-write, write-read, write-trim, commits
       against rewrites and trims, two commits of one LPA
   * - ``top_read_hit_backpressure``
     - Read hit, completion held for thousands of cycles, rewrite and commit
       of the LPA, slot release order and slot content
   * - ``top_completion_backpressure``
     - ``m_cpl_tready`` low for long stretches while commits, GC and the log
       keep running and releases queue up
   * - ``top_slot_ownership``
     - WRITE naming a slot not yet released, reuse after release, WRITE
       refused before admission keeps its slot
   * - ``top_error_status``
     - Every check and its status, and that nothing changes
   * - ``top_slot_take``
     - With no command gap, 48 pairs of WRITEs naming one free slot, at
       least half of them taken in consecutive cycles: the first must end
       ``ST_OK`` and the second ``ST_BAD_SLOT``. In 24 rounds a slot is
       named again within 4 cycles of its release beat (in at least half of
       them) and must end ``ST_OK``, with a WRITE on the same slot right
       behind it that must end ``ST_BAD_SLOT``. A WRITE left alone in a
       partial stripe (``IDLE_TIMEOUT`` 0) keeps its slot for 150,000
       cycles of traffic on the other streams, and every WRITE naming it in
       that time must end ``ST_BAD_SLOT``. Once its stripe is filled and the
       slot released, a WRITE on it must end ``ST_OK``. Every LPA used reads
       back
   * - ``top_trim_buffered``
     - TRIM of LPAs that are buffered, queued, in a stripe and committing
   * - ``top_trim_long``
     - TRIM far larger than the energy for its records, with writes inside
       and outside the range
   * - ``top_trim_open_superblock``
     - A whole open superblock trimmed before it closes, then released
   * - ``top_trim_long_power_fail``
     - Cut during a long trim. The admitted chunk finishes, the TRIM
       completes with ``ST_POWER_FAIL``, the dump completes. The next
       mount shows an unmapped prefix of whole chunks
   * - ``top_program_fail``
     - Program failures on host and GC stripes, requeue, bad die skipped
   * - ``top_erase_fail``
     - Erase failures, superblocks with bad dies, a retired superblock
   * - ``top_read_uncorrectable``
     - ``ST_MEDIA_ERROR`` for uncorrectable and erased reads
   * - ``top_freed_superblock_reuse``
     - Long erase times and a free pool of six data superblocks, the others
       bad on every die so that they retire at their first erase, which
       forces reuse. ``HOST_RESERVE`` only holds intake and stays at 2. A
       superblock must be erased a second time and programmed again
   * - ``top_read_drain_erase``
     - Host reads of a superblock that empties and is erased behind them
   * - ``top_close_pending_commit``
     - A superblock closes while its last stripes still have to commit
   * - ``top_gc_victim_choice``
     - Three closed superblocks of known close sequence and valid count,
       where the lowest valid count is not the best score. The first two
       victims against the model's cost-benefit choice, with the ages taken
       as intervals from the log and a tie won by the lower superblock
       number
   * - ``top_gc_relocation_race``
     - Host writes and trims aimed at the victim read, the GC program and
       the remap of single relocations. Every LPA reads its last content
   * - ``top_gc_victim_uncorrectable``
     - An uncorrectable unit in the victim ends its pass, the victim is
       never erased or chosen again, and every other LPA reads back
   * - ``top_gc_program_fail``
     - GC stripes whose programs fail are placed again and remapped, and
       ``CNT_GC_RELOCATIONS`` counts the live units of the successful ones
   * - ``top_gc_host_reserve``
     - Writes over one superblock's worth of LPAs until intake holds at
       ``HOST_RESERVE``, set five below the free count so that GC has room to
       gain. GC must free superblocks so that every write completes, and the
       hold must then clear while GC runs
   * - ``top_gc_failed_die``
     - Only WRITEs, on random streams, one offered in about 30% of cycles
       with up to 8 outstanding, 92% of them over LPAs 0 to 1,499 and the
       rest once each from LPA 1,500 on. ``GC_WATERMARK`` is 26,
       ``HOST_RESERVE`` 4, superblocks 5 to 23 hold data and the others are
       bad on every die. 4% of data programs fail, and a block that failed
       fails every later program, so superblocks come to hold cold units on
       dies that failed in them, which GC must relocate as well. No WRITE
       may wait 30,000 cycles without one completing, 19,000 WRITEs must
       complete, no superblock may be erased while it holds every copy of a
       cold LPA, and every LPA then reads back its last write. The run fails
       unless 8 data programs failed on a die after earlier pages of their
       superblock, 4 superblocks held cold units on such dies at one time, a
       GC victim held some and GC relocated at least one of them
   * - ``top_gc_failed_die_long``
     - The same over every superblock, with 34,000 WRITEs. Both counts stay
       below the point at which so many blocks have failed for good that GC
       can no longer gain a superblock
   * - ``top_event_counters``
     - Every event counter against counts taken from the ports, after
       format, traffic with every refusal and flash fault, a GC pass, a
       health test, a held admission, a dump, a reset and a mount. Counters
       read zero after reset. ``CNT_ADMIT_HELD`` is only checked to rise
       while the estimate is forced below the debt and not to fall after,
       because every requester waits while the estimate is low, and after
       it recovers a request raised in the cycle that a stripe close is
       granted also waits a cycle, which the ports do not show
   * - ``top_event_counters_wrap``
     - Every counter but ``CNT_ADMIT_HELD`` is loaded on a quiet block with
       2\ :sup:`32` less 1 (counters with one event in the test) or less 3,
       must read that value back and refuse a write with two strobes, and
       then takes the events of ``top_event_counters`` up to its GC pass.
       Each must then read its load plus the testbench's count modulo
       2\ :sup:`32`, and must have passed zero. ``CNT_ADMIT_HELD`` is loaded
       with 2\ :sup:`32` less 2, and with GC off, the flash and the log
       quiet for 20,000 cycles and no stripe able to close (``IDLE_TIMEOUT`` 0, fewer than 16 writes on the
       stream), a write granted at once adds nothing, and each of two writes
       and two reads sent alone once ``CEILING`` reads 0 after ``HEADROOM``
       is written 0 adds exactly one. Two WRITE completions and then their
       release beats are let through one at a time around loads of
       2\ :sup:`32` less 1 into ``CNT_WRITES`` and ``CNT_RELEASES``. A beat
       at the edge before the completing edge is overwritten, so the counter
       reads the loaded value, and a beat at the completing edge is added,
       so it reads 0. The admission hold after the ``HEADROOM`` write is
       checked by ``top_admission_headroom_change``
   * - ``top_idle_partial_stripe_gc``
     - One partial stripe left idle while GC needs its victim, with the idle
       timeout on and off
   * - ``top_gc_victim_tags``
     - GC victims whose LPAs hold tags, padding, exclusion and reselection
   * - ``top_gc_host_rewrite_cut``
     - Cut while GC relocates an LPA that the host has just rewritten. Each
       LPA of the victim is rewritten when a GC program carrying it is seen
       at a flash channel, so its remap must miss and the host data survive
   * - ``top_trim_buffered_cut``
     - Trims of LPAs whose writes are still in partial stripes, then a cut.
       They read unmapped after the mount
   * - ``top_snapshot_collisions``
     - Snapshots of segments under heavy traffic, tags in the segment. The
       durable log replays without inconsistency during the run, and its
       replay equals the map at the end
   * - ``top_relocation_reused_ppa``
     - The GC program relocating a victim's units held while trims empty
       the victim and the durable sequence moves on. The victim is neither
       freed nor erased until the relocation ends (protocol model rule 1)
   * - ``top_last_stripe_empty_superblock``
     - A superblock closing with a valid count of zero while its last
       stripe is held. It is neither freed nor erased until that stripe
       commits (rule 3)
   * - ``top_summary_earlier_dump_reset``
     - Shutdown with a summary, mount with summary counts, writes made
       durable, reset without a dump, mount with scanned counts. The summary
       each mount writes shows no superblock holding mapped units as free
   * - ``top_log_space_gc_relocations``
     - A GC pass relocating with a snapshot every four records and
       ``LOG_RESERVE`` at 180 pages. The hold comes, the log never fills,
       and the hold and the pass both end
   * - ``top_log_space_stops``
     - Four resets in a row, each tearing a held log page shortly after the
       mount before it, with ``LOG_RESERVE`` in reach. Every mount sets
       ``MOUNTED`` above the reserve, one at least after writing a new
       anchor, each equals the testbench's replay, and traffic is taken
       after the last
   * - ``top_log_space_single_records``
     - A chain of three runs. After a cut and a mount, with ``LOG_RESERVE``
       at the specification's bound of 62, a snapshot of every segment is
       taken (``SNAP_INTERVAL`` 2) so that the first-round term of the hold
       is zero. Single writes then each wait until their commit's page has
       closed on the page timer, until intake holds, and nine in ten of the
       log pages numbered on the way must hold a single record. The hold
       must come at the reserve, no write may complete while it lasts, and
       every held write must complete once pages free. In a second approach,
       up to nine writes taken near the reserve stay buffered
       (``IDLE_TIMEOUT`` 0) while single trims take a page each, and the cut
       comes once the free pages fall to a seeded value 2 to 4 above the
       lowest free count of a hold without a stop (43), or when the hold ends
       if they do not. One of the two holds must reach 4 above that count and
       neither may fall below it. The dump must commit exactly the buffered
       writes (``DUMP_UNITS``), and the newest log page of that mount must
       be the dump's commit page. ``STATUS`` is read before ``LOG_FREE``,
       so that an erase ending between the two reads is not taken for a
       missing hold. The last run mounts and reads every LPA back
   * - ``top_trim_range_dropped_early``
     - TRIM ranges each followed at once by a WRITE and a READ of an LPA
       inside them (protocol model rule 10)
   * - ``top_writes_from_different_ids``
     - Installs on the 8 entries of one beat from several streams, with
       read data of different IDs interleaved. Every map write while
       mounted uses the map's ID (rule 11)
   * - ``top_full_beat_writes``
     - Installs and trims on the entries of 4 beats in random order with
       DRAM backpressure. Every map write while mounted has one entry's
       strobe (rule 12)
   * - ``top_retirement_before_write_response``
     - A snapshot after every record while the LPAs of that segment are
       written against 400-cycle DRAM. The durable log replays without
       inconsistency (rule 13)
   * - ``top_multi_stream``
     - Streams fill separate superblocks, GC stream separate
   * - ``top_map_inflight``
     - Random reads and writes on distinct LPAs that keep 64 map operations in
       flight. Reports ``MAP_INFLIGHT.PEAK`` and operations per cycle
   * - ``top_log_rewrite_window``
     - Back-to-back log program failures up to the rewrite limit, then cut
       and recovery
   * - ``top_discarded_page_later_mount``
     - A log page held and torn by a reset while later pages complete,
       mount, durable writes, reset, mount. The map equals the testbench's
       replay, which takes the page of the higher mount number, and every
       LPA reads what it read before the reset
   * - ``top_log_rewrite_back_to_back``
     - Three log pages fail as often as the rewrite limit allows, two of
       them back to back. The testbench's replay from the newest anchor
       finds every rewrite, ends at ``DURABLE_SEQ`` and equals the map
   * - ``top_log_reclaim``
     - The log wraps and every log superblock is erased and reused. At the
       start of each erase, the newest anchor starts replay beyond every page
       of the block, and an anchor that does is on both mirrors
   * - ``top_log_hold``
     - ``LOG_RESERVE`` above ``LOG_FREE`` holds WRITE and the READ behind it
       but not the READ ahead, with ``HOLD_LOG`` and ``INTAKE_HELD``. Single
       trims then bring the free pages to the reserve, and intake must
       resume with no register change
   * - ``top_log_rewrite_limit``
     - One more failure than the limit makes the block fatal. ``STATUS``,
       the interrupt, ``ST_FATAL`` completions and no later log page, then
       a reset without a dump, a mount and readback
   * - ``top_log_rewrite_limit_shutdown``
     - The same, then ``CTRL.SHUTDOWN``, whose dump must end at once with
       ``DUMP_STATUS.PHASE`` 7 and no log page
   * - ``top_log_rewrite_limit_mount``
     - The same, then the first pages of the mount fail past the rewrite
       limit. The mount must end with ``MOUNT_FAILED``, ``FATAL`` and
       ``RCV_STATUS`` STATE 8 and ERROR 7, never set ``MOUNTED``, and hand
       out no log page after the fault
   * - ``top_dram_error``
     - DRAM error responses on R and B of each client during commits, then
       ``ST_FATAL`` completions, shutdown, reset, mount and readback
   * - ``top_admission_saturate_gc``
     - Saturating writes and host reads with GC relocating, on a capacitor
       that lets about twelve stripes in above the fixed terms. ``DEBT`` and
       ``CEILING`` are sampled back to back: the debt stays within the
       ceiling, never falls below the debt that the operations in flight on
       the flash streams prove, and the ceiling equals the model's. With the
       estimate forced below the debt, ``ENERGY_LOW`` and its interrupt rise,
       and no write completes, no host or GC read and no erase is issued and
       the debt does not rise until the estimate recovers. Then
       ``ERASE_MARGIN`` is raised so that no erase fits even at the fixed
       debt while a write does: writes are admitted and no erase is issued.
       The grant cycle itself is not visible at the ports, so the bound
       after each grant is checked only at the samples, and exactly by the
       design's assertion and ``nrg``
   * - ``top_admission_stripe_drain``
     - Debt held at the ceiling and a health test started, while every
       buffered stripe must still drain without admission
   * - ``top_admission_headroom_change``
     - On an idle block with the ADC code forced, whose ``DEBT`` must first
       equal the model's fixed terms, ``HEADROOM`` is lowered to the largest
       value at which the model's ceiling no longer holds the debt plus the
       cost of one write, and one WRITE reaches the command port at an
       offset of 0 to 44 cycles from the cycle in which the APB transfer
       completes. The write must not be acknowledged within 1,200 cycles and
       ``DEBT`` must not rise. ``HEADROOM`` is then restored and the write
       must complete. The same sweep with ``HEADROOM`` one step higher, where
       the write just fits, must acknowledge it. Every offset is judged both
       ways. The ceiling, the fixed terms and the write's cost come from the
       model's energy and cost arithmetic
   * - ``top_admission_cost_change``
     - The same sweep with ``HEADROOM`` leaving room for one and a half
       writes and a write of ``COST_TLC_PROG`` while mounted, raised to the
       least value at which the write would no longer fit. The cost
       registers are locked while mounted, so that write and the write of
       the old value after it must get PSLVERR, ``COST_TLC_PROG`` must read
       the old value, and the write at every offset must be admitted under
       the old cost, with ``DEBT`` back at the old fixed terms before the
       next trial
   * - ``top_debt_log_page``
     - With distinct cost registers, ``IDLE_TIMEOUT`` 0, GC off and no
       periodic snapshot, ``DEBT`` is compared with the debt formula at
       quiet points, where no command or flash operation is outstanding and
       the only records are the expected ones of the writes left in partial
       stripes. It must reach the formula within 400,000 cycles and still
       hold it 20,000 cycles later, after format, after each of three writes
       on one stream and one on another, after every trim and after the
       stripes are padded. Single trim chunks then take R to 4,091, 4,092
       and 4,093 from 3 and from 4 buffered writes, and to 4,092 and to 1
       from none. Every ``DEBT`` sample in the 100 cycles after the TRIM is
       taken must be the quiet value until the chunk is admitted and the
       formula with the chunk's LPAs added to R from then on, so the debt
       steps by 256 × ``COST_LOG_PAGE`` exactly when R passes a multiple of
       4,092. R of 8,184 is not reached, because the records staged in an
       open page are not fixed by the interface at any quiet point
   * - ``top_admission_health_test``
     - A health test on a capacitor aged to 75% of ``CAP``, with
       ``HT_MARGIN`` set so that the write does not fit the test's lowered
       ceiling, and the fixed cost set so that it fits the ceiling of the
       old ``CAP`` but not that of the measured one at any code the
       capacitor reaches. One WRITE per test reaches the port at an offset
       of 0 to 44 cycles from the earliest cycle in which ``CAP`` can have
       taken the result. That cycle is found once per run from
       back-to-back ``CAP`` reads and the ``HT_DONE`` interrupt, so each
       write is at its stated offset or up to two cycles nearer the change.
       No write may be acknowledged before ``CAP`` is written back, and
       ``HT_STATUS``, ``HT_CAP_MEASURED`` and ``CAP`` must show a measurement
       at or below the aged capacitance
   * - ``top_dump_energy_8mib``
     - On ``PPL_CFG_DUMP8M``: every one of the 2,048 slots acknowledged and
       held by the block, with flash statuses withheld so that none commits,
       then a cut. The energy the capacitor model loses from the cut to
       ``DUMP_DONE``, with flash work in progress at the cut charged in full,
       must be at most 85% of the model's estimate at the cut. ``make
       test`` runs it without GC, and ``make dump8m`` with a GC victim
       relocating at the cut
   * - ``top_dump_program_fail``
     - Program failures on a die during dump phase 2
   * - ``top_dump_stripe_debt``
     - Chain of one cut and a mount. ``COST_*`` equal the energy that the
       flash model draws per operation, ``COST_FIXED`` is four log pages
       (no static load), ``HEADROOM`` is 0xFFFF and the capacitor holds
       exactly the estimate at the cut, with room for 12 TLC stripes above
       the fixed terms. After a format, WRITEs (95%) and READs over LPAs 0 to
       3,999 on random streams, eight outstanding and completions taken in
       nine cycles of ten, run for 6,000 to 12,000 cycles with
       ``IDLE_TIMEOUT`` 0, and the cut falls just after a host program
       status, when admitted writes are in flight. For each stream, ``B_s``
       is the count of acknowledged writes whose slot no TLC program at the
       channels carries. The SLC programs of the dump must be at most the
       sum of ``ceil(B_s / 16)`` plus one retry, summed over the streams
       because a dump stripe may carry units of several streams. With
       ``IDLE_TIMEOUT`` 0 every stripe closed before the dump is full, so
       the bound also covers stripes closed and not yet handed over. The
       energy drawn from the cut to the end of the dump must be at most the
       estimate at the cut, the capacitor must not reach Vmin first, and a
       commit page must be programmed. The mount that follows reads every
       acknowledged LPA back
   * - ``top_dump_program_fail_phase1``
     - A host program in flight at the cut fails in dump phase 1, and its
       units reach the dump superblock
   * - ``top_dump_log_fail``
     - Every log page of the dump fails once and is rewritten
   * - ``top_dump_erase_stop``
     - After a format, 100 WRITEs on random streams and their completions,
       then a cut. An erase requested at a channel after the latest cycle at
       which the power-fail can latch (``POWER_FAIL_FILTER + 3`` cycles after
       the cut) fails the test if it is still outstanding at the first
       ``DUMP_STATUS`` read that shows phase 2 or later, because only the
       dump can have started it
   * - ``top_dram_error_shutdown``
     - A DRAM error on a map write, then ``CTRL.SHUTDOWN``. The dump writes
       every slot not yet durable and the next mount reads every
       acknowledged LPA back
   * - ``top_map_error_install``
     - Chain of a shutdown and a mount. After a format, WRITEs of LPAs 104,
       107, 117, 122, 131 and 137 on stream 3 become durable and their slots
       return, then the same six are written again with ``IDLE_TIMEOUT`` 0
       and stay in a partial stripe. A rewrite of LPA 104 follows, and the
       map write of its install is answered SLVERR. The rewrite must end
       ``ST_FATAL`` and ``STATUS.FATAL`` must set. After ``CTRL.SHUTDOWN``
       ``DUMP_UNITS`` must equal the acknowledged slots that the block held
       at the shutdown (six), and after the mount every LPA of the span
       must read back its last acknowledged write
   * - ``top_map_error_commit``
     - The same with LPAs 100, 108, 118, 122, 130 and 136 on stream 1, where
       ``IDLE_TIMEOUT`` 50 then closes the partial stripe and the commit's
       map write of LPA 100 is answered SLVERR after the stripe's program
       has passed
   * - ``top_map_error_trim``
     - The same with LPAs 140 and 149 on stream 2, where a TRIM of LPA 140
       meets the error on its map write. The TRIM must end ``ST_FATAL``, and
       LPA 140 must read back exactly its buffered rewrite after the mount,
       because the operation that saw the error writes nothing
   * - ``top_map_error_snapshot``
     - LPA 900 is written and durable, then ``SNAP_INTERVAL`` is 1 while
       WRITEs of LPAs 1,024 to 3,071 (each once) keep snapshots running.
       Once the snapshot of segment 11 is read and a commit has been
       answered OKAY within 1,200 cycles of its first read (up to eight
       rounds of snapshots are tried), LPA 900 is written again, and its
       install's map write is answered SLVERR 3,000 cycles late. The run
       fails with ``case not reached`` unless the snapshots went segment 10,
       then 11, ahead of the install's write, at least one commit was
       answered OKAY between the snapshot of segment 11 and 1,000 cycles
       before the error, and no snapshot read of segment 0 came before the
       error, so that the snapshot of segment 0 was due and waited for the
       install. No snapshot read of the entry of LPA 900 may follow the
       error. ``DUMP_UNITS`` and the mount are checked as above
   * - ``top_map_error_refused``
     - Chain of a shutdown and a mount, on seeds 1 to 4, with
       ``SNAP_INTERVAL`` 0xFFFF. WRITEs of LPAs 104, 112, 121, 131, 139 and
       146 on stream 2 become durable and their slots return, then the same
       six are written again with ``IDLE_TIMEOUT`` 0 and stay in a partial
       stripe. From then on DRAM answers every write burst of ID 0 over the
       map beat of LPAs 5,512 to 5,519 with SLVERR or DECERR (drawn by seed)
       and performs none of them. A WRITE of LPA 5,516, never written
       before, follows, and the first refused write must be its install's
       single-beat write of the tag. The WRITE must end ``ST_FATAL`` only
       after its fourth write-back is refused, each write-back must carry the
       unmapped entry with the install's address and strobe, at most five
       writes may reach the beat, and ``STATUS.FATAL`` must set.
       ``CTRL.SHUTDOWN`` follows 100,000 cycles after the WRITE. The dump must
       end in phase 6 with ``DUMP_UNITS`` 6 and one commit page programmed,
       and after the mount every LPA is read, the six must return exactly
       their buffered rewrites and LPA 5,516 must read unmapped
   * - ``top_map_error_refused_written``
     - The same, but DRAM stores the first refused write, so the entry holds
       the tag after the give-up. ``SNAP_INTERVAL`` is 1 while WRITEs of LPAs
       6,144 onward on streams 0, 1 and 3 keep snapshots running, and the
       WRITE of LPA 5,516 is sent as the snapshot of segment 4 is read, with
       each refused write answered 3,000 cycles late. The run fails with
       ``case not reached`` unless the snapshots seen before it went segment
       3, then 4, no snapshot of segment 5 was read before the install's
       write was taken, and at least one commit was answered OKAY between
       the snapshot of segment 4 and 1,000 cycles before the install's
       answer, so that the snapshot of segment 5 was due while the install
       was in flight. No snapshot read of segment 5 may follow the install,
       and no snapshot of any segment may begin more than 1,000 cycles after
       a read of ``STATUS`` first shows ``FATAL``. ``DUMP_UNITS`` must equal
       the acknowledged slots held at the shutdown, and the mount is checked
       as above
   * - ``top_map_error_read_refused``
     - Chain of a shutdown and a mount, on seeds 1 to 4. The six rewrites
       of ``top_map_error_refused`` wait in a partial stripe, then
       ``SNAP_INTERVAL`` is 1 while the WRITEs of
       ``top_map_error_refused_written`` keep snapshots running. Once the
       snapshot of segment 4 is read and a commit has been answered OKAY
       within 1,200 cycles of its first read (up to eight rounds), DRAM
       refuses every read and write burst of any ID over the map beat of
       LPAs 5,512 to 5,519 with SLVERR or DECERR (drawn by seed), each
       refused read answered 3,000 cycles late, and a READ of LPA 5,516
       follows. The first refused read must be the READ's single-beat
       lookup on ID 0. The case checks of ``top_map_error_refused_written``
       apply to the lookup. The READ must end ``ST_FATAL``,
       ``STATUS.FATAL`` must set, exactly one read of ID 0 and no write may
       reach the beat, and no read of ID 1 may reach it up to the end of
       the dump. ``CTRL.SHUTDOWN`` follows 100,000 cycles after the READ.
       The dump must end in phase 6 with ``DUMP_UNITS`` equal to the
       acknowledged slots that the model holds at the shutdown and one
       commit page, and after the mount every LPA is read, the six must
       return exactly their buffered rewrites and LPA 5,516 must read
       unmapped
   * - ``top_map_error_refused_acked``
     - Chain of a shutdown and a mount, on seeds 1 to 6, with
       ``SNAP_INTERVAL`` 0xFFFF and every completion taken at once. WRITEs
       #0 to #6 of LPAs 104, 109, 3,586, 120, 127, 138 and 147 on stream 0
       become durable and their slots return. WRITEs #7 to #13 of the same
       LPAs follow with ``IDLE_TIMEOUT`` 0, #9 of LPA 3,586 through slot 31,
       and each must end ``ST_OK`` with no host program issued. From then on
       DRAM answers every write burst of ID 0 over the map beat of LPAs
       3,584 to 3,591 with SLVERR or DECERR (drawn by seed) and performs
       none of them. WRITE #14 of LPA 3,586 through slot 119 follows. Its
       install must be the first refused write, ``STATUS.FATAL`` must set,
       each of its 4 write-backs must carry the tag of slot 31 with the
       install's address and strobe, and it must end ``ST_FATAL`` after the
       fourth. ``CTRL.SHUTDOWN`` follows 2,000 cycles after its completion.
       The dump must end in phase 6 with one commit page and ``DUMP_UNITS``
       equal to the 7 acknowledged slots that the model holds. After the
       mount every LPA is read, and each of the seven must return the
       content that the model held for it at the shutdown, which is its
       write of #7 to #13
   * - ``top_map_error_refused_acked_written``
     - The same on stream 1 with LPAs 102, 112, 119, 128, 3,370, 137 and
       146, where #11 of LPA 3,370 goes through slot 114 and #14 through
       slot 101. DRAM stores the first refused write and answers every one
       SLVERR, so the entry holds the tag of slot 101 once the write-backs
       are refused, and LPA 3,370 must still return #11
   * - ``top_shutdown_remount``
     - Shutdown, reset, mount with valid counts from the summary
   * - ``top_powercut``
     - Chain of seeded cuts under mixed random writes, reads, trims and GC
       on two to four streams, one simulator run per cut. Each mount is checked
       against the log replayed by the model, ``FREE_SB``, ``MOUNT_NO``,
       ``RCV_STATUS``, ``RCV_RECORDS`` and ``RCV_PAGES``, and every LPA is
       read back. 15% of the runs end with a shutdown, whose mount must take
       its counts from the summary. A run cuts only once a drawn number of
       writes (32 to 480) has been acknowledged, and most runs set a snapshot
       interval of 4 to 24 records so that checkpoint rounds complete within
       a run
   * - ``top_mount_cuts``
     - A second cut at each step of the mount (anchor search, map fill, log
       page reads, replay, count rebuild, dump reservation), chosen from
       ``RCV_STATUS`` and the reads seen at the flash channels, then a full
       mount
   * - ``top_pool_remount``
     - Runs without writes that end with a shutdown. ``FREE_SB`` after each
       mount equals the count after the mount before
   * - ``top_cut_gc_active``
     - Cut while GC relocates, then mount
   * - ``top_gc_uncorrectable_cut``
     - A GC victim retired by an uncorrectable read, later records durable,
       then a cut. After the mount the log retires the superblock, its units
       read back in place (the broken one with a media error), GC never
       reads it, and trimming it empty frees nothing while an untouched
       superblock trimmed the same way is freed. It is never erased
   * - ``top_cut_host_flood``
     - Cut while descriptors keep arriving at about one per cycle
   * - ``top_two_cuts_summary_skipped``
     - Two cuts in a row, the second with the summary skipped, then readback
       and block state check
   * - ``top_remount_unclean_reset``
     - Shutdown with a summary, mount, traffic, reset without a dump, mount.
       Valid counts must come from the scan
   * - ``top_discarded_pages_remount``
     - A log page held and torn by a reset while later pages complete, then
       a mount whose own pages end the log just below the number of a
       discarded page, and a second reset and mount with the log quiet. The
       discarded page must be rejected by its lower mount number, the map
       must equal the testbench's replay, and every LPA must read what it
       read before the resets. When no discarded page is numbered past the
       new log end, the test fails with its own message that the case was
       not reached, and the data checks still run
   * - ``top_anchor_rollover``
     - Anchor pairs fill and roll over with a factory-bad block in
       superblock 0, helped by log page failures that each bring an anchor.
       No erase touches a block holding the newest anchor, and a valid
       anchor is always in flash
   * - ``top_anchor_rollover_cut``
     - A cut as a die starts to erase an anchor block for reuse, with a
       factory-bad block in superblock 0, then a mount
   * - ``top_health_test_under_load``
     - Health test under saturating writes completes within 1%
   * - ``top_health_test_aged``
     - Capacitance at 100%, 80%, 60%, 40% and 20% of nominal, each test
       started under saturating writes. ``HT_CAP_MEASURED`` within 1% of the
       capacitor model and never high, equal to the register arithmetic of
       ``HT_CYCLES``, and copied to ``CAP``. ``CEILING`` then equals the
       model's for the new ``CAP``, and the fixed cost is set so that the
       ceiling binds at 20%, where fewer writes are admitted
   * - ``top_cut_during_health_test``
     - Cut during a health test with the capacitor partly drained
   * - ``top_replay_rate_segments``
     - Recovery of a log in which every page carries a segment and 512 LPAs
       repeat, against 120-cycle DRAM. Reports deltas per cycle measured at
       the ports, with the deltas counted by the model's log parser
   * - ``top_replay_rate_dense``
     - The same recovery with a quarter of the writes on 8 hot LPAs, so
       that replay meets the same LPA every few deltas
   * - ``top_replay_rate_partial``
     - After a format and ``SNAP_INTERVAL`` 0xFFFFFFFF, 20 bursts of 200 to
       400 WRITEs on random streams, each followed by 6,000 idle cycles, so
       that the page timer closes every log page part full, then a shutdown
       and a mount against 120-cycle DRAM without backpressure. Every LPA
       is read back. ``RCV_RECORDS`` over ``RCV_CYCLES``, and the model's
       deltas over ``RCV_CYCLES``, must each reach 0.5. The test fails with
       its own message if a page carries a segment or if half the log pages
       or more, or their mean, reach 1,024 records
   * - ``top_steady_state_op7``
     - On ``PPL_CFG_STEADY``: seeded random writes and reads, with trims in
       the second half. The first pass writes every LPA once in a random
       order, so that the uniform writes after it meet the overprovisioning
       of the geometry rather than LPAs never written. At each checkpoint traffic and GC stop and the log
       is flushed, and the model's parser replays the log from the newest
       anchor: its map must equal the DUT's map at every LPA, its valid
       counts the scan's, and its erase counts the flash model's. After a
       final shutdown the dump's summary must match the replay in valid
       count and state. ``HOLD_LOG`` must never be seen. From the
       first GC victim on, with the checkpoints left out, it reports host
       writes per cycle, GC units relocated per cycle (live units of
       successful GC programs at the channels), write amplification (units
       programmed, padding included, per host write), the share of die
       cycles spent programming, reading and erasing, counted in the flash
       channel models, and log records per cycle.
       Staging occupancy is not visible at the ports or registers, so
       ``STATUS`` is sampled every 100 cycles. ``make steady`` writes the
       whole logical space three times at the reset watermark, as
       ``top_steady_state_mid`` on ``PPL_CFG_STEADY_MID``, or as this test
       with ``STEADY_FULL=1``. ``make test`` runs the same test as
       ``top_steady_state_short`` on ``PPL_CFG_STEADY_SHORT``: 10,000 writes
       over 3,072 LPAs (3.26 passes), programs of 300 and erases of 1,200
       cycles, and ``GC_WATERMARK`` above the pool, so that GC runs without
       pause from the first closed superblock, with the same checkpoints.
       ``top_steady_state_short_trim`` is the same run with trims from the
       start. The runs of both targets must see ``CNT_WRITES`` equal to the writes sent and
       at least three writes of the LPAs it uses, and the short runs at least
       4 GC victims. At each checkpoint the victims since the last one and
       their mean relocations are reported beside the fewest and mean valid
       units of the data superblocks
   * - ``top_reset_mid_traffic``
     - Reset at random points of traffic, GC and the dump, with the
       sequencers and DRAM reset with it, then mount. Every LPA returns an
       acknowledged version no older than its last durable one
   * - ``top_first_cycle_after_reset``
     - A descriptor, an APB setup phase and flash statuses presented in the
       first cycle after reset. Nothing transfers before E1
   * - ``top_power_fail_filter``
     - Pulses of ``POWER_FAIL_FILTER − 2`` and ``+ 3`` periods, latch until
       reset
   * - ``top_registers``
     - Reset values, access types, locks, PSLVERR causes, ``CTRL`` refusals,
       64-bit latching. ``ADC_CODE`` with forced samples in windows of four:
       a lower sample sets ``LAST`` and ``CODE`` at once, a higher one sets
       only ``LAST``, and nine samples later, when no complete or current
       window holds the lower sample, ``CODE`` reads the higher value.
       ``STATUS`` reads 0x00000E00 in the first read after reset, and
       ``ENERGY_LOW``, ``HOLD_BLK`` and ``HOLD_LOG`` follow their comparisons
       of the registers read around ``STATUS`` after reset, with the
       estimate forced and after the format. ``HOLD_LOG`` is checked only
       where ``LOG_FREE`` is at or below ``LOG_RESERVE`` or below 8, or at
       25 or more, because the dump's part of the hold is not visible
   * - ``top_format_log_write_error``
     - ``CTRL.FORMAT`` on a blank volume, with SLVERR or DECERR on one of
       the first four write responses of the log writer (ID 1), both chosen
       by the seed. ``STATUS.FATAL`` must be read within 2,000 cycles of
       the error response. The specification times ``FATAL`` only from the
       cycle in which recovery takes a beat, which the ports do not show.
       Within 100,000 cycles the format must end with ``MOUNT_FAILED`` and
       ``FATAL`` set, ``FORMATTING`` and ``MOUNTED`` clear, ``RCV_STATUS``
       STATE 8 and ERROR 2 or 7, the ``MOUNT_FAILED`` and ``FATAL``
       interrupts, and no DRAM burst or flash operation outstanding when
       the end is read. ``MOUNTED`` must still be clear 5,000 cycles later
   * - ``top_mount_fill_error``
     - The same checks for ``CTRL.MOUNT`` on a blank volume, with the error
       on one of the first four write responses of the map fill (ID 3).
       ``RCV_STATUS`` ERROR must be 2, or 1 when the anchor search has
       found no anchor before the error response
   * - ``top_format_while_fatal``
     - A format with the error on one of the first four map fill writes,
       which must end as in ``top_format_log_write_error`` with ERROR 2.
       ``CTRL.FORMAT`` is then written while ``FATAL`` is set, and ``CTRL``
       must take it. Within 100 cycles, less than one DRAM round trip,
       ``IRQ_STATUS.MOUNT_FAILED`` must set again, with ``STATUS``
       ``MOUNT_FAILED`` and ``FATAL`` and ``RCV_STATUS`` STATE 8 and ERROR
       7. No flash operation, DRAM write, ``FORMATTING`` or ``MOUNTED`` may
       follow in the next 20,000 cycles. A ``CTRL.MOUNT`` then gets the same
       checks

AXI leaves open whether a write answered with SLVERR updated its location,
so each ``top_map_error`` chain runs twice. The chain of the plain name
leaves the entry as it was, and the chain named with ``_written`` stores the
write's data before the error is answered. Either way the run fails unless
the error went to a single-beat map write (ID 0) with the strobes of exactly
the chosen LPA's entry, and DRAM holds the written entry or not as the chain
requires. The stale-overwrite checker bound into the map watches the
faulted LPA in every chain, since it is the LPA of the first install.

The two ``top_map_error_refused`` chains cover a location that refuses every
write, as a DRAM controller may do for a word with an uncorrectable error
under the read-modify-write of a strobed write. The DRAM model counts every
write burst over the refused beat, so a block that keeps writing the entry
back, or that issues fewer than four write-backs before the WRITE completes,
fails the run. ``top_map_error_read_refused`` covers a word whose reads are
refused too, and the model counts the refused reads by ID, so a snapshot
that reads the beat after the fatal error fails the run. Because the
lookup's late answer holds back every later read of ID 0, no commit can
stage a record while it waits, so that chain and ``top_map_error_snapshot``
send their request only after a commit has made the next snapshot due.
The two ``top_map_error_refused_acked`` chains hold acknowledged slots whose
entry lies in such a beat, with the entry left at the slot's tag or changed
to the tag of the failed WRITE. The dump must make every one of them durable
all the same, because the next mount rebuilds the map from flash and not from
DRAM.

Log-space chains
~~~~~~~~~~~~~~~~

These chains check the log-space rule at the top level (design document,
section Log space). Each run of them sets ``LOG_RESERVE`` to the bound that
the specification gives for the test configuration (62 pages), runs with GC
off and ends in a cut. Every mounted run replays the saved flash in the
model from the anchor with the highest number and checks the window before
any traffic: it must hold a block summary, and unless it starts at the format
point, a snapshot of every segment. At ``MOUNTED``, ``HOLD_LOG`` must be low
and ``LOG_FREE`` above the reserve, and the flash is replayed again from the
newest anchor with the same checks. In a hold, ``LOG_FREE`` must stay at or
above the lowest free count that the specification gives for a hold without
a stop (43 pages). The last run of every chain mounts, reads back every LPA
of its span and 64 outside it, and scans the map.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Chain
     - Runs and checks
   * - ``top_log_space_stop_run``
     - A format, a snapshot of every segment, single-record pages until
       intake holds, and a cut in the hold, with no write completing while
       it lasts. Then 7 mounts, each cut at the next mount step in turn
       (anchor search, map fill, page reads, replay, count rebuild, dump
       reservation, and after 1 to 8 flash programs of the mount), 2 mounts
       each cut within 2,000 cycles of ``MOUNTED`` with no command sent, and
       a last mount. ``make log_space_long`` runs 30 and 30
   * - ``top_log_space_snapshot_stops``
     - The same start, then k = 2 mounts each cut after 1 to 6 log page
       requests once the mount has taken a snapshot. The first log page that
       the first of them requests fails, and the first erase of a log
       superblock requested in the second fails, so that a die goes bad in
       the log. Each of these cuts waits until its failure has returned,
       which must happen before ``MOUNTED``. At least one cut must fall in a
       mount's snapshots, and the last mount completes
   * - ``top_log_space_trim_span``
     - 6,144 LPAs written, single-record pages to 4 above the reserve, then
       a TRIM of every LPA in chunks of 256. The trim must complete within
       1,500,000 cycles, the hold must come during it and snapshots must be
       taken during it. The second run repeats this and cuts at a random
       point of the hold inside the trim
   * - ``top_log_space_snapshot_in_flight``
     - Writes with a snapshot every 16 records until ``NEXT_PAGE_NO`` has
       passed a log superblock, a round and a drawn part of a second log
       superblock. The program of the log page two numbers ahead is then
       held at its channel for 5,000 to 40,000 cycles while later pages
       complete. The flash replayed from the newest anchor must pass the
       window checks and end before the held page. The page is let go at
       the cut, so the dump can finish
   * - ``top_log_space_first_round``
     - With the reset ``SNAP_INTERVAL`` after format, so that no segment
       has a snapshot, intake must hold within one page of the reserve plus
       one page per segment (74). Cuts follow in the hold, in the next
       mount after 1 to 8 of its programs, and after the mount after that
   * - ``top_log_space_summary_edge``
     - Writes with a snapshot every 8 records until a summary page numbered
       past the first log superblock and a round lands in the last row of a
       log superblock. The next summary page is held at its channel until
       every page before it is done and for 10,000 to 40,000 cycles more.
       The flash replayed from the newest anchor must pass the window checks
       with the last-row summary as its newest. The held page is let go at
       the cut
   * - ``top_log_space_anchor_cut``
     - Writes with a snapshot every 8 records, a cut up to one SLC program
       time after an anchor program is requested, then in the next run a
       cut up to one erase time after the erase of a log superblock is
       requested
   * - ``top_log_space_window``
     - 600,000 cycles of writes on 4 streams, with TLC programs of 300
       cycles and a snapshot every 16 records. Every 5,000 cycles
       ``LOG_FREE`` must be at or above the reserve less one dump, and ``NEXT_PAGE_NO`` less the start of the
       newest anchor at most a round (13 pages) plus a log superblock (64
       positions) plus the 16 pages that may be numbered ahead of the
       durable page. The replay window of the next mount must be at most a
       round plus a log superblock. ``make log_space_long`` runs 6,000,000
       cycles and prints the widest window

``make test T=chain/top_log_space_stop_run_long``, the other chain of ``make
log_space_long``, passed all its 62 runs on seed 1 at ``LOG_RESERVE`` 62. Each
of its 30 stops before ``MOUNTED`` fell while the block was unmounted, each of
the 30 after it ended in a complete dump. Its replay windows reached 214
pages after the single-record pages that bring the log to the reserve, and 76
at its last mount.

The figures below are from the window chains, seed 1, at ``LOG_RESERVE`` 62.
A page with a segment is counted from its trailer as it is programmed.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 14 28

   * - Run
     - Log pages, with a segment
     - Widest from the newest anchor to ``NEXT_PAGE_NO``
     - Widest replay window at a mount
     - Lowest ``LOG_FREE``
   * - ``make test``, ``chain/top_log_space_window``
     - 218, 194
     - 82 (limit 93)
     - 41 (limit 77)
     - 174
   * - ``make test T=chain/top_log_space_window_long``, one of the two
       chains of ``make log_space_long``
     - 828, 757
     - 82 (limit 93)
     - 69 (limit 77)
     - 174

Model cases of the log-space rule
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The counterexamples of the log space and message models (protocol models
document, section Log-space rule counterexamples) are driven by top-level
tests rather than chains, because their stops are resets without a dump. The
testbench tears the log pages still programming at each reset, as a reset
tears a program in progress, and the test mounts again in the same run. Each
test ends with a mount, the testbench's replay of the log compared with the
map, a read back of every LPA written and a map scan, under a watchdog of
6,000,000 cycles. The tests marked 62 run at the reset value of
``LOG_RESERVE``, the others at 32.

.. list-table::
   :header-rows: 1
   :widths: 18 24 58

   * - Case
     - Test
     - Stimulus and checks
   * - Rewritten page behind the start (rule 18)
     - ``top_log_space_rewrite_behind_start``
     - After two rounds of snapshots, the first snapshot page placed at the
       sixth die of the last row of a log superblock is held until the two
       pages after it are requested, and then fails, so its rewrite opens the
       next log superblock behind them. After every 16 writes, no page found
       going back from the newest anchor's start position to the first
       erased position may be numbered at or after the anchor's start. The
       writes go on until an anchor starts past the page after the failed
       one, then a reset and a mount
   * - Mount lookahead over discarded pages (rule 20)
     - ``top_remount_lookahead_discarded_pages``
     - A log page fails once and its rewrite is held while later pages
       complete. At the reset the next position on the rewrite's channel
       must be unprogrammed and at most one page per other channel numbered
       past it. The first mount ends the log before the failed page and 32
       writes make its pages durable. After a second reset the mount must
       continue past the first mount's last page
   * - Snapshot hold at the reserve (rule 21)
     - ``top_log_space_stop_after_failed_snapshot`` (62)
     - A snapshot of every segment twice, then single-record pages until
       intake holds. The first snapshot page after a summary fails and its
       rewrite is torn by a reset. The mount must set ``MOUNTED`` with
       ``HOLD_LOG`` low and ``LOG_FREE`` above ``LOG_RESERVE``
   * - Mount that keeps the anchor's start (rule 19)
     - none of its own
     - The held-page sequence of the case is not driven. With rule 22 the
       model finds no error in it. ``top_log_space_stop_run`` and
       ``top_log_space_snapshot_stops`` check ``MOUNTED`` above the reserve
       after mounts that find the log at the reserve
   * - Pages beyond the durable page (rule 22)
     - ``top_log_space_held_page_channel_order``
     - A log page is held on its channel while writes go on. The next
       position on that channel must stay unprogrammed and at most one page
       per other channel may be numbered past the held page. A reset tears
       it, and the mount's first page may lie at most one position per
       channel past the old log end. ``top_log_space_snapshot_in_flight``
       holds a snapshot page the same way before a cut
   * - Two resets after a bad die (liveness of the log space model)
     - ``top_log_space_two_resets_after_bad_die`` (62)
     - The start of the rule 21 test, then the log page numbered one above
       ``NEXT_PAGE_NO`` at the hold fails. Its rewrite and every later-numbered
       page started after the failure are held and torn by a reset. In the mount the first log page completes
       and the later ones are held, and a second reset tears them before
       ``MOUNTED``. The last mount must set ``MOUNTED`` with ``HOLD_LOG``
       low and ``LOG_FREE`` above ``LOG_RESERVE``

All six pass on seed 1, with the following figures from their logs.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Seed 1
   * - ``top_log_space_rewrite_behind_start``
     - Page 61 failed at position 61 and was rewritten in the next log
       superblock, behind page 62. The anchors' start went from page 0 to
       page 127 in one move, and 291 anchor checks passed
   * - ``top_remount_lookahead_discarded_pages``
     - Three pages past the failed one, and five positions between the old
       log end and the first mount's page. That is within the channels plus
       the rewrite limit (11), so the run does not tell the model's old
       lookahead from the specified one (41)
   * - ``top_log_space_stop_after_failed_snapshot``
     - Page 195 failed, one page torn, 16 snapshots in the mount, and
       ``LOG_FREE`` 100 at ``MOUNTED``
   * - ``top_log_space_held_page_channel_order``
     - Three pages past the held page, and the mount's page four positions
       past the old log end
   * - ``top_log_space_two_resets_after_bad_die``
     - Page 197 failed, two pages torn at the first reset and four at the
       second, and ``LOG_FREE`` 93 at ``MOUNTED``. The liveness failure that
       the model found with three pages per stop does not occur with the
       RTL's reserve

Cover points
------------

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - No.
     - Event
   * - 1
     - 64 map operations in flight
   * - 2
     - A host operation waits on an entry of each other source (trim, commit,
       GC, dump)
   * - 3
     - Commit miss after a rewrite, and after a trim
   * - 4
     - Remap miss after a host write, and after a trim
   * - 5
     - Install over a tag whose slot is queued, in a stripe, and committing
   * - 6
     - Superseded slot dropped at pop
   * - 7
     - Read hit completion held for more than 1,000 cycles while its LPA is
       rewritten and committed
   * - 8
     - 128 releases queued while ``m_cpl_tready`` is low
   * - 9
     - Command inside the trim range waits while one outside passes
   * - 10
     - Trim of a tag whose durable value is unmapped
   * - 11
     - Segment lock granted while commits for the segment wait
   * - 12
     - Snapshot of a segment that holds tags
   * - 13
     - Idle padding with 1 and with 15 live units
   * - 14
     - GC flush for a victim with tag-held units, victim excluded and chosen
       again
   * - 15
     - Program failure in a host stream, the GC stream and dump phase 2
   * - 16
     - Erase failure, and a superblock with two bad dies
   * - 17
     - Log page failure once, and rewrite-limit failures in a row
   * - 18
     - Erase held by the read drain
   * - 19
     - Erase and a later program of one (die, block) queued together
   * - 20
     - Third sequencer place taken by a log page while two data operations
       are outstanding on the die
   * - 21
     - Status valid on all 8 channels in one cycle
   * - 22
     - Each admission kind held, an erase held by its margin while a write is
       granted, a zero-cost write granted, two requests in one cycle
   * - 23
     - ``ESTIMATE`` below ``DEBT`` after a program failure
   * - 24
     - Health test success under load, and each abort reason
   * - 25
     - Dump by power-fail and by shutdown, with the summary written and
       skipped
   * - 26
     - Power-fail while a descriptor waits for admission, during trim
       expansion, during a health test, during format, during mount, and while
       intake is held
   * - 27
     - Recovery candidate rejected for its mount number, and one chosen by
       the higher mount number
   * - 28
     - Recovery candidate failing its CRC with another copy taken
   * - 29
     - Rewritten page found at the far edge of the window
   * - 30
     - Valid counts from the summary, and from the scan
   * - 31
     - Anchor pair rollover, and fallback to the previous pair
   * - 32
     - Reset with every unit busy
   * - 33
     - A transfer at E1 on the command, status, APB and AXI ports
   * - 34
     - DRAM error on R and on B for each client
   * - 35
     - PSLVERR for each cause
   * - 36
     - ``_LO`` then ``_HI`` read of a 64-bit register whose value changes in
       between
   * - 37
     - Superblock closing with pending commits, released after the last one
   * - 38
     - Superblock closing empty
   * - 39
     - Dump superblock using its retry stripes
   * - 40
     - Health test, GC and a snapshot active together

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 20 28 22 14 16

   * - Target
     - Figure
     - Test
     - Make target
     - Result
   * - Clock
     - 320 MHz at the ASAP7 slow corner, no negative setup or hold slack at
       slow and fast corners
     - synthesis and layout
     - ``synth``, ``pnr``
     - Every unit laid out alone routed with no violation, was proved
       equal to its RTL and met setup and hold at both corners, the least
       being 11.3 ps of setup in ``ppl_jrnl`` at the slow corner and 4.0 ps
       of hold in ``ppl_wbuf`` at the fast one. ``ppl_top`` at production
       size meets the clock in its bare netlist by 132.2 ps, and by the
       layout estimate by 17 ps. The synthesized top passes ``top_smoke`` on
       one seed from unknown state (``gates``)
   * - Map operations in flight
     - 64
     - ``map``
     - ``test``
     - 64 reached
   * - Map throughput
     - Reported in operations per cycle against 120-cycle DRAM (no customer
       figure)
     - ``map``
     - ``test``
     - 0.48 lookups and 0.256 read-modify-write operations per cycle
   * - Replay rate
     - At least 0.5 deltas per cycle against 120-cycle DRAM, on full pages
       and on pages of 20 records and more
     - ``rcv_mount``, ``top_replay_rate_segments``,
       ``top_replay_rate_dense``
     - ``test``, ``replay_rate``
     - In ``rcv_mount``, seeds 1 to 3, on 24 full pages: 0.92 to 0.96 with a
       segment and 1.00 without one. On 96 pages without a segment: 0.98
       with 230 to 310 records, 0.88 with 60 and 0.60 with 20. The target
       is asserted on these five. With a segment on every one of 96 pages:
       0.52 to 0.53 with 230 to 310 records, 0.19 with 60 and 0.07 with 20,
       so the target is not met on pages of 60 records or fewer that all
       carry a segment, because each copy of a segment waits for the older
       replay writes of its class and costs 250 to 280 cycles. Pages of 310
       records or fewer are measured with flash reads of 60 cycles, as in
       the top-level testbench. With the test's own reads of 3,000 to 6,000
       cycles, one at a time on each of the 8 dies, pages of 230 to 310
       records replay at 0.24 to 0.26. The flash model charges no time per
       unit, so the shorter page fetches do not show in these figures.
       ``RCV_RECORDS`` over ``RCV_CYCLES`` is within 0.07 of each figure.
       The map model retires a replay when its write is taken, as
       ``ppl_map`` does. At the top level, with 20% DRAM backpressure,
       0.635 in the replay step and 0.455 from the ``CTRL.MOUNT`` write to
       ``MOUNTED`` over 23,605 deltas of 512 LPAs in 8 log pages of up to
       3,836 records, 6 with a segment (``top_replay_rate_segments``), and
       0.619 and 0.417 over 18,767 deltas in 6 log pages, 4 with a segment,
       with a quarter of the writes on 8 hot LPAs
       (``top_replay_rate_dense``), each on seed 1 with
       ``make test T=chain/NAME``. The last mount of ``top_mount_cuts``
       replays 310 deltas in 17 log pages of 1 to 318 records at 0.114 in
       the replay step and 0.27 over ``RCV_CYCLES``. Of its 2,725 cycles in
       the replay step, about 1,600 pass before the first page is applied,
       as the first choice waits for the probes of ``2W + 3`` positions
   * - Replay rate on part-full pages
     - At least 0.5 deltas per cycle against 120-cycle DRAM
     - ``top_replay_rate_partial``
     - ``test``, ``replay_rate``
     - 0.947, 0.941, 0.938 and 0.943 records per cycle (``RCV_RECORDS``
       over ``RCV_CYCLES``) and 0.945, 0.939, 0.936 and 0.940 deltas per
       cycle on seeds 1 to 4, over 24 pages replayed in 246 to 284 cycles
       each. Of these, 21 are log pages, one of 6 records from the format and
       20 of up to 389 records closed by the page timer. The replay step as
       polled in ``RCV_STATUS`` reaches 0.725 to 0.754
   * - Energy estimate
     - Within 0.25% of the double model and never above it, every code
     - ``nrg``, ``top_energy_estimate``
     - ``test``
     - worst 0.0087%, never above
   * - Dump energy
     - At most 85% of the granted energy, full 8 MiB admission with GC in
       flight
     - ``top_dump_energy_8mib``
     - ``test``, ``dump8m``
     - 46.7% and 47.0% on seeds 1 and 2 with all 2,048 slots held and no
       GC (``test``), and 35.9% and 35.6% with a GC victim relocating at the
       cut (``dump8m``)
   * - Capacitance measurement
     - Within 1% from 20% to 100% of nominal, never high
     - ``nrg``, ``top_health_test_aged``
     - ``test``
     - worst 0.29%, never high (``nrg``). Worst 0.43% on seed 1 and 0.25%
       on seed 2, never high, over the five capacitances of
       ``top_health_test_aged``
   * - Admission after a ceiling change
     - A new capacitance, headroom or cost value takes effect before any
       later grant
     - ``top_admission_headroom_change``, ``top_admission_cost_change``,
       ``top_admission_health_test``
     - ``test``
     - With the energy unit's admission hold, seeds 1 and 2 pass the
       ``HEADROOM`` sweep (90 writes each, none judged wrong) and the health
       test sweep (45 health tests each). On the version before the hold,
       the write was acknowledged under the old ceiling at offsets 0 to 2
       after a ``HEADROOM`` write and 0 to 9 (seed 1) or 0 to 8 (seed 2)
       after a health test. Seeds 1 and 2 pass the cost sweep (45 writes
       each), in which every write of ``COST_TLC_PROG`` while mounted is
       refused with PSLVERR and every write is admitted under the old cost
   * - Power cuts
     - 2,000 seeded cuts, every acknowledged LPA reads back its last content
     - ``top_powercut`` (100 seeds)
     - ``powercut``
     - Run in part. On this version 222 cuts were made (seeds 1 to 8, 99
       and 100 whole, and 5 or 6 runs of seeds 9 to 12), every one a cut
       under traffic, and all passed. 205 of them had a GC victim in their
       run and 160 followed GC relocations. Writes acknowledged before the
       cut ranged from 43 to 534 (median 287), with 2 runs below 50 and 8
       at 500 or more. A run took 124 s of wall time on average at four to
       five runs at a time on a heavily loaded machine. Earlier versions,
       whose runs cut after a drawn number of cycles, made 252 cuts, all
       passed, but 182 of them made fewer than 50 writes
   * - Steady state
     - 7% overprovisioning, map and block states match after every
       checkpoint
     - ``top_steady_state_op7``, ``top_steady_state_mid``,
       ``top_steady_state_short``, ``top_steady_state_short_trim``
     - ``test``, ``steady``
     - The short runs pass on seeds 1 and 2 (``make test
       T="top/top_steady_state_short top/top_steady_state_short_trim"``), at
       37.5% overprovisioning and not at 7%. With 256 GC slots, from the
       first victim on and with the checkpoints left out, seeds 1 and 2 of
       the short run and then of the trim run reach 0.0238, 0.0239, 0.0242
       and 0.0235 host writes per cycle, 0.0567, 0.0560, 0.0569 and 0.0576
       GC units relocated per cycle, write amplification 3.56, 3.50, 3.51
       and 3.61, with the dies programming 20.0% to 20.4% of the time,
       reading 11.2% to 11.5% and erasing 13.7% to 14.3%. With the 32 GC
       slots of the previous version the same runs reached 0.0282 to 0.0298
       host writes and 0.0095 to 0.0097 GC units per cycle, write
       amplification 1.35 to 1.37 and 9.2% to 9.8% programming. Their
       ``GC_WATERMARK`` above the pool keeps GC running, so faster GC moves
       more units of superblocks that are still nearly full.
       ``make steady`` with the production die times passes on seed 1, on
       the version before the admission hold and the GC slot change, with the
       same 256 GC slots: 529,704 writes (3.00 passes over 176,568 LPAs) in
       81.76 million cycles, checkpoints 1 to 6 and the shutdown matching,
       5,344 GC victims, ``HOLD_LOG`` in none of 732,040 samples and lowest
       ``LOG_FREE`` 35. From the first victim on, with the checkpoints left
       out, it made 0.00488 host writes and 0.0491 GC units relocated per
       cycle, write amplification 11.5, with the dies programming 30.8% of
       the time (TLC 30.6%, SLC 0.2%), erasing 39.1% and reading 3.0%.
       Between checkpoints, write amplification falls from 24.8 (2 to 3, no
       trims yet, GC moving 717.2 units per victim against a mean of 744.5
       valid units in the closed superblocks) to 11.3, 5.2 and 4.0, and host
       writes per cycle rise from 0.0023 to 0.0050, 0.0109 and 0.0134.
       A run on a later version, with the admission hold and the GC slot
       change, gave the same figures within 2% at checkpoint 2 (0.00364 host
       writes and 0.0513 GC units per cycle, write amplification 15.6) and
       was then stopped.
       With programs of 300 and erases of 1,200 cycles (the previous version
       of the test), ``make steady`` passed on seed 1: 3.00 passes in 48.89
       million cycles, 4,886 victims, write amplification 10.7 at 0.0082
       host writes and 0.087 log records per cycle, every checkpoint and the
       shutdown matching, and ``HOLD_LOG`` in none of 438,001 samples.
       ``STEADY_FULL=1`` has not completed: a run of seed 1 on an earlier
       version of the test was stopped after 63.4 million cycles at 983,962
       host writes (1.36 passes over the LPAs), with checkpoints 1 to 5
       matching
   * - Coverage
     - 90% of lines and branches, every cover point hit
     - all tests
     - ``coverage``
     - Run in part. The unit tests alone reach 97.1% of lines and 96.5%
       of branches. With 23 of the 47 top-level tests added, 97.7% and
       97.4%, and 16 of the 40 cover points. The other top-level tests and
       the chains have not been run in the coverage build

``make test`` runs the ``top_powercut`` chain for 2 cuts on each of 2 seeds
to stay within the CI time, and the directed chains once. The directed cut
tests of this plan run as chains of ``dv/top/chains.list``, in which the run
after the cut mounts and checks as ``top_powercut`` does. ``make powercut``
runs the full 2,000 cuts and is required for a release.

Assertions
----------

Concurrent assertions sit at the end of each module. The list below is the
minimum.

* Every valid and ready interface: valid held and payload stable until
  ready. Every FIFO: no push when full, no pop when empty.
* Hazard tracker: no two operations in flight on one LPA. No operation issues
  into the locked segment or the trim range except the trim's own.
* Map: an entry write has a strobe of exactly one entry. A host commit writes
  only when it found its own tag, a dump commit only when the write buffer's
  record of its slot says not superseded, and a remap only when it found the
  expected PPA. A dump commit never retires with error and never writes its
  entry back. A replay never reads. Deltas never carry a tag.
* Write buffer: a release only with zero pins and no queue, stripe or pending
  commit referring to the slot, and exactly one release per taken slot.
  Pending counts never go negative.
* Intake: a WRITE is admitted only for a host-owned slot. Exactly one
  completion per descriptor. No admission after ``dump_active``.
* Block manager: a release sequence only with valid and pending counts zero.
  No erase of a superblock whose release sequence is above the durable
  sequence, or before its read drain. No superblock opens before every good
  die's erase has succeeded. Valid counts stay within the superblock's
  capacity.
* Log writer: sequences contiguous, page numbers consecutive, at most one page
  in flight per channel. No log superblock erased before a durable anchor
  starts beyond it. No anchor block holding the newest durable anchor erased.
* Flash scheduler: at most three operations outstanding per die and at most
  two outside the log class. No operation passes an older erase of its (die,
  block), and no erase passes an older operation of its (die, block). Op ids
  unique among outstanding operations.
* Energy: after every grant ``DEBT`` is at most the ceiling. Handing a stripe
  to the scheduler never raises ``DEBT``. ``holdup_load_en`` only in the load
  phase of the test, and low in the cycle after ``PF_LATCHED``.
* Dump: phases start in order, each after the previous one finished.
* Ports: AXI bursts INCR, 32-byte size, at most 16 beats, within 4 KiB, IDs
  0 to 3. Flash requests have the ``unit_count`` of their operation and
  ``tlast`` on the last beat. Every ready and valid output low in reset and
  at E0.

The formal properties below are also written as concurrent assertions and run
in every simulation.

Formal proofs
-------------

SymbiYosys runs six proofs of four properties. Each unit is read without its
own assertions, inside a formal top that holds an abstract environment, the
assumptions that state the interface rules, and a property checker. The
prover takes immediate assertions and clocked assertions of one expression,
so every proved property is written in that form. The checkers are also bound
into the top-level testbench and the map, block manager and dump unit tests,
where the same properties run again as implications in every simulation.
``make formal`` runs the proofs, and the build chapter describes the files
and how a result is decided.

Proofs run at ``PPL_CFG_FORMAL`` unless the table names a smaller
configuration. ``PPL_CFG_BLK_PROOF`` has 2 dies of one TLC page and 4
superblocks (superblock 0, one log superblock and two data superblocks) with
one host stream, so that a superblock fills with two placements.
``PPL_CFG_MAP_PROOF`` keeps ``PPL_CFG_FORMAL`` with 2 map operations in
flight, the fewest at which two operations meet on one DRAM beat, and its
abstract DRAM holds 2 reads and 2 writes. Both are set in
``dv/formal/ppl_fv_pkg.sv``.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Proof
     - Property
     - Method and depth
   * - No stale overwrite
     - On ``ppl_cmd`` and ``ppl_map`` with an abstract DRAM of free latency and
       free commit and remap order, the entry of a watched LPA changes only
       by an install, a trim, a host commit whose slot's tag it holds, a dump
       commit whose slot's record says not superseded, a remap that finds its
       expected PPA, or a replay
     - The ordering part on ``ppl_cmd``: k-induction, depth 3. The entry
       rule on ``ppl_map``: bounded, depth 19, and PDR at
       ``PPL_CFG_MAP_PROOF``, which does not finish
   * - No erase of referenced block
     - On ``ppl_blk`` with an abstract log writer and map delta stream, no
       erase is issued to a superblock whose valid or pending count is
       non-zero, whose last delta out is not durable, or whose read drain has
       not finished
     - At ``PPL_CFG_BLK_PROOF``: PDR, which does not finish, and bounded,
       depth 24
   * - Bounded dump progress
     - On ``ppl_dump`` with abstract units that finish each request within 16
       cycles, every phase starts within 32 cycles after the previous one
       finished, and the commit page is requested within 160 cycles of the
       start
     - Bounded, depth 200
   * - Code register reset
     - On ``ppl_nrg``, the reset value of the estimator's code register
       reaches no product
     - k-induction, depth 4

No stale overwrite
~~~~~~~~~~~~~~~~~~

The proof is split in two at the port between the units. The hazard proof
shows on ``ppl_cmd_hazard``, the part of ``ppl_cmd`` that orders map
operations, that at most one operation on the watched LPA is between its
transfer to ``ppl_map`` and its retire. The map proof assumes exactly that
and shows the entry rule on ``ppl_map``. Both use the same checker, so the
assertion proved in the first is the assumption of the second.

The watched LPA is any constant below ``lpas``, and the DRAM holds any
constant entry for it at reset. The checker pairs the map's write addresses
and data in order, as the memory does, keeps the entry as the writes have
left it, and checks every write to the watched entry against the operation
in flight on that LPA. An install must write its own tag, a trim unmapped, a
replay its PPA, a host commit its PPA over its own tag and a remap its PPA
over the expected PPA. A dump commit must write its PPA, whatever the entry
holds, and only after the ledger answered that its slot is not superseded,
and it must not write the entry back. A lookup or a GC check must write
nothing, and no operation writes twice.

The abstract DRAM answers reads in order after any delay, with any response
code. Writes are taken at any time, take effect in order at any later time,
and are answered after they took effect, again with any code. Only the
watched entry is stored, and every other word of a read beat returns one free
value. Requests reach the map as the tracker's sources send them and are held
until taken. Replays come only before the mount, the mount waits for the
response of every replay write, and every other operation comes after it.
Commits of the dump source come only after the dump started, and delta
credits return only for deltas taken. The ledger's superseded answer for the
watched commit's slot is one free value for the whole operation, drawn at its
issue, because the tracker holds every operation that could supersede the
slot until the commit retires. Every other ledger answer is free in every
cycle.

The environment leaves out the following.

* Intake, trim expansion and completions of ``ppl_cmd``. Host and trim
  operations enter the tracker as free requests with their interface rules,
  and the trim range is free within the LPA space.
* Host read statuses. The flash read port takes requests and returns none.
* Fields that only ride along (command id, destination, GC slot, last trim
  operation) are zero. In the hazard proof every field but the operation,
  source and LPA is zero. In the map proof entries are tags, unmapped, or
  PPAs whose bits 30 to 4 are zero, which keeps every kind of match and
  mismatch between tags, PPAs and unmapped.

Seven lemmas make the hazard proof inductive. Every operation from the
tracker's output register to the end of its retire owns a distinct valid
entry that holds its LPA, no two valid entries hold one LPA, an operation in
a source's issue stage has marked every entry of its LPA or sees it as the
previous pick, the previous pick's entry is valid and holds its LPA, the
abstract map's queue is consistent, and the checker's view of the watched
operation matches the entries. With them k-induction closes at depth 3. The
map proof has no such lemmas. They would have to follow an operation through
the read, evaluate and retire queues of the pipeline, and induction does not
close without them.

The map proof therefore runs twice. The bounded proof at ``PPL_CFG_FORMAL``
holds to depth 19. The unbounded proof runs PDR at ``PPL_CFG_MAP_PROOF``,
after ABC has merged the latches that signal correspondence shows equal or
constant. PDR proves two of the four assertions within a minute (one
operation per LPA, which the hazard proof's assumption makes trivial, and
the room of the write pairing), but it has closed neither the entry rule nor
the rule that every retire matches an issue within its limit of 300
seconds, nor in runs of up to half an hour on the shared machine, so the
entry rule is proved to depth 19 only.

The file of the unbounded proof also runs a bounded pass at
``PPL_CFG_MAP_PROOF`` to depth 22. A copy of the map that writes a dump
commit's entry back after a refused write fails the entry rule there at
step 21, while the bounded proof at ``PPL_CFG_FORMAL`` passes on it, since
the write-back comes after its depth. No cover shows that the pass reaches
the write-back of any other operation.

No erase of referenced block
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The checker keeps its own count per superblock from the block manager's
inputs: valid units from the deltas (old PPA minus one, new PPA plus one),
pending units from the pending updates, the newest sequence one cycle after
the last delta that moved a unit out, and the lookup count after the last
host lookup that found a unit in it. An erase may be issued only for a
superblock with no valid and no pending unit, whose last delta out is
durable, and whose reads counted up to its last lookup have been queued
(``rd_queued_count``) at some time since that lookup. The last delta out is
the one whose sequence the release sequence must not be below, so this is
the rule of the plan stated on the inputs rather than on the table. The read
rule is kept as a flag that is set by a lookup and cleared when the queued
count reaches it, because a difference of two 16-bit counts taken at the
erase would turn negative again after 32,768 more reads.

The abstract log writer numbers deltas and block events in arrival order and
makes any prefix of them durable at any time. The abstract map delta stream
moves a unit out of a superblock that holds one and into a superblock with a
stripe pending, a pending count follows each placement one cycle later with
1 to 16 units, as the write buffer sends it, and pending counts never fall
below zero. The environment counts units itself on the cycle of each delta,
because the checker's count follows two cycles later and would let one unit
be moved out twice. A host lookup finds a unit only in a superblock that
holds one, and read requests are queued at any time but never ahead of the
lookups or more than ``map_inflight`` behind them. The scheduler answers
every erase in issue order at any time, with success or failure, and grants
admission at any time to a request.

The environment formats and leaves out the mount (summary import, block event
replay and the close walk), bad-die reports from the scheduler, the GC sweep
and victims with their relocation counts, and the summary export. Sequences
stay below 256, and the environment holds back deltas and block events that
would wrap them.

The proof runs at ``PPL_CFG_BLK_PROOF``. An erase of a superblock that has
held data comes only after the format walk, the erase and opening of the
dump superblock, the erase of a data superblock, and its fill, close,
release and read drain. The cover is therefore a reach task: an assertion
that no such erase is issued, checked by ABC's ``bmc3`` under a directed
environment in which one host stream writes, every handshake completes at
once, the log is durable at once, and each superblock gets one unit that is
moved out again before its pending units resolve. Its counterexample, the
witness, issues that erase at step 86, and no assertion of the checker fails
before it.

The property is not proved. k-induction fails at once without lemmas, and
PDR does not finish within its limit of 120 seconds, nor in runs of up to
half an hour on the shared machine. The bounded proof holds to depth 24
with no failure, while the witness of an erase of a superblock that has held
data needs 86 steps, so the bounded pass is far from showing that such an
erase is safe. Induction needs
lemmas that tie the checker's counts to the block manager's state, for
each superblock: where it is (free pool, erase slot, erased pool, open bank,
closed, release queue, table pipeline or drain queue) and that it is in one
place only, that its bank's valid and pending counts equal the checker's
counts less the updates in flight, that the count memories' added minus
removed count equals the checker's count once it is closed, that its table
entry's base equals the removed count while it is free, and that every entry
of the release and drain queues holds a superblock with no unit, a sequence
at or above its last delta out, and a lookup count at or above its mark.

Bounded dump progress
~~~~~~~~~~~~~~~~~~~~~

A phase has finished when its end condition of the design chapter holds:
the drain and slot conditions as levels that must stay up, the log flush and
summary as their done inputs, and a skipped summary at once. The checker
counts the cycles for which the running phase has been finished and asserts
that the next phase has started within 32, and counts the cycles from the
start of the dump until ``jrnl_commit_req``. The units answer within 16
cycles: from the 16th cycle of a phase its end condition holds. Power fail,
shutdown, the filter setting, the mount state, the energy values and the map
responses are free. The log keeps running and at most one DRAM error comes,
because a stopped log or a second error ends the dump in phase 7 by design.
In simulation the commit bound is checked only while the units have answered
within 16 cycles, which the testbenches' flash and log models rarely do.
The bounded proof runs on ABC's ``bmc3``, which reaches depth 200 in a
third of the time that the SMT engine took.

Code register reset
~~~~~~~~~~~~~~~~~~~

The code register at the head of the estimate pipeline (``code_q`` in
``ppl_nrg_estimate``) loads on every cycle after reset, so its reset value is
read once, by the squares register in the first cycle after reset. The proof
runs on the whole ``ppl_nrg`` with free register values and ADC samples and
reset in the first cycle. The checker asserts that the scale is zero in the
cycle in which the squares come from the reset value, and that the rows of
partial products made from them in the next cycle are zero. Nothing else
reads the code register or those squares, so no reset value of the register
reaches an output. The covers reach the checked cycle and a later one with a
non-zero scale and non-zero rows. A copy whose scale rows reset to all ones
fails the first assertion at step 3, in the proof and in ``top_smoke``. The
mutant runner runs the same proof on the copy of mutant row 18.

Results
~~~~~~~

The figures are from one ``make formal`` run with ``JOBS=2`` on the shared
machine under a load of about 60 on its eight cores. It took 15 minutes 29
seconds, with 12 minutes 18 seconds of processor time, and ended with 4
proofs passed and 2 known failures. A proof passes only when it is proved
and every cover statement of its environment is reached afterwards.
``FORMAL_TIMEOUT`` is 1,200 seconds a task, because the reach task of the
erase proof took over 800 seconds in an earlier run under that load. The
unbounded attempts stop at their own limits of 300 and 120 seconds.

.. list-table::
   :header-rows: 1
   :widths: 24 14 26 20 16

   * - Proof
     - Result
     - Method
     - Covers
     - Time
   * - ``stale_overwrite_hazard``
     - Proved
     - k-induction, depth 3
     - 2 of 2
     - 211 s
   * - ``stale_overwrite_map``
     - Proved
     - Bounded, depth 19
     - 5 of 5
     - 352 s
   * - ``stale_overwrite_map_pdr``
     - Undecided
     - PDR, stopped at 300 s, and bounded, depth 22, with no failure
     - 5 of 5
     - 325 s
   * - ``erase_safety``
     - Undecided
     - PDR, stopped at 120 s, and bounded, depth 24, with no failure
     - Reached at step 86
     - 650 s
   * - ``dump_progress``
     - Proved
     - Bounded, depth 200
     - 2 of 2
     - 114 s
   * - ``nrg_code_reset``
     - Proved
     - k-induction, depth 4
     - 2 of 2
     - 133 s

The two map proofs gained a fifth cover statement, a dump commit applied
over the tag of another slot, and were run again alone on a lightly loaded
machine. The bounded proof passed in 114 seconds with every cover reached at
step 18. PDR stopped undecided at its limit with the same two assertions
proved, the bounded pass to depth 22 found no failure, and all five covers
were reached, in 886 seconds in all. The times in the table are from the
earlier run, before the bounded pass to depth 22 was added.

The bounded map proof stops at depth 19, the first depth at which all five
cover statements are reached (the last ones at step 18), because each step
after it takes the SMT engine longer. ABC's ``bmc3`` is no faster on this
proof, reaching step 18 after more than 200 seconds.

Protocol models
---------------

The slot, tag, commit, release, GC and recovery rules are model-checked with
Murphi before their RTL lands, at the smallest size at which requests collide.
One model covers the messages between units, and one the map pipeline cycle by
cycle with its tables and only the stalls and bypasses described in
:doc:`design`. ``make model`` runs them outside CI. Each counterexample becomes
a top-level test, and what a model leaves out is stated with its results.

Mutants
-------

Thirty one-line faults are drawn once across the units. The draw script
takes the lines of ``always_ff``, ``always_comb`` and ``assign`` statements in
each unit's own files, leaving out reset conditions, loops, system tasks and
lines with comments, and keeps only lines to which an operator below applies.
A line is control when it is a condition or a comparison, or when it drives
a one-bit signal or a state, valid, ready, grant, enable or similar flag.
Every other line is datapath. Lines are drawn with ``shuf`` from a random
source seeded by a fixed string, the unit and the class, and each line's
fault is drawn the same way from the operators that apply to it:

* ``==`` and ``!=`` swapped, ``<`` and ``<=`` or ``>`` and ``>=`` swapped
* ``&&`` and ``||`` swapped
* ``1'b0`` and ``1'b1`` swapped, ``'0`` and ``'1`` swapped, which also
  changes reset values
* ``+ 1`` and ``- 1`` swapped
* one term of a sum or difference dropped
* a constant raised by one
* an ``if`` condition, or the value of a one-bit signal, inverted
* a value tied to zero

Operators inside bit selects are left alone, so that a fault does not
change a width.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Unit
     - Mutants
     - Control and datapath
   * - ``ppl_map``, ``ppl_wbuf``, ``ppl_jrnl``
     - 4 each
     - 2 and 2
   * - ``ppl_cmd``, ``ppl_fop``
     - 3 each
     - 2 and 1
   * - ``ppl_blk``, ``ppl_nrg``
     - 3 each
     - 1 and 2
   * - ``ppl_gc``, ``ppl_dump``
     - 2 each
     - 1 and 1
   * - ``ppl_rcv``
     - 1
     - 1 and 0
   * - ``ppl_csr``
     - 1
     - 0 and 1

A unit's share is drawn in the landing where its own tests first pass, and
only then, so the draw refuses a unit whose test fails or whose rows are
already there. The rows are kept in a tab-separated table beside the draw
script, one row per mutant with its number, unit, file, line, class, old
text, new text, the test expected to kill it and a waiver reason or ``-``.
The table is committed before any mutant runs. A row leaves it only if its
mutant does not build or its line is gone, which is noted in a ``#`` line of
the table, and later draws only add rows. A row whose line is gone is
replaced by one row of the same unit and class, drawn from the current files
with ``draw.py --again UNIT CLASS`` under a seed of its own, so the table
keeps 30 live rows. The rows of ``ppl_cmd`` name the
``map`` test, which runs the hazard tracker with the map pipeline.

``make mutants`` runs the rows of the units listed in ``MUTANT_UNITS``. Each
row is applied to its own copy of the tree, after its old text has been
checked against the line, and the named test then runs on its first seed.
The unchanged tree runs each test first and must pass. A mutant is killed
only when its test fails, by a check, an assertion or its cycle watchdog. A
mismatch of the old text, a build error, a time-out and a crash of the
simulator are errors of the run. The target fails on any error and on any
survivor that is not waived, and at most two rows may be waived, each with a
reason. A survivor gets a new test or is proved equivalent with eqy or mcy.

A row whose test is ``formal/NAME`` is not simulated either. The named
proof runs on the mutant's copy (``make formal.NAME``), with ten times
``MUTANT_TIMEOUT`` as its limit. A proof that holds there shows that the
changed line cannot reach an output and counts the row as proved
equivalent, a counterexample counts it as a survivor, and an undecided proof
is an error of the run.

A row whose test is ``eqy`` is not simulated. Its mutant is proved
equivalent to the unchanged tree by eqy, with the configuration
``dv/mutants/equiv/ID.eqy`` (the row's number), in which the runner puts the
paths of the two trees. A proof that passes counts the row as proved
equivalent, a partition found not equivalent counts it as a survivor, and an
undecided proof or a time-out (ten times ``MUTANT_TIMEOUT``) is an error of
the run.

The rows of ``ppl_rcv`` name the test of the file that the line comes
from, ``rcv`` for format and ``rcv_mount`` for mount. A survivor listed in the
known failures as ``mutant/N survived`` is reported as ``XSURVIVED`` and does
not fail the target, and a listed row that is killed or proved equivalent
fails it, in the same way as a known test failure.

Every unit's share has been drawn (30 rows, 15 control and 15 datapath). On
the last run of ``make mutants`` over every unit 26 were killed, 1 was proved
equivalent, 2 were waived and 1 (row 18) survived. Row 18 is now decided by
a formal proof, and the rows of ``ppl_nrg`` alone (``make mutants
MUTANT_UNITS=ppl_nrg``) end with 2 killed and 1 proved equivalent, so the
table stands at 26 killed, 2 proved equivalent and 2 waived. Row 23 was
killed in a second run of its unit, because in the first its assertion
failed on every cycle until the time limit, which is an error of the run and
not a kill. Runs now end at the
hundredth error.

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - Row
     - Fault
     - Finding
   * - 8
     - ``requeue_pending`` default set to 1 in the queue lookup of
       ``ppl_wbuf``
     - Waived as equivalent. The default is used only for a queue number of
       5 or more, and a requeue names a host queue or the dump queue
   * - 11
     - Reset value of the energy return count of ``ppl_wbuf`` set to all
       ones
     - Waived as equivalent. The count is read only with its valid, which
       is low from reset until the count is loaded
   * - 15
     - Reset value of the anchored index of ``ppl_jrnl`` set to all ones
     - Proved equivalent. The index is read only in the log writer's space
       tracker and only with its valid, which is low from reset until the
       index is loaded. The proof takes the anchor and the space tracker
       together (harness ``dv/mutants/equiv/ppl_jrnl_anchor_space.sv``, reset
       held in the first cycle, ``PPL_CFG_FORMAL``) with the CRC compared at
       its pins, by induction of depth 4. As a check of the configuration, a
       fault that loads zero into the space tracker in place of the index
       was run through the same configuration and found not equivalent. The
       equivalence checker of the layout flow was run first on the
       synthesized mutant and gave no answer, on the whole unit and on the
       harness, so the open proof stands in (``tools/README.rst``)
   * - 18
     - Reset value of the code register at the head of the energy
       estimate pipeline of ``ppl_nrg`` set to all ones
     - Proved equivalent by the formal proof ``nrg_code_reset`` (section
       Formal proofs), which the runner runs on the mutant's copy. The
       register's reset value is read once, into the squares of the first
       cycle after reset, and those squares meet a scale that is still zero.
       An equivalence checker had given no answer on this row, and a miter
       of both copies had not been decided by the SMT engines or by PDR

Coverage
--------

``make coverage`` runs every test in Verilator with line, branch and
functional coverage, and requires 90% of the RTL's lines and branches and
every cover point above. Each exclusion is listed with its reason. The
target also fails when a run, or a run of a power-cut chain, leaves no
coverage file.

Verilator puts line points on procedural blocks and their statements, and
branch points on ``if``, ``case`` and conditional operators inside them.
Continuous assignments carry no point. A module made only of assignments
and instances, such as ``ppl_fop_chan``, is therefore absent from the
figures, and the many assignments of ``ppl_top`` and of the other units are
not measured by this target.

The full target has not been run to the end. Its last attempt, on the whole
list of 195 runs at two jobs and low priority on the shared machine at a load
average near 40, built every test folder with coverage: the unit tests in 44 to
940 s each and the three top-level configurations (the test configuration,
``PPL_CFG_DUMP8M`` and ``PPL_CFG_STEADY_SHORT``) in 1,328 to 1,614 s each,
about 3,500 s of processor time for the 21 builds together. It was stopped
after 2 hours, when 10 top-level runs (five tests on both seeds) had passed,
each in 296 to 620 s and up to 155 s of processor time, and before any unit
test had run. Those 10 runs cover 6,904 of 7,423 lines (93.0%) and 2,096 of
2,332 branches (89.9%) of the RTL, ``ppl_top`` included, and 7 of the 40 cover
points. The first seed of each of the five tests alone covers 6,893 lines,
2,088 branches and the same 7 cover points. The
unit tests alone were run with ``make coverage_report SIM=verilator_cov
T="blk csr dump fop gc jrnl map nrg prim_axi_arb prim_crc32c prim_fifo
prim_ram prim_ram_macros prim_rr_arb prim_sync rcv rcv_mount wbuf"``, which
fails as it must, because no cover point is hit and five runs failed (the
known failures ``rcv``, ``jrnl`` and ``blk``) and left no coverage file. The
figures of the 58 runs that passed are below. No unit test reads
``ppl_top``, so it is missing from these figures.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Folder
     - Lines
     - Branches
     - Exclusions
   * - ``blk``
     - 897 of 911 (98.5%)
     - 293 of 302 (97.0%)
     - none
   * - ``cmd``
     - 334 of 338 (98.8%)
     - 131 of 132 (99.2%)
     - none
   * - ``csr``
     - 297 of 297 (100%)
     - 38 of 38 (100%)
     - none
   * - ``dump``
     - 77 of 77 (100%)
     - 34 of 34 (100%)
     - none
   * - ``fop``
     - 409 of 409 (100%)
     - 142 of 142 (100%)
     - none
   * - ``gc``
     - 567 of 572 (99.1%)
     - 188 of 190 (98.9%)
     - none
   * - ``jrnl``
     - 1,281 of 1,301 (98.5%)
     - 379 of 394 (96.2%)
     - none
   * - ``map``
     - 255 of 255 (100%)
     - 62 of 62 (100%)
     - none
   * - ``nrg``
     - 619 of 624 (99.2%)
     - 168 of 178 (94.4%)
     - none
   * - ``prim``
     - 220 of 249 (88.4%)
     - 74 of 74 (100%)
     - none
   * - ``rcv``
     - 1,309 of 1,444 (90.7%)
     - 413 of 456 (90.6%)
     - none
   * - ``wbuf``
     - 753 of 753 (100%)
     - 289 of 290 (99.7%)
     - none
   * - All
     - 7,018 of 7,230 (97.1%)
     - 2,211 of 2,292 (96.5%)
     - none

The top-level build then finished, and 23 of the 47 top-level tests ran on
both seeds before the run was stopped for time: ``top_anchor_rollover``,
``top_completion_backpressure``, ``top_energy_estimate``,
``top_first_cycle_after_reset``, ``top_full_beat_writes``,
``top_gc_program_fail``, ``top_gc_relocation_race``,
``top_gc_victim_choice``, ``top_gc_victim_uncorrectable``, ``top_log_hold``,
``top_log_reclaim``, ``top_log_rewrite_back_to_back``,
``top_log_rewrite_limit``, ``top_log_rewrite_limit_shutdown``,
``top_power_fail_filter``, ``top_read_uncorrectable``, ``top_registers``,
``top_reset_mid_traffic``, ``top_retirement_before_write_response``,
``top_slot_ownership``, ``top_snapshot_collisions``,
``top_trim_range_dropped_early`` and ``top_writes_from_different_ids``. The
two that failed (seed 2 of both rewrite-limit tests) are known failures. With
their files merged into those of the unit tests and read by the report step
of ``make coverage``, the RTL reaches 7,076 of 7,242 lines (97.7%) and
2,241 of 2,302 branches (97.4%), ``ppl_top`` all 12 of its lines and 10
branches, and 16 of the 40 cover points are hit (1, 3, 4, 9 to 13, 16 to 18,
20, 21 and 35 to 37). No power-cut chain has been run in the coverage build,
and the points of dumps, mounts and power-fail (25 to 31) need them.

Status
------

Every unit has its own test, and every unit runs at the top level, where 68
tests and 41 power-cut chains are listed for ``make test``. CI leaves the
runs of ``dv/top/regression_only`` to ``make regression``. The known failures
list each test or proof that does not pass, with the one failure it is known
for and the reason seen. All 30 mutants have been drawn and run, with the
results given under Mutants. Four of the six proofs pass, and the block
manager's erase safety and the map's entry rule without a bound are
undecided, as given under Formal proofs. Coverage has been measured in part,
and the full steady-state run and ``make powercut`` have been run in part,
as the README's results give.

The dump energy test runs on 8 dies, where production has 64. Its 2,048
slots become 128 SLC stripes, 16 per die instead of two, so phase 2 takes
about eight times as long, and the static power drawn over the dump, which
``COST_FIXED`` must cover, grows with it. The flash times of the testbench
are also far shorter than a real die's, which shrinks the static share
again. The test sets ``COST_FIXED`` to 1 mJ and a capacitor whose
admission ceiling, 10 mJ, is a little above the debt of 2,048 held slots, so
the energy granted at the cut is close to what admission let in.
