Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and who worked concrete cases through it: operations meeting on the same
state, full queues, errors and resets in mid-operation, and the budgets. Each
row gives the failing case, its severity, the fix now in the design, and the
test that covers it. Rows 15 to 20 come from a second reading of the fixed
plan. Rows 21 to 26 come from a review of the log-space rule after a
top-level run showed that a replay start moved only at the end of a
checkpoint round needs a reserve of a whole round, which production cannot
hold. Rows 27 to 35 come from a review of the bounded write-back of a map
entry after a DRAM write error and of the snapshot stop that goes with it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 9 33 20

   * - No.
     - Case
     - Severity
     - Fix
     - Covered by
   * - 1
     - After a full 8 MiB admission the debt equals the estimate. GC
       programs, erases and stripes issued as TLC programs then reach the
       sequencers unchecked, the debt climbs toward twice the estimate, and
       a cut runs out of energy before the commit record
     - critical
     - Every step that raises the debt (host write, trim chunk, host read, GC
       read, GC program, erase) passes one admission check and adds its cost
       in the grant cycle. Steps that lower or keep the debt never wait.
       Erases need an extra margin, so they are held first
     - ``nrg`` (every grant against a reference, debt within the ceiling
       after each grant). ``top_powercut`` (every cut with GC active on a
       capacitor of 10 to 40 uF, the dump must end before the capacitor
       model reaches Vmin). ``top_admission_saturate_gc`` (debt sampled
       against the ceiling and against the operations in flight on the flash
       streams under saturating writes, reads and GC, and an estimate below
       the debt holding every step that raises it). ``top_dump_energy_8mib``
       (energy of the dump after a cut at full admission)
   * - 2
     - A first cut writes a summary and a commit record. A superblock free in
       that summary fills, and a second cut skips its summary. Recovery takes
       the old counts, sees the superblock empty and erases live data
     - critical
     - The commit record states whether its own dump wrote a summary. Counts
       come from a summary only when the newest commit record names one of
       the same dump, tightened further by row 15. Otherwise the map is
       scanned
     - ``rcv_mount`` (summary skipped, commit record not last, commit
       naming another mount's summary), ``top_two_cuts_summary_skipped``
       (the second cut's capacitor too low for the summary, then a mount
       that scans)
   * - 3
     - At full admission the test load brings the estimate close to the
       debt, the health test aborts every time, and the capacitance is never
       measured again as the capacitor ages
     - major
     - The test first lowers the admission ceiling to the energy at its lower
       threshold less a margin and waits for the debt to fall below it
     - ``nrg`` (health test under saturating write load).
       ``top_health_test_aged`` (a test started under saturating writes at
       each of five capacitances from 20% to 100% of nominal)
   * - 4
     - Two log page programs fail in a row. The rewritten page lands two
       positions later, recovery looks only one position ahead, ends the log
       early and drops durable records
     - critical
     - Rewrites are limited to the rewrite limit. Recovery takes the next
       page number from a window of channels × (limit + 2) positions on
       either side of the page accepted last
     - ``jrnl`` (writer side), ``rcv_mount`` (rewritten pages found
       within the window, back to back and at the rewrite limit),
       ``top_log_rewrite_back_to_back`` (pages at the limit found by the
       testbench's replay), ``top_log_rewrite_limit`` (one failure more is
       fatal, then a mount), ``top_log_rewrite_window`` (rewrites at the
       limit, then a cut and a mount)
   * - 5
     - One anchor block is bad. The other fills and has to be erased, which
       destroys the only valid anchor, and a cut during that erase leaves
       none
     - critical
     - Anchors go to mirror pairs of dies in superblock 0. The next good pair
       is used when one fills, a block holding the newest durable anchor is
       never erased, and a bad die is replaced by the next good one
     - ``jrnl`` (rollover with a factory-bad die in superblock 0),
       ``top_anchor_rollover`` (the same at the top, every erase of an
       anchor or log block checked against the anchors in flash),
       ``top_anchor_rollover_cut`` (a cut as a die starts to erase an
       anchor block for reuse, then a mount)
   * - 6
     - A freed superblock is reopened while its erase is still queued. Host
       programs rank above erases, so the program runs first and the erase
       then wipes committed data. A reclaimed log superblock has the same
       fault
     - critical
     - A superblock opens only after its erase has succeeded on every good
       die. An erase and every other operation on the same (die, block) keep
       their queue order
     - ``top_freed_superblock_reuse``, ``fop``, ``blk``
   * - 7
     - A read hits slot 7 and its completion is held by backpressure. A
       rewrite supersedes slot 7, which is released at once and reused by the
       NVMe layer, so the read returns other data. The stale queue entry also
       programs the slot twice
     - critical
     - Slots leave through one release gate that needs zero pins and no
       queue, stripe or commit referring to the slot. The stripe assembler
       drops superseded slots when it pops them
     - ``top_read_hit_backpressure``, ``wbuf``
   * - 8
     - Every unit of a superblock is trimmed before it closes. It reaches
       zero while open, records no release sequence and never frees, and GC
       keeps choosing it with nothing to move
     - major
     - A superblock that is empty when it closes records the current
       sequence as its release sequence. GC never chooses a victim with no
       valid units
     - ``top_trim_open_superblock``, ``blk``
   * - 9
     - A trim of 16 M LPAs needs more log pages than any estimate admits, so
       it is never granted and in-order intake hangs
     - major
     - Trims expand in the background in chunks of at most one log page of
       records, each admitted on its own. The remaining range is a range
       entry, so commands outside it go ahead
     - ``top_trim_long``
   * - 10
     - A derate factor on the estimate breaks the 0.25% bound. If the granted
       energy is taken as the debt and costs are accurate, a dump uses about
       98% of it against a limit of 85%
     - major
     - No derate. Costs are upper bounds, admission keeps the debt within the
       estimate times a headroom fraction, and the granted energy is the
       estimate at the cut
     - ``nrg``, ``top_energy_estimate``, ``top_dump_energy_8mib``
   * - 11
     - Replay reads every page twice from DRAM, once for its CRC and once to
       apply it, which limits pages with a segment to about 0.4996 deltas
       per cycle
     - major
     - Each page is read once into the staging SRAM while its CRC is checked
       and applied from there, with at least eight page reads in flight.
       The SRAM's two banks form one ring, so later pages are checked while
       a page is applied. Replay writes free their hazard entries at issue
     - ``rcv_mount`` (replay rate with a segment in every page, 0.96
       deltas per cycle). ``top_replay_rate_segments`` (the same at the
       top level, ``make replay_rate``)
   * - 12
     - With one log page programmed at a time behind busy dies, the log
       drains fewer records than steady GC produces, staging backs up and
       intake stalls
     - major
     - One log page per channel is in flight on different dies, every die
       keeps a sequencer place for log and dump pages, and the durable
       sequence advances over the longest completed run
     - ``top_steady_state_op7``, ``top_steady_state_mid`` and the two short
       runs (``HOLD_LOG`` sampled every 100 cycles, log records per cycle
       reported). Intake held by full staging without ``HOLD_LOG`` cannot be
       told apart at the ports from other intake holds
   * - 13
     - A DRAM read error on a commit makes it compare against garbage,
       retire and release its slot. The tag stays in the map, a later dump
       skips the slot and the write reverts
     - major
     - A DRAM error is fatal. The operation that saw it neither commits nor
       releases its slot, and the dump after the shutdown writes every slot
       not yet durable
     - ``top_dram_error`` (fatal state and completions),
       ``top_dram_error_shutdown`` (the shutdown's dump and the readback
       after the next mount)
   * - 14
     - A reset in mid-traffic without a dump loses writes that were
       acknowledged but not yet durable
     - major
     - None in hardware, because a block held in reset cannot run a dump.
       Firmware must request a shutdown before a planned reset, and the next
       mount recovers the last durable state
     - ``top_reset_mid_traffic`` (reset, then a new format)
   * - 15
     - A shutdown writes a summary and a commit record, the next mount takes
       its counts, and traffic follows. A reset without a dump then leaves
       that commit record as the newest, and the next mount imports its stale
       valid counts
     - critical
     - Summary counts are used only when the commit page is the last page of
       the recovered log and its summary was applied in the same recovery
       with the same mount number. Otherwise the map is scanned
     - ``rcv_mount`` (counts from a summary only when its commit record
       is the last page), ``top_summary_earlier_dump_reset`` (shutdown,
       mount, durable writes, reset without a dump and mount in one
       simulation), ``top_powercut`` (shutdown, mount with the counts
       from the summary, and after a cut the counts as the last page
       decides), ``top_remount_unclean_reset`` (the same across a power-cut
       chain, with the traffic made durable and read back before the
       reset)
   * - 16
     - Issuing a buffered stripe as a TLC program raised the debt and needed
       admission, so with the debt at the ceiling, or during a health test,
       the buffer could never drain
     - major
     - A write is charged its share of the dearer of an SLC and a TLC stripe
       program, rounded up to whole stripes per stream. Issuing a stripe then
       never raises the debt and never waits
     - ``nrg`` (write charge and stripe events against the debt formula)
   * - 17
     - A long trim is expanding at a cut. Its range entry holds the dump's
       commits for LPAs inside it, so the dump cannot finish
     - critical
     - The trim finishes its admitted chunk, drops the rest of the range and
       completes with ``ST_POWER_FAIL``
     - ``map`` (a trim stopped at a dump after its admitted chunk),
       ``top_trim_long_power_fail`` (cut during the expansion, with buffered
       writes at the far end of the range)
   * - 18
     - A closed superblock whose valid count reads zero is released and
       erased while its last stripes are still to commit, and the commits
       then point into an erased block
     - critical
     - Each superblock counts its outstanding programs and commits. The
       empty test and the release sequence are taken only when that count is
       zero
     - ``blk`` (last stripes pending when the count reaches zero),
       ``top_last_stripe_empty_superblock`` (the last stripe held at the
       top), ``top_close_pending_commit`` (the same, then a cut and a
       mount)
   * - 19
     - One partial stripe sits idle. Its slots hold tags for LPAs of the GC
       victim, whose valid count cannot reach zero, so GC reclaims nothing
       and writes hang at the host reserve
     - major
     - An idle timeout pads partial stripes. GC also pads and issues the
       partial stripes holding its victim's remaining slots and excludes that
       victim until their commits have retired
     - ``wbuf`` (idle padding), ``gc`` (flush and exclusion of a victim
       held by tags), ``top_idle_partial_stripe_gc`` (idle timeout off and
       on)
   * - 20
     - A recovery discards log pages after a torn page, and the pages written after
       that mount reuse their page numbers. The next recovery finds the discarded pages
       in its window and replays them
     - critical
     - Every page trailer carries the mount number, which rises at every
       mount. The page with the highest mount number wins, and a page whose
       mount number is below its predecessor's is rejected
     - ``rcv_mount`` (stale pages of an earlier mount rejected),
       ``top_discarded_page_later_mount`` (a page torn by a reset, then two
       mounts), ``top_discarded_pages_remount`` (a discarded page numbered
       past the new log end, which its runs do not reach, see the known
       failures)
   * - 21
     - A cut is taken while intake is held at the log reserve. The mount
       finds about 7 free pages with the replay start unmoved, cannot
       complete a checkpoint round and never sets ``MOUNTED``. In production
       no reserve setting can hold a round
     - critical
     - The replay start follows the snapshots, not the end of a round. The
       reserve holds one log superblock of snapshot pages and ``k`` stops,
       and snapshots run back to back at the reserve, before ``MOUNTED`` too
     - ``top_log_space_single_records`` (cut in the second hold at the
       reserve), ``top_log_space_stop_run`` (a cut in the hold, 7 stops
       before ``MOUNTED`` at each mount step in turn and 2 after it with no
       command between, then full readback; 30 and 30 in ``make
       log_space_long``), ``top_log_space_anchor_cut`` (a cut during an
       anchor program and one during the erase of a log superblock),
       ``top_log_space_window`` (window and free pages with a snapshot in
       every page)
   * - 22
     - The host trims the whole drive. The next snapshot's segment lies in
       the trim's remaining range and waits for the range entry, so the start
       stops moving while chunk records fill the log, and intake is held for
       good
     - critical
     - A snapshot waits only for its segment's operations already issued.
       Chunks not yet issued wait for the segment lock and are numbered after
       the snapshot
     - ``map`` (a lock on a segment in the remaining range of an expanding
       trim is granted), ``top_log_space_trim_span`` (a trim of every LPA
       sent a few pages above the reserve must complete, with snapshots
       during it, and a cut inside a second one)
   * - 23
     - A segment's new snapshot sits in a page stuck behind a slow program or
       torn by a cut, but the start has moved past its old snapshot and the
       anchor is durable. Recovery starts past the old snapshot and the
       segment's LPAs read unmapped
     - critical
     - A snapshot moves the start only once the durable page number reaches
       its page
     - ``jrnl`` (every anchor's start is a durable page no later than the
       latest durable snapshot of any segment and the newest durable
       summary, under slow and failing programs and resets),
       ``top_log_space_snapshot_in_flight`` (a snapshot page held at its
       channel while later pages complete, the flash replayed from the
       newest anchor before the cut), the ``log_pages`` mount cuts of
       ``top_log_space_stop_run`` and ``top_log_space_snapshot_stops``
       (snapshot pages torn by a cut before ``MOUNTED``),
       ``top_log_space_rewrite_behind_start`` (a snapshot page rewritten in
       the next log superblock behind a later page, and every anchor's start
       at or before each page numbered from it)
   * - 24
     - In the first round after format, cuts and part-full pages bring the
       log to the reserve while many segments have no snapshot. The start
       cannot leave the format point until the round ends, and the reserve
       cannot hold the rest of the round
     - major
     - While some segment has no snapshot, intake is held at the reserve
       plus one page for every segment without one
     - ``top_log_space_first_round`` (the hold must come at that level,
       then cuts in the hold and in the next mount's snapshots)
   * - 25
     - Free pages are at the reserve and a cut follows. The mount takes part
       of the snapshots that free the oldest log superblock, and a second cut
       follows. The next mount lacks the pages for the rest. Log page
       failures and a die going bad in the log take positions the same way
     - critical
     - The reserve is sized for one log superblock of snapshots plus ``k``
       stops, the rewrite limit and the positions a bad die takes, and the
       specification states ``k``
     - ``top_log_space_snapshot_stops`` (k stops in a row during the
       mount's snapshots, one with a failed log page and one with a die
       failing the erase of a log superblock),
       ``top_log_space_stop_after_failed_snapshot`` (a snapshot failing in
       the hold, its rewrite torn by a reset),
       ``top_log_space_two_resets_after_bad_die`` (a page failing in the
       hold, then two resets that tear the pages in flight, the second in
       the mount), ``top_log_space_held_page_channel_order`` (at most one
       position per channel skipped after a reset)
   * - 26
     - A round's summary is the last page of a log superblock. Once its last
       segment is snapshotted again the superblock leaves the window, and a
       cut before the next summary is durable leaves no summary in the
       window, so modes and erase counts are lost
     - critical
     - The replay start is the older of the oldest latest durable snapshot
       and the newest durable summary
     - ``jrnl`` (the anchor check of row 23), ``top_log_space_summary_edge``
       (a summary in the last row of a log superblock, the next summary held
       at its channel while the round after it completes, the durable log
       checked, then a cut)
   * - 27
     - A DRAM word that holds a map entry becomes uncorrectable. A READ of an
       LPA in that beat looks it up while the snapshot of the segment waits
       for the lock behind it. The lookup's read is answered SLVERR and the
       block becomes fatal, but nothing is written back, so a stop keyed to
       refused write-backs never comes. The snapshot then reads the beat,
       its own DRAM error stops the log, and the shutdown dump ends in its
       first cycle with every acknowledged slot not yet durable lost
     - critical
     - Snapshots stop at the first fatal error, whatever its cause. A
       snapshot waiting for its lock hands the lock back without reading,
       and its page is written without a segment. After a fatal error no
       host record reaches the log, so the log needs no further snapshot
     - ``top_map_error_read_refused``, ``jrnl`` (a stop while a snapshot
       waits for its lock)
   * - 28
     - The stop and the grant of the failed operation's segment lock have no
       stated order, so a stop that arrives a cycle after the grant lets the
       snapshot read an entry whose value is unknown
     - minor
     - The failed operation holds its hazard entry until it retires, which
       is after the map's fatal flag is set, and the log writer registers
       the stop one cycle after ``fatal`` and acts on the second cycle of a
       grant. An assertion in ``ppl_top`` checks that a lock granted while
       the block is fatal sees no snapshot read
     - The assertion in every top-level test, ``top_map_error_refused_written``
       (a snapshot of the segment due while the install's write-backs are
       refused, and no read of it after the error)
   * - 29
     - DRAM takes an install's write of tag 6 over tag 5 and answers SLVERR,
       then refuses all 4 write-backs without taking them. Slot 5 is still
       acknowledged and live. The dump commit of slot 5 finds tag 6, commits
       nothing and releases the slot, the dump ends normally, and the LPA
       returns older content after the mount. A commit or a trim in the same
       position leaves a PPA or unmapped and does the same
     - critical
     - A dump commit is decided by the ledger's record of the slot. It
       commits the slot and logs its delta unless a later write or trim has
       superseded the slot, whatever the entry holds, because the map is
       discarded after the dump
     - ``top_map_error_refused_acked_written`` (DRAM takes the failed
       install's write and refuses the rest, every LPA read back after the
       mount), ``make test T=map``, ``make test T=wbuf``
   * - 30
     - DRAM refuses every read or write of one map beat, and an acknowledged
       slot's LPA lies in it. The dump commit of that slot meets the error,
       which is the dump's second, so the dump ends in phase 7 and every
       acknowledged slot not yet programmed to the dump superblock is lost
     - critical
     - As row 29, a dump commit keeps its outcome whatever DRAM answers to
       its map read and write, and needs no write-back. The map leaves the
       errors of dump commits out of those it reports to the dump, so they
       never end it
     - ``top_map_error_refused_acked`` (every write of the beat refused,
       commit page and every LPA read back after the mount),
       ``make test T=map``
   * - 31
     - A power-fail starts a dump with the block healthy, and the map write
       of a phase 1 commit is answered SLVERR. If that ended the dump, the
       cycles around the cut would decide whether the buffer survives
     - none
     - No fault. The first DRAM error that a dump meets leaves it running,
       and only a second ends it. The interface document now says so for
       every dump, not only for a shutdown after a fatal error
     - ``dump`` (dump failure only at an error with an earlier error seen)
   * - 32
     - After a fatal error every commit is dropped, and each slot leaves the
       buffered count when its stripe closes, and its program cost when the
       program's status returns, while the slot stays live for the dump. GC
       reads and erases are still admitted against the lowered debt, and a
       cut long after the error must program up to 128 SLC stripes that the
       debt no longer reserves
     - major
     - None in this version. The README lists it beside the known issue of
       dropped installs, which leave the debt too high
     - None
   * - 33
     - Phase 1 of a dump waits for every map operation in flight, and each
       whose own write was refused adds up to 4 write-back round trips, one
       write-back at a time, so up to 256 round trips in production. The
       fixed cost of the longest dump does not say it covers them
     - minor
     - The design document, section Dump, states the bound. Whether
       ``COST_FIXED`` covers it is left to the firmware that programs it,
       and the README lists the gap
     - None
   * - 34
     - DRAM refuses every write of one map beat for good. After a dump that
       recorded a delta of an LPA in that beat, every mount writes that
       entry in replay, meets the error and fails, so the durable data can
       never be reached while the map stays at that address
     - major
     - None in the block. Firmware can move ``MAP_BASE``, which is writable
       while unmounted, away from the failing row. The README lists it
     - None

   * - 35
     - A TRIM whose chunk meets a DRAM error ends with ``ST_FATAL``. The
       documents state neither what becomes of the rest of its range (a READ
       inside it could wait at the head of intake until a dump) nor which of
       its LPAs end up unmapped
     - minor
     - None in this version. The README lists it
     - None
