Pipal-PLP protocol models
=========================

The ordering and replay rules of the map and the log are checked by three
Murphi models in ``dv/murphi``. The message model follows the units' messages
at the level of whole operations, from a host write to a dump and a second
recovery. The log space model follows the metadata log page by page over its
log superblocks, with the replay start, the anchors, the erases, the log
reserve and every kind of stop. The pipeline model follows ``ppl_cmd``'s
hazard tracker and ``ppl_map`` cycle by cycle against a DRAM with latency. All
three are explicit-state models checked by rumur, at the smallest sizes at
which requests collide. A message that arrives in a state that does not
expect it fails an assertion in the receiving rule. The rules that the models
had to fix are collected under `Rules for the RTL`_, and each counterexample
below is a directed test.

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
     - 10 page positions, one record per page, at most 2 pages programming
       and at most 2 pages numbered beyond the durable page
   * - Map segments
     - One, covering both LPAs
   * - Stops
     - 2 (a cut with a dump as the first stop only, and resets without a
       dump, also before ``MOUNTED``)
   * - ``LOG_RESERVE``
     - 5 pages beyond the dump's own pages: the snapshot page that moves the
       replay start and 2 positions for each stop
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
  The mount moves the anchor in the same way from the headers it replays.
* The intake hold at ``LOG_RESERVE``, snapshots at any rate down to the
  dump's own pages, and a mount at the reserve that takes snapshots before
  it sets ``MOUNTED``.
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
* Program, erase and log page failures, rewrites, bad dies and the anchor
  mirror pairs are not modeled. The anchor is written at once.
* Block events are not logged. Recovery derives superblock states from the
  valid counts, and the new dump superblock is not logged.
* The summary shares the commit record's page. The one segment's snapshot
  page stands for a whole round with its summary, so the replay start is the
  newest durable snapshot and each log superblock is one page. The log space
  model checks the rule with several segments and real log superblocks.
* Replay searches the whole log for the next page number, which contains
  every window the design can use.
* The open page is programmed as soon as it holds a record and a position is
  free, which stands for the shortest page timer.
* Energy admission, the hazard tracker and the map pipeline are not modeled.
  Every map operation is atomic here and is checked by the pipeline model.
* Versions are compared as current or older, so two older versions are not
  told apart after a reset.

Log space model
---------------

``ppl_log_space.m`` holds the log positions of every log superblock, each
with its page state, page number, mount number and kind (records, snapshot of
a segment, summary, dump commit or mount events), the bad dies of each log
superblock, the writer with its checkpoint order and replay start, the durable
anchor, and the mount. Data is left to the message model. A page of records
stands for any records, and the checks look at which pages a mount replays.
The anchor's log superblock is always numbered 0 and its start page is page
0, so positions and page numbers stay bounded while the log wraps.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Size in the model
   * - Segments
     - 2, snapshotted round robin, each round led by a summary page
   * - Log
     - 13 log superblocks of 2 positions (one page on each of 2 dies), so 26
       positions. This is one round at the slowest rate, one log superblock
       and ``LOG_RESERVE``, rounded up to whole log superblocks
   * - Channels
     - 2, one page in flight on each die. The writer waits at a position
       whose die still programs a page
   * - Snapshot rate
     - At most one page of records between two checkpoint pages, so a round
       at the slowest rate is 6 pages
   * - Stops
     - ``k`` = 2, each a cut with a dump or a stop without one (a reset, or
       a cut before ``MOUNTED``). The first comes while intake is held, the
       second in any state in which the block runs
   * - Failures
     - 1 failed log page before the first stop, which also marks its die bad
       in that log superblock. The rewrite limit is 1
   * - ``LOG_RESERVE``
     - 18 pages, counted as :doc:`design` (section Log space) counts it: the
       snapshot pages and summary that free the oldest log superblock,
       ``min(P, S) + 1`` (3), the lowest free count at which a snapshot
       still starts (5, with no page of lag because the model counts free
       pages exactly), ``k`` stops of 4 pages (the dump's commit page, one
       position per channel and the mount's page), the rewrite limit (1)
       and one die's positions in a log superblock (1)
   * - Snapshot hold
     - 4 pages: the dump's page, the mount's page, the rewrite limit and one
       die's positions
   * - Mount lookahead
     - 7 good positions past the last page read, which is ``k`` plus the
       rewrite limit, times the channels, plus one

The rule is modelled as follows:

* The durable page number is the end of the longest run of consecutive page
  numbers whose programs have succeeded. A snapshot or summary counts only
  once the durable page number has reached its page.
* The replay start is the older of the oldest latest durable snapshot of all
  segments and the newest durable summary. A segment with no snapshot since
  format counts from the format point, page 0, which holds the format's
  summary.
* The window begins at the lowest position that holds a page numbered at or
  after the start. A new anchor is written as soon as that position leaves the
  anchor's log superblock, and a log superblock behind the anchor is erased
  only after the anchor is durable. An anchor that a stop loses is the same as
  one not yet written, so the model writes an anchor in one step and erases
  the log superblocks behind it in the same step. A stop between the anchor
  and the erase leaves the same free pages as a stop just before the anchor,
  whose mount writes the anchor again.
* Free pages are the good positions from the write position up to the first
  log superblock not yet erased. A page of records (WRITE or TRIM) waits while
  the free pages are at or below ``LOG_RESERVE``, plus one page for every
  segment without a snapshot in the first round after format. While intake
  is held, checkpoint pages are written back to back in round robin order
  down to the snapshot hold.
* A cut runs the dump. The pages in flight complete, a failed page is
  rewritten, and the commit page goes last, all durable before power goes.
  A stop without a dump completes or tears each page in flight.
* A mount replays from the durable anchor. It takes the next page number from
  the positions read so far and the lookahead, prefers the page of the higher
  mount number and ends the log at a page of an older mount. The writer's
  tracker is fed from the replayed headers, the round robin goes on after the
  last replayed checkpoint page, and the writer goes on after every page in
  the log. The mount writes its page of block events and waits until it is
  durable, takes checkpoint pages back to back while the free pages are at the
  reserve, and then sets ``MOUNTED``.

The checks run in every state in which the block is powered. A mount from the
durable anchor must find the start page, a summary, a snapshot of every
segment unless the anchor is the format's, and every durable page. The start
that this mount finds from the headers must equal the writer's start. The
writer's start must never pass a latest durable snapshot or the newest durable
summary. The durable checkpoint and record pages from the start on must never
exceed one round (6 pages) plus one log superblock (2). An erase asserts that
no page of that replay lies in its log superblock. Every mount asserts the
same as it replays, and also that its log ends at or after the durable page
of the stop before it. A page that must still be written (a rewrite, the
dump's pages or the mount's page) with the log full is an error, and a state
with no move would be a deadlock. Because the model ends in a quiet state
once its stops are spent, rumur's deadlock check is off for it, and the
liveness property stands in for it: from every state the block must be able
to reach ``MOUNTED`` with the free pages above the reserve.
Since the model takes at most ``k`` stops, the property states that a mount
completes after ``k`` stops in a row, the first at the log reserve or at the
first round's hold and the second anywhere, before or after ``MOUNTED``.
`Results`_ says how far it has been checked.

What the log space model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Map content, slots and valid counts, which the message model checks.
  Intake writes whole pages of records, so the counting of records by pages
  stays in the message model.
* Records after the first stop. A checkpoint page is written when a page of
  records has followed the last one, when a mount has just ended, or back to
  back at the hold, so the second stop finds the log where the mount before
  it left it, at the reserve or just above it.
* Summaries written by a dump or a mount. Such a summary only makes the newest
  summary newer, and its page is part of a stop's cost.
* Failures after the first stop, a second failure, a failure of a rewrite,
  and a failure that loses no further position. The single failure always
  marks its die bad, and the model forgets the bad die when that log
  superblock is erased, so the lasting loss of log capacity is left out.
* Anchor program failures and the anchor mirror pairs. An anchor is written
  at once and is durable.
* A mount that finds a log superblock behind its anchor still to be erased,
  and erase failures in the log.
* Stops beyond ``k``, even when the start has moved between them, and a
  first stop before intake is held, which leaves the mount after it more free
  pages than the reserve keeps for a stop.

Some state is made equal where nothing reads it, which removes no behaviour.
Positions before the anchor are all stale. A page that a mount's replay
passed over keeps only its page number and mount number, because a page of
a later mount always outranks it. The failure count is the same in every
state after the first stop. The size above is nevertheless too large for the
time limit of ``make model`` (see `Results`_).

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
   * - Trims
     - One LPA, whose range stands for the chunks of a longer trim still to
       issue

A head waits while its LPA is in flight, while the segment is locked, or while
its LPA is in the remaining trim range, unless it is that LPA's own trim
chunk. There is no bypass. A snapshot locks the segment at any time and waits
only for the operations already issued. The remaining range of a trim does not
hold it, and the chunks not yet issued wait for the lock like any other
operation, so their records follow the snapshot. The checks are that every operation reads the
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
  issues, as the remaining range of a longer trim holds its next chunk.
* More than one segment. Every operation is in the snapshot's segment, so a
  snapshot waits for every operation issued before its lock.
* Intake queues deeper than one head, round-robin fairness (the arbiter picks
  any eligible head), and backpressure from the result consumers, which reserve
  room before issue.
* AXI error responses and the slot ledger.
* A commit or remap arrives only while the map holds its tag or expected PPA
  at that moment. Host operations may change the entry before it issues.

Rules for the RTL
-----------------

The models fix the following rules. Rules 1 to 9 come from the message
model, rules 10 to 15 and 23 from the pipeline model, and rules 16 to 22 from
the log space model, rule 22 also from the message model.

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
   pages beyond the dump's pages are at or below ``LOG_RESERVE``. The reserve
   holds the snapshot pages and summary that free the oldest log superblock,
   the snapshot hold, and ``k`` stops, each with a dump, the mount's pages
   and one position per channel, plus the rewrite limit and the positions of
   one die in a log superblock. In the first round after format the hold is
   one page higher for every segment without a snapshot.
6. While intake is held, snapshots are taken back to back whether records
   arrive or not, and a mount that finds the free pages at the reserve takes
   them before it sets ``MOUNTED``. Snapshots written before a stop stay
   durable, so ``k`` stops in a row, before or after ``MOUNTED``, never leave
   a mount without room to move the replay start.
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
16. A snapshot or summary moves the replay start only once the durable page
    number has reached its page.
17. The replay start is the older of the oldest latest durable snapshot of all
    segments and the newest durable summary. A segment without a snapshot
    since format counts from the format point.
18. The window begins at the lowest position that holds a page numbered at or
    after the start. A log superblock leaves the window only when every page
    in it is numbered before the start, because a rewritten page lands after
    pages numbered later than itself.
19. A mount feeds the replay start tracker from the headers it replays and
    goes on with the round robin after the last replayed checkpoint page. A
    log superblock behind that start is erased only after a new anchor that
    records the start is durable.
20. A mount looks for the next page number in the positions it has read and in
    (``k`` + rewrite limit) x channels + 1 good positions past the last one.
    Each stop without a durable page in between leaves up to one more
    position per channel that replay must skip.
21. At the log reserve, snapshots continue down to what one more stop needs
    (the dump's pages, the mount's pages, the rewrite limit and the positions
    of one die). Holding them at ``LOG_RESERVE`` less one log superblock
    deadlocks a mount after a failed snapshot and a stop.
22. The writer waits at a position whose channel still programs a page, so at
    most one page per channel is numbered beyond the durable page, and a stop
    leaves at most one discarded position per channel.
23. A snapshot waits only for the operations of its segment already issued.
    The remaining range of a trim does not hold it, and the chunks not yet
    issued wait for the segment lock.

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

Under the first log-space rule, in which the replay start moved only at the
end of a checkpoint round, three deadlocks showed how much of the log a stop
and a checkpoint need. In each one no page was left for the snapshot that
would move the replay start, so no further page could be written. The message
model took stops then only while the log had room beyond the dump's pages.
Under the current rule it takes them in any state, and the records counted by
full pages are still counted one page per record, so the dump's log-full
error and the liveness property check the second case, which now holds.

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
taken after the last. ``top_log_space_single_records`` drives the second
case as a chain. After a cut and a mount, with ``LOG_RESERVE`` at 34, each
write waits until the page timer has closed the page of its commit, so the
log fills with pages of single records until intake holds. Writes on other
streams with a long pad timeout are taken just before the hold, so that
their commits are still to come in it. The hold must come at the reserve,
the log must never fill, and every write held at intake must complete once
pages free. In a second approach the writes taken near the reserve are left
buffered with no pad timeout, and single trims, one page each, bring the log
to its reserve. The cut comes in that hold, once the free pages are within a
few of the snapshot hold, so the dump must program and commit those writes
(``DUMP_UNITS`` counts them exactly) and still end with its commit page as
the newest page of that mount. The next mount must read every acknowledged
LPA back. Under the first rule that mount did not complete. The newest
anchor still started replay before the second hold, so the mount found about
7 free pages, fewer than its round needed, and stayed in ``MOUNTING`` with
``HOLD_LOG`` set. The chain is listed as a known failure. In the models this
mount takes snapshots back to back before ``MOUNTED`` (rule 6), each durable
one moves the start, and the mount completes.

Log-space rule counterexamples
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The following were found while the current rule was modelled. P0, P1 and so
on are log positions, two to a log superblock (LSB), with P0 on die 0.

*Rewritten page behind the start* (rule 18), found when the anchor was placed
at the start page's own position.

1. Snapshot page 3 of segment 0, whose older snapshot holds the start, is
   programmed at P4 of LSB 2. Record page 4 goes to P5.
2. P4 fails and page 3 is rewritten at P6 of LSB 3. Pages 4 and 3 become
   durable, then the snapshot of segment 1 and a summary.
3. The start becomes page 3. The anchor is written at P6, and LSB 2 is erased.
4. A mount replays from P6, finds no page 4 and ends the log at page 3, so
   every later durable page is lost.

``top_log_space_rewrite_behind_start`` fails a snapshot page at the last
position of a log superblock and lets the next page land first. LSB 2 must
stay until the start passes page 4, and a reset after the next anchor must
replay every durable page.

*Mount lookahead over discarded pages* (rule 20), found with a lookahead of
the channels plus the rewrite limit.

1. Page 1 at P1 fails while page 2 at P2 completes. The rewrite of page 1 goes
   to P3 and page 3 to P4.
2. A reset tears P3 and completes P4. The mount ends the log at page 0 and
   writes its page 1 at P5, which becomes durable.
3. A second reset and a mount. Page 1 of the first mount lies five positions
   past page 0, beyond a lookahead of four, so the log ends at page 0 and the
   first mount's durable page is lost. Two stops in a row with a failure
   spread such pages over eight positions.

``top_remount_lookahead_discarded_pages`` drives this sequence with a held
page per channel at each reset and checks the second mount against the
testbench's replay.

*Snapshot hold at the reserve less one log superblock* (rule 21).

1. Intake holds at the reserve. The back-to-back pages are the round's summary
   and then the snapshot of the segment that holds the start, which fails.
2. A reset comes before the rewrite. The mount writes its page and finds the
   free pages at the snapshot hold, so it takes no snapshot and never sets
   ``MOUNTED``.

``top_log_space_stop_after_failed_snapshot`` brings the log to the reserve,
fails the first snapshot page after the summary and resets. The mount must
set ``MOUNTED`` with ``LOG_FREE`` above ``LOG_RESERVE``.

*Mount that keeps the anchor's start* (rule 19), found in the message model
when its mount did not move the anchor and rule 22 was not yet in it.

1. Two snapshot pages are programming at a reset. Both tear, and the mount
   ends the log before them.
2. Snapshots are written back to back. The first is held on its channel while
   four later ones complete, and a reset follows. The held page completes.
3. The mount replays all of them, but the start stays at the old anchor, so
   the log has no room for the pages a mount needs and no snapshot can free
   any (deadlock).

With rule 22 in the model, a copy whose mount keeps the anchor's start found
no error in its search, because the first page that becomes durable after the
mount moves the anchor. The log space model checks rule 19 on its own.

*Pages beyond the durable page* (rule 22), found in the message model once its
stops were no longer limited. A page held on its channel let four later
snapshot pages complete, a reset tore the held page, and the mount had to
skip five positions, more than the reserve holds for a stop.
``top_log_space_held_page_channel_order`` holds a log page on one channel and
checks that no page goes to that channel's next position and that at most
one page per channel is numbered beyond the durable page.

*Two resets after a bad die* is not a counterexample to the rule. It was
found while the model counted each stop at 3 pages and kept no snapshot hold
term in ``LOG_RESERVE`` (10 pages over 9 log superblocks).

1. The start is page 0 at P0, and the summary is page 3 at P3. Snapshot page
   5 at P5 fails and marks die 1 bad in LSB 2. Page 6 at P6 completes, the
   rewrite of page 5 goes to P7 and snapshot page 7 to P8.
2. A reset tears P7 and P8. Mount 1 ends the log at page 4, writes its
   events page 5 at P9, which becomes durable, and snapshots 6 and 7 at P10
   and P11.
3. A second reset tears P10 and P11. Mount 2 ends the log at page 5 and
   rejects page 6 of mount 0 by its mount number. It finds 6 free positions,
   writes its events page and can start one snapshot above the snapshot
   hold, but the start leaves LSB 0 only after two.

A copy of the model that starts from the log after step 2 fails the liveness
property with the old count (4,325 states), and finds no error with the
specification's stop of 4 pages alone (reserve 12, 6,431 states) or with the
specification's whole reserve (18, 12,329 states). The model now counts the
reserve as the specification does. ``top_log_space_snapshot_stops`` drives
the nearest sequence in the top-level tests.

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
every fault except where the table says otherwise. The rows of the log-space
rule that end in a counterexample above were found on the way, with the
model as it then was.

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
   * - Snapshot that also waits for the range of the trim being expanded
     - Deadlock (the chunk waits for the lock)
   * - Mount that keeps the anchor's start, before rule 22
     - Deadlock
   * - Mount that keeps the anchor's start, with rule 22
     - None in the search of 108 s; its liveness pass was stopped before the
       end
   * - No limit on pages numbered beyond the durable page
     - Deadlock
   * - Anchor at the start page's own position
     - A mount from the durable anchor loses a durable page
   * - Mount lookahead of the channels plus the rewrite limit
     - A mount from the durable anchor loses a durable page
   * - Snapshot hold at ``LOG_RESERVE`` less one log superblock
     - Deadlock
   * - Snapshot or summary counted when its page completes
     - The mount finds another replay start from the headers
   * - Replay start without the newest summary
     - The mount finds another replay start from the headers
   * - Erase of a log superblock behind the writer's start, before its anchor
     - Erase of a log superblock that replay from the durable anchor needs
   * - Mount tracker that keeps the anchor's start instead of the headers'
     - The mount finds another replay start from the headers
   * - ``LOG_RESERVE`` without the stops
     - The block mounts with free pages above the reserve (liveness)
   * - ``LOG_RESERVE`` with each stop at 3 pages and no snapshot hold term
     - The block mounts with free pages above the reserve (liveness), from
       the log after the first reset of *Two resets after a bad die*

Results
-------

``make model`` runs the three models one after the other, each with a limit
of 300 seconds, and each checker runs two threads (see ``tools/``). The run
below was made on 8 cores shared with other jobs, at a load average of about
17.

.. list-table::
   :header-rows: 1
   :widths: 30 20 22 14 14

   * - Model
     - States
     - Rules fired
     - Time (s)
     - Result
   * - ``ppl_log_space``
     - 1,630,000 after 247 s, not finished
     -
     - 300
     - Timed out
   * - ``ppl_map_pipeline``
     - 1,019,668
     - 4,296,473
     - 77
     - No error
   * - ``ppl_messages``
     - 637,458
     - 1,306,472
     - 44
     - No error

The log space model fails. With the reserve as the specification counts it,
its search found no invariant or assertion error up to the limit, and its
queue was still growing. Copies cut down further did not come within the
limit either. With the failure and the first stop only while intake is held,
the first stop only after the failure and the second stop only before
``MOUNTED``, a search on one thread passed 1,030,000 states in 266 seconds
with 246,000 states still queued, and these copies were stopped. Without any
stop the model has 160,946 states, so nearly all of its size comes from the
two stops and the mounts after them. No copy was found that passes within
the limit and still takes two stops, so the model is kept at the size above
and ``make model`` fails on it. Its liveness property has not been proved at
this size. The checker proves it after the search on one thread, which took
647 seconds for the 6.8 million states of the earlier form.

The case of *Two resets after a bad die* was checked in full from the log
after its first reset, liveness included, as given there. A search of the
whole model with the specification's reserve to its end was not run.
