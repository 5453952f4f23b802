Pipal-PLP protocol models
=========================

The ordering and replay rules of the map are checked by two Murphi models in
``dv/murphi``, written before the RTL of ``ppl_map``, ``ppl_wbuf`` and
``ppl_jrnl``. The message model follows the units' messages at the level of
whole operations, from a host write to a dump and a second recovery. The
pipeline model follows ``ppl_cmd``'s hazard tracker and ``ppl_map`` cycle by
cycle against a DRAM with latency. Both are explicit-state models checked by
rumur, at the smallest sizes at which requests collide. A message that arrives
in a state that does not expect it fails an assertion in the receiving rule.
The rules that the models had to fix are collected under `Rules for the RTL`_,
and each counterexample below is a directed test.

Message model
-------------

``ppl_messages.m`` holds the map, the write buffer ledger and stream queue,
the superblock table, the flash cells, one host read, one GC relocation, the
log staging page, the log pages by position and the power state. Every
rule is one message or one unit step.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Size in the model
   * - LPAs, buffer slots
     - 2, 2
   * - Superblocks
     - 4, of which one is the dump superblock at any time. A data superblock
       holds one stripe of one unit, the dump superblock two units in SLC mode
   * - Streams
     - One. Host and GC stripes take the same open superblock
   * - Log
     - 7 page positions, one record per page, at most 2 pages programming
   * - Map segments
     - One, covering both LPAs
   * - Stops
     - 2 (a cut with a dump as the first stop only, and resets without a
       dump)
   * - Versions
     - Age 0 (last acknowledged) or 1 (older) for every copy of an LPA

The messages and steps are these:

* Host write, with the slot handed in, the tag installed and the write
  acknowledged in one step. A tagged LPA's new slot inherits the durable old
  value and supersedes the older slot.
* Host read, as a lookup and then either a buffer hit, which pins the slot
  until its completion, or a flash read of the PPA.
* Trim of one LPA, including a tagged one, whose slot is superseded and whose
  durable old value leaves its superblock's count.
* Stripe assembly, which drops a superseded slot at the head of the queue and
  otherwise places the slot at the next unit of the open superblock.
  Program completion and the conditional commit follow.
* GC relocation with its check, program and conditional remap.
* The release gate, which frees a slot with no pin, no queue entry and no
  stripe or commit left.
* Segment snapshot, which writes a tag as its slot's durable old value and
  attaches to the open page.
* Log page programming and completion, the durable page number, the anchor
  move to the newest durable snapshot and the reclaim of the pages before it.
* Valid and pending counts per superblock, the release page (the page that
  holds the record that emptied the superblock), the release and the erase
  after the read drain.
* Power cut and the five dump phases, with or without the summary in the
  commit record's page.
* Reset without a dump, in which each program in flight completes or tears.
* Mount with replay from the anchor, the page search by page number and mount
  number, the valid counts from the summary or from a scan, the erase of empty
  superblocks and the choice of a new dump superblock.

The invariants and assertions check ownership (a free slot is referenced by
nothing, the queue holds exactly the queued slots, a slot in flight has a
durable old value), data (the map holds every LPA's last acknowledged version,
every read returns the version it looked up, and every LPA after a dump and
mount returns its last acknowledged write), order (no commit or remap installs
an older version, the log replays to the durable map, the durable page never
moves back, and after a reset no LPA recovers a version older than its durable
one), counts (valid counts count the durable map, pending counts count the
programs, commits and relocations outstanding) and erase safety (no superblock
is erased while a pending read, the map or the durable checkpoint and log refer
to it). The liveness property requires that from every state the block can
reach a drained state in which every slot is back with the host. Covers
confirm that the model reaches each case below in its fixed form.

What the message model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model was cut down until it finished within the limit. It leaves out the
following:

* Host reads, trims and GC relocations run only before the first stop. After
  a stop the model writes, commits, snapshots and stops again.
* A host read is never in flight together with a GC relocation or a trim.
* The second stop is always a reset without a dump.
* A stop is taken only while the log has at least 2 free pages (3 for a cut)
  beyond the dump's own pages. `Log space`_ explains why.
* Program, erase and log page failures, rewrites, bad dies and the anchor
  mirror pairs are not modeled. The anchor is written at once.
* Block events are not logged. Recovery derives superblock states from the
  valid counts, and the new dump superblock is not logged.
* The summary shares the commit record's page, and there is no periodic
  summary in the checkpoint round.
* The replay window is the whole log, which contains every window the design
  can use.
* The open page is programmed as soon as it holds a record and a position is
  free, which stands for the shortest page timer.
* Energy admission, the hazard tracker and the map pipeline are not modeled.
  Every map operation is atomic here and is checked by the pipeline model.
* Versions are compared as current or older, so two older versions are not
  told apart after a reset.

Map pipeline model
------------------

``ppl_map_pipeline.m`` holds four source heads (host, trim expansion, commit
and GC), the hazard tracker with its entries, one segment lock and one trim
range, the in-flight table with the stages read, evaluate, write and retire,
and a DRAM with an in-order read queue and an in-order write queue on the
map's ID. Each clock retires the oldest operation if it is ready, evaluates
the oldest operation whose read data is back, and issues one head chosen by the
arbiter. Read and write responses arrive at the start of any clock, so the
DRAM latency is any number of cycles.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Size in the model
   * - LPAs
     - 2, in one 32-byte DRAM beat and one segment
   * - Slots, PPAs
     - 2 tags and 2 PPAs
   * - Operations in flight
     - 2, which the hazard rule never exceeds with 2 LPAs
   * - Sources
     - Host (install and trim), trim expansion, commit and GC remap, each with
       one head

A head waits while its LPA is in flight, while the segment is locked, or while
its LPA is in the remaining trim range, unless it is that LPA's own trim
operation. There is no bypass. The checks are that every operation reads the
value of the last older write to its LPA, that a commit or remap that writes
finds its own tag or expected PPA, that DRAM holds the last write of every LPA
with no write outstanding, that a host operation never evaluates ahead of an
older trim of its LPA, that deltas and slot events leave in evaluation order,
that the arbiter issues whenever some head is not held by the rules, and that
a snapshot reads the last writes. The liveness property requires that the
pipeline can always drain.

What the pipeline model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Host lookups, GC checks, dump commits and replay operations. A lookup and a
  GC check read as an install does and write nothing.
* Trims of more than one LPA. The range holds one LPA until its operation
  issues.
* Intake queues deeper than one head, round-robin fairness (the arbiter picks
  any eligible head), and backpressure from the result consumers, which reserve
  room before issue.
* AXI error responses and the slot ledger.
* A commit or remap arrives only while the map holds its tag or expected PPA
  at that moment. Host operations may change the entry before it issues.

Rules for the RTL
-----------------

The models fix the following rules. Rules 1 to 9 come from the message
model and rules 10 to 15 from the pipeline model.

1. A GC relocation is counted in its victim superblock's pending count from
   its GC check until its remap retires, hit or miss. The victim takes its
   release sequence only when that count and its valid count are both zero.
2. A superblock's pending count also counts every GC program placed in it,
   until the remap of that unit retires.
3. The empty test runs when a superblock closes, after every delta that lowers
   its valid count, and when its pending count returns to zero. It takes the
   current sequence as the release sequence only when both counts are zero.
4. Free log space is counted in pages, with one page for every record that a
   dump may still have to write, because a timer can close the open page
   after a single record. The RTL stops that timer instead while intake is
   held for log space, so the records still to come fill their pages and are
   counted at a page's capacity (:doc:`design`, section Log space).
5. WRITE, TRIM and the start of a GC relocation are held while the free log
   pages are fewer than the dump's pages plus two (one for a checkpoint
   snapshot and one that a stop can tear). A snapshot is held while they are
   fewer than the dump's pages plus one. The RTL adds one page to each limit
   for the lag of its free count.
6. ``LOG_RESERVE`` also covers the pages that a stop leaves torn or beyond
   the log end (one per channel in flight), since they stay until a later
   checkpoint moves the replay start past them. A stop must leave room for
   the next mount's first checkpoint.
7. Dump phase 2 finds every live slot in its queue. A map entry that holds the
   tag of a slot still programming or committing at that point is an error,
   because phase 1 finishes every program and its commit first.
8. The commit record is written only after every staged record is durable.
9. After a mount the log ends at or after the last page that was durable
   before the stop, and no LPA recovers a version older than its durable one.
10. The trim range keeps an LPA until that LPA's trim operation has entered the
    hazard tracker. Dropping it when the operation is generated lets a later
    host write overtake the trim.
11. Every map read and write uses the map's single AXI ID, so write responses,
    retirements, deltas and slot events follow issue order.
12. An entry write carries the 4-byte strobe of that entry only.
13. An operation retires only after its write response. A snapshot reads its
    segment only after every operation on it has retired.
14. The arbiter looks only at the head of each source and skips a head that
    must wait. Order within a source is kept.
15. Deltas and slot events leave at retirement.

The models also confirm the rules of :doc:`design` for the conditional commit
and remap, the release gate, the superseding of slots, the durable old value
of a tag, the read drain before an erase, the valid counts taken from a
summary only when its commit page ends the recovered log, and the page search
by mount number.

Counterexamples
---------------

Each sequence below follows the model's trace, with the model's names replaced
by those a test would use. A and B are data superblocks, D the dump superblock, and S0 and
S1 the two slots.

Relocation of a reused PPA
~~~~~~~~~~~~~~~~~~~~~~~~~~

Found with the GC and release rules of :doc:`design` (sections GC and Block
manager). Rule 1 removes it.

1. WRITE L1 into S1. The stripe goes to A.0, the program completes and the
   commit maps L1 to A.0.
2. GC relocation of A.0 into B starts. Its check finds A.0.
3. The GC program into B completes, and the remap waits in the GC queue.
4. TRIM L1. L1 becomes unmapped and A's valid count falls to zero. A is
   closed with nothing programming into it, so it takes its release sequence.
5. The trim's log page becomes durable. A is freed and erased.
6. WRITE L1 into S1. Its stripe opens A at A.0, the program completes and the
   commit maps L1 to A.0.
7. The remap of L1 from A.0 to B.0 finds A.0 and applies. L1 now reads the
   data it held before the trim.

``top_relocation_reused_ppa`` drives this sequence through the ports. The GC
program that relocates units of A to the last die is held there, on a die that
is bad in every log superblock so that the log keeps going. Trims then empty
A and other trims move the durable sequence on. A must neither return to the
free pool nor be erased while the program is held, and must be freed after
it.

Summary of an earlier dump after a reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Found with counts taken whenever the newest commit record names a summary of
its own dump. The rule of :doc:`design` (section Recovery, step 5) removes it.

1. WRITE L1 into S1, then a power cut. The dump programs S1 to D.0 and commits
   L1 to D.0, flushes that delta, and writes the summary (D 1, all others 0)
   with the commit record.
2. Mount. The commit page ends the log, so the counts come from the summary.
   A free superblock becomes the new dump superblock.
3. WRITE L0 into S0. The stripe goes to A.0, the commit maps L0 to A.0 and its
   delta page becomes durable.
4. Reset without a dump.
5. Mount. The commit record is still the newest and names its own summary, so
   A's count is taken as zero and A is erased while L0 maps to A.0.

``top_summary_earlier_dump_reset`` drives this sequence in one simulation,
with ``CTRL.SHUTDOWN`` in place of the cut. The first mount must take its
counts from the summary and the second from the scan, and the summary page
that each mount writes must show every superblock that holds mapped units as
open, closed or reserved.

Last stripe of an empty superblock
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Found with the empty test applied at close regardless of programs
outstanding. The pending count of :doc:`design` (section Block manager),
tested as rule 3 states, removes it.

1. WRITE L1 into S1, then WRITE L1 into S0, which supersedes S1.
2. The stripe assembler drops S1 and places S0 as the last stripe of A, which
   closes with a valid count of zero.
3. A takes its release sequence at close, the durable sequence has already
   passed it, and A is freed and erased.
4. S0's program completes for a superblock that is free, and the next stripe
   may be placed on the same page.

``top_last_stripe_empty_superblock`` rewrites every earlier unit of A on
another stream, then holds A's last stripe on the last die in the same way as
``top_relocation_reused_ppa``, with the same checks.

Discarded page replayed by a later mount
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Found with a page search by page number alone. The mount number rule of
:doc:`design` (section Recovery, step 3) removes it.

1. Two snapshot pages, pages 1 and 2, are programming. A reset tears page 1,
   and page 2 completes. Its snapshot holds L1 unmapped.
2. Mount 1. Replay ends at page 0, and page 2 of mount 0 stays beyond the log
   end.
3. WRITE L1 into S1. The commit maps L1 to A.0, and its delta becomes page 1
   of mount 1, which becomes durable.
4. Reset without a dump.
5. Mount 2. Page 1 is that of mount 1, and page 2 of mount 0 follows it, so L1
   becomes unmapped again, older than its durable version at A.0. With mount
   numbers, page 2 is rejected because its mount number is below that of
   page 1.

``top_discarded_page_later_mount`` holds a log page so that a reset tears it
while later pages complete, then mounts, makes writes durable, resets again
and mounts. The design's mount writes several pages of its own, so the
discarded pages keep numbers that the new log also uses, and the test checks
that the map after the second mount equals the testbench's replay, which
takes the page of the higher mount number, and that every LPA reads what it
read before the reset. A discarded page numbered past the new log end, as in
the sequence above, did not arise in its runs. ``top_discarded_pages_remount``
aims at it. It lets the writer number as many pages past the held one as it
may, resets, and checks after the first mount that a discarded page carries
the number right after the new log end. A second reset then follows with the
log quiet, and the testbench's replay must reject that page by its mount
number, as the design's must. The case does not arise in its runs either. A
held page leaves at most three later pages, because the next position on its
channel waits behind it, while the mount writes seven pages, six of them with
a single block-event record.

Log space
~~~~~~~~~

Three deadlocks showed how much of the log a stop and a checkpoint need. In
each one no page was left for the snapshot that would move the replay start,
so no further page could be written.

* GC relocations not held at the log reserve (rule 5). Relocations between two
  superblocks add a remap record each until the free pages reach the dump's
  need, and the next remap and every snapshot then wait for good.
* Records counted by full pages (rule 4). After a cut and a mount, two writes
  are admitted on the assumption that their commits share a page. Each commit
  record is closed into a page of its own, and the last free page goes to the
  dump's commit record.
* Stops with no room left (rule 6). WRITE L1, a snapshot and TRIM L1 put two
  pages in flight, and a reset tears the first and completes the second. After
  the mount, two snapshots are programming when a second reset tears the first
  again. The torn pages and the pages after them fill the log before any
  snapshot becomes durable.

``top_log_space_gc_relocations`` drives the first case: a GC pass relocates
with a snapshot every four records and ``LOG_RESERVE`` at 180 of the 256 log
pages of the test configuration. The hold must come, the log must never fill,
and the hold and the GC pass must both end. ``top_log_space_stops`` drives
the third case for four stops, each a reset that tears a held log page
shortly after the mount before it, with ``LOG_RESERVE`` set 25 pages below
the free pages after format. Each stop takes about ten log pages, so from the
second stop on a mount finds the log at its reserve. Every mount must set
``MOUNTED`` with ``LOG_FREE`` above the reserve and ``HOLD_LOG`` clear, at
least one must have written a new anchor before ``MOUNTED``, each mount is
checked against the testbench's replay once the log is quiet, and traffic is
taken after the last. The case of records counted by full pages needs a log filled by pages of
single records, which the design's page packing does not reach in a test of
CI length, and is not written yet.

Pipeline counterexamples
~~~~~~~~~~~~~~~~~~~~~~~~

These sequences break rules 10 to 13 and are the directed tests for them.

* Trim range dropped early (rule 10). TRIM L1 is taken and the trim
  expansion holds its operation for L1. WRITE L1 issues first and reads the
  old entry, and the trim then unmaps the new tag.
* Writes from different IDs (rule 11). INSTALL L1 issues and reads, INSTALL L0
  issues and reads, and L0's write response returns before L1's. L0's slot
  event leaves before L1's.
* Full-beat writes (rule 12). INSTALL L1 and INSTALL L0 both read the beat.
  L1's write lands, then L0's write rewrites the whole beat with L1's old
  entry, and L1's tag is lost.
* Retirement before the write response (rule 13). INSTALL L1 retires at
  evaluate, and a snapshot locks and reads the segment before the write lands.

Each sequence is driven through the ports by a top-level test of the same
name: ``top_trim_range_dropped_early``, ``top_writes_from_different_ids``,
``top_full_beat_writes`` and ``top_retirement_before_write_response``. While
mounted, every map write they see must carry the map's AXI ID and a single
entry's strobe. The content of every LPA is checked by the reference model,
and the testbench's replay of the log must equal the map at the end.

Checks of the models
--------------------

Each important rule was broken once in a copy of a model, and the model caught
every fault.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Fault
     - Check that failed
   * - Commit without the tag check
     - The map holds every LPA's last acknowledged version
   * - Remap without the PPA check
     - Valid count underflow
   * - Release gate ignoring pins
     - Slot released while referenced
   * - Superseded slot released at once
     - A released slot is referenced by nothing
   * - Erase without the read drain
     - Flash read returns other data
   * - Release before the durable sequence
     - Erase of a superblock that durable state refers to
   * - Snapshot that drops a tag
     - The log replays to the durable map
   * - Rewrite without inheriting the durable old value
     - The log replays to the durable map
   * - Trim of a tagged LPA keeping the old count
     - Valid counts count the durable map
   * - Dump phase 2 before phase 1 ends
     - Live slot in an unexpected state
   * - Commit record before the flush
     - Recovered LPA lost its last acknowledged write
   * - Relocation not counted on its victim
     - Remap installs a stale version
   * - Counts from the summary of the newest commit record
     - Erase of a superblock that durable state refers to
   * - Empty test at close with programs outstanding
     - Program completion for a superblock that is released or free
   * - Page search without mount numbers
     - Recovered LPA older than its durable version
   * - Log space faults of rules 4, 5 and 6
     - Deadlock
   * - Trim range dropped early
     - Host operation overtook an older trim
   * - Writes from different IDs
     - Delta out of pipeline order
   * - Full-beat writes
     - DRAM holds the last write to every LPA with no write outstanding
   * - Retirement before the write response
     - Snapshot read a value other than the last write
   * - No LPA hazard check
     - Operation read a value other than the last write to its LPA
   * - Commit or remap without its check (pipeline)
     - Commit (or remap) overwrote newer data
   * - Arbiter that stalls every source behind a blocked head
     - A blocked head of one source held back another source
   * - Snapshot that does not wait for operations in flight
     - Snapshot read a value other than the last write

Results
-------

``make model`` runs both models, each with a limit of 300 seconds. The
figures below are from one run on 8 cores with a load average of about 3.
Under a load average of about 40 from other jobs, the message model took
106 seconds.

.. list-table::
   :header-rows: 1
   :widths: 30 20 22 14 14

   * - Model
     - States
     - Rules fired
     - Time (s)
     - Result
   * - ``ppl_messages``
     - 1,303,481
     - 2,640,035
     - 50
     - No error
   * - ``ppl_map_pipeline``
     - 1,019,668
     - 4,296,473
     - 67
     - No error

Most of the pipeline model's time goes to the liveness proof, after 5 seconds
of search. With ``MAX_STOPS`` set to 0, the message model also shows that
every state drains without a stop (213,020 states).
