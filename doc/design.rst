Pipal-PLP design
================

Pipal-PLP maps 4 KiB logical pages (LPAs) to flash, keeps the map durable
through a metadata log, and acknowledges a write only when the holdup energy
covers everything a dump would then have to do. It runs on one clock of
320 MHz with one active-low asynchronous reset. What is seen at the ports and
registers is specified in :doc:`interface` and :doc:`registers`. This document
describes how the units produce it.

The map as a renaming table
---------------------------

The map is treated as a register renaming table. LPAs play the part of
architectural registers and flash units the part of physical registers. The
design applies three ideas from the reference documents.

A buffered write installs a buffer tag in the map in place of a physical
address, the way a reorder buffer hands out a tag in lieu of a value that has
not been computed yet (Brian Case, "Aggressive Superscalar Techniques",
sections "Implementing Register Renaming" and "Reorder Buffer for Renaming,
Prediction"). A READ that finds the tag is served
from the buffer slot, as a dependent instruction takes its operand from the
reorder buffer. When the program of the slot completes, the commit replaces
the tag only if the map still holds that tag. Out-of-order completions and GC
relocations therefore never overwrite a newer mapping, which is the property
that renaming gives to output dependencies (same article, section "Register
Renaming Breaks Dependencies").

Every map delta carries the old physical address next to the new one, as a
history buffer entry keeps the old value of the register an instruction
overwrites (lecture notes "History Buffer and Future File", sections "History
buffer (HB)" and "Operation of HB").
The DRAM map is the future file of those notes (section "Future file (FF)"). It
is updated out of order and serves every lookup. The durable state is the
architectural file, made of segment checkpoints and the log after them, and a
mount copies it back into the DRAM map as the notes copy the architectural
file into the future file after an exception. Segment snapshots are the
checkpoints of the notes' section "Branch Mispredictions", taken one segment at
a time. Unlike a processor, the block never rolls back. Recovery always goes
forward from a checkpoint, and every record is an absolute assignment.

A block is erased only when no durable checkpoint plus log can still reference
it, just as a physical register is reused only when no recovery can need its
value (Case, section "Register Renaming Breaks Dependencies").

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - Unit
     - Function
     - Main storage
   * - ``ppl_cmd``
     - Command intake and checks, slot ownership, trim expansion, admission
       requests, hazard tracker, arbitration of map requests, completion
       stream
     - Hazard entries in flops, completion and release FIFOs
   * - ``ppl_map``
     - Map pipeline over DRAM with read, evaluate, write and retire stages
     - In-flight table in flops
   * - ``ppl_wbuf``
     - Write buffer ledger, stripe assembly per stream, release gate,
       pending-commit accounting
     - Ledger RAM, stream queues
   * - ``ppl_jrnl``
     - Log writer, sequence numbers, CRC-32C, segment snapshots, summaries,
       anchors, durable sequence, log reclaim
     - Staging SRAM (two 64 KiB pages)
   * - ``ppl_blk``
     - Superblock table, free pool, placement, valid counts, release and
       erase, block events, summary export and import
     - Table RAM
   * - ``ppl_gc``
     - Victim sweep, relocation through GC slots, conditional remap
     - GC slot table
   * - ``ppl_fop``
     - Per-die queues, sequencer credits, channel arbitration, status routing
       and failure reports
     - Per-die queues, op id table
   * - ``ppl_nrg``
     - Estimator, dump debt, admission, health test
     - Registers
   * - ``ppl_dump``
     - Dump sequencing in five phases
     - Registers
   * - ``ppl_rcv``
     - Format, mount, log read-ahead, replay, valid-count rebuild
     - Uses the staging SRAM while unmounted
   * - ``ppl_csr``
     - APB4 registers, interrupts, event counters
     - Registers

Shared primitives sit beside the units: FIFO, RAM wrappers (one-port and
1R1W, each with its own simulation model), synchronizer, round-robin arbiter,
CRC-32C and the AXI arbiter. The AXI arbiter gives each DRAM client the ID of
its index (map 0, log writer 1, block manager 2, recovery 3) and keeps write
data in address order.

Conventions
~~~~~~~~~~~

Every unit takes ``clk``, ``rst_n`` and the configuration struct ``Cfg``, and
its request and response structs as type parameters with ``ppl_pkg`` defaults.
A valid and ready pair transfers when both are high, and a valid request is
held with a stable payload until it transfers. A port marked push has no
ready, and its receiver takes one item per cycle in every cycle, either
because it is sized for the worst case or because the sender holds a credit. A
credit port returns one credit per single-cycle pulse.

Inter-unit ports
----------------

The tables list the ports of each unit to other units. The
top-level ports are in :doc:`interface`.

.. list-table:: ``ppl_cmd``
   :header-rows: 1
   :widths: 34 8 20 38

   * - Signals
     - Dir
     - Peer
     - Meaning
   * - ``adm_req_valid``, ``adm_req_kind``, ``adm_req_amount[15:0]``,
       ``adm_gnt``
     - out, in
     - ``ppl_nrg``
     - Admission of a host write, host read (amount 1) or trim chunk (amount
       in LPAs). Held until the grant pulse
   * - ``hold_blk``, ``hold_log``
     - in
     - ``ppl_blk``, ``ppl_jrnl``
     - Hold WRITE and TRIM at intake
   * - ``wq_valid``, ``wq_slot``, ``wq_stream``
     - out, push
     - ``ppl_wbuf``
     - Stream of an admitted WRITE, sent before its install can retire
   * - ``cq_valid``, ``cq_ready``, ``cq_req``
     - in
     - ``ppl_wbuf``
     - Commit requests (``MOP_COMMIT``, source commit or dump)
   * - ``gq_valid``, ``gq_ready``, ``gq_req``
     - in
     - ``ppl_gc``
     - GC checks and remaps
   * - ``rq_valid``, ``rq_ready``, ``rq_req``
     - in
     - ``ppl_rcv``
     - Replay writes
   * - ``lock_req_valid``, ``lock_req_seg``, ``lock_granted``,
       ``lock_release``
     - in, in, out, in
     - ``ppl_jrnl``
     - Segment lock for a snapshot
   * - ``map_req_valid``, ``map_req_ready``, ``map_req``
     - out
     - ``ppl_map``
     - One map operation per cycle, with its hazard index
   * - ``map_rsp_valid``, ``map_rsp``
     - in, push
     - ``ppl_map``
     - Retired operations, in pipeline order
   * - ``hrd_sts_valid``, ``hrd_sts_cmd_id``, ``hrd_sts_ok``
     - in, push
     - ``ppl_fop``
     - Host read status, context restored to the command id
   * - ``unpin_valid``, ``unpin_slot``
     - out, push
     - ``ppl_wbuf``
     - A buffer-hit completion, or the ``ST_OK`` completion of a WRITE, has
       transferred
   * - ``rel_valid``, ``rel_slot``
     - in, push
     - ``ppl_wbuf``
     - Slot released
   * - ``mounted``, ``dump_active``, ``fatal``
     - in
     - ``ppl_csr``, ``ppl_dump``, ``ppl_map``
     - Intake state
   * - ``intake_idle``, ``map_ops_in_flight``
     - out
     - ``ppl_dump``, ``ppl_csr``
     - Intake empty, operations in flight. During a dump only admitted work
       counts, since every other descriptor completes with a status

.. list-table:: ``ppl_map``
   :header-rows: 1
   :widths: 34 8 20 38

   * - Signals
     - Dir
     - Peer
     - Meaning
   * - ``dram_req``, ``dram_rsp``
     - out, in
     - AXI arbiter
     - Client 0. Single-beat reads, single-beat writes with a 4-byte strobe
   * - ``frd_req_valid``, ``frd_req_ready``, ``frd_req_data``,
       ``frd_req_last``
     - out
     - ``ppl_fop`` (host read port)
     - One-unit flash read, context = command id
   * - ``dur_rd_valid``, ``dur_rd_slot``, ``dur_rd_data``,
       ``dur_rd_superseded``
     - out, out, in, in
     - ``ppl_wbuf``
     - Durable old value of a slot, and whether a later write or trim has
       superseded it, both exactly 2 cycles later
   * - ``sevt_valid``, ``sevt``
     - out, push
     - ``ppl_wbuf``
     - Slot events in pipeline order
   * - ``delta_valid``, ``delta``, ``delta_credit``
     - out, out, in
     - ``ppl_jrnl``, ``ppl_blk``
     - Deltas in pipeline order. A delta is sent only against a credit from
       the log writer
   * - ``map_rsp_valid``, ``map_rsp``
     - out, push
     - ``ppl_cmd``, ``ppl_wbuf``, ``ppl_gc``, ``ppl_blk``, ``ppl_rcv``
     - Retired operations
   * - ``rd_lookup_count[15:0]``, ``rd_queued_count[15:0]``
     - out
     - ``ppl_blk``
     - Host lookups that found a PPA, and those whose read the flash
       scheduler has taken. Both wrap
   * - ``fatal``
     - out
     - all
     - Set by a DRAM error, cleared by reset
   * - ``op_error``
     - out, push
     - ``ppl_dump``
     - Error answer to an operation's own map write, a cycle after the map
       takes it, or to its map read, a cycle after the operation leaves the
       read queue. Write-backs and dump commits give none
   * - ``map_base``, ``inflight_count``
     - in, out
     - ``ppl_csr``
     - Map region base, operations in flight

.. list-table:: ``ppl_wbuf``
   :header-rows: 1
   :widths: 34 8 20 38

   * - Signals
     - Dir
     - Peer
     - Meaning
   * - ``snap_dur_rd_valid``, ``snap_dur_rd_slot``, ``snap_dur_rd_data``
     - in, in, out
     - ``ppl_jrnl``
     - Durable value of a slot for a snapshot, 2 cycles later
   * - ``place_req_valid``, ``place_req_ready``, ``place_req``,
       ``place_rsp_valid``, ``place_rsp``
     - out, in, out, in, in
     - ``ppl_blk``
     - Placement of one stripe of a stream
   * - ``prg_req_valid``, ``prg_req_ready``, ``prg_req_data``,
       ``prg_req_last``, ``prg_sts_valid``, ``prg_sts_data``,
       ``prg_sts_last``
     - out, in
     - ``ppl_fop``
     - Data programs and their statuses, context = stripe id
   * - ``prg_req_retry``
     - out
     - ``ppl_fop``
     - The program is a GC stripe placed again after a failure, held with
       the request
   * - ``cq_valid``, ``cq_ready``, ``cq_req``
     - out
     - ``ppl_cmd``
     - Commits, 16 per successful program
   * - ``rel_valid``, ``rel_slot``
     - out, push
     - ``ppl_cmd``
     - Released slot
   * - ``pend_add_valid``, ``pend_add_sb``, ``pend_add_count``,
       ``pend_sub_valid``, ``pend_sub_sb``, ``pend_sub_count``,
       ``pend_dec_valid``, ``pend_dec_sb``
     - out, push
     - ``ppl_blk``
     - Programs and commits outstanding per superblock
   * - ``flush_req``, ``flush_stream``
     - in
     - ``ppl_dump``, ``ppl_gc``
     - Pad and issue the partial stripe of a stream, or of every stream
   * - ``dump_mode``
     - in
     - ``ppl_dump``
     - Route every queued slot to the dump stream
   * - ``live_slots``, ``pending_commits``
     - out
     - ``ppl_dump``
     - Acknowledged slots not yet durable, commits outstanding
   * - ``nrg_stripe_valid``, ``nrg_stripe_stream``, ``nrg_stripe_live``,
       ``nrg_drop_valid``, ``nrg_drop_stream``, ``nrg_return_valid``,
       ``nrg_return_stream``, ``nrg_return_count``
     - out, push
     - ``ppl_nrg``
     - Slots leaving or returning to the buffered term of a stream
   * - ``gcx_valid``, ``gcx_gc_slot``
     - out, push
     - ``ppl_gc``
     - GC unit let go in a dump and never programmed
   * - ``nrg_gc_drop_valid``
     - out, push
     - ``ppl_nrg``
     - GC program let go in a dump whose admitted cost is still in the debt
   * - ``close_req_valid``, ``close_req_stream``, ``close_req_live``,
       ``close_gnt``
     - out, out, out, in
     - ``ppl_nrg``
     - Close of a host or dump stripe, taken out of the buffered count before
       it happens; the fields hold until the grant
   * - ``stripe_valid``, ``stripe_live``
     - out, push
     - ``ppl_csr``
     - Data program of any stream handed to the flash scheduler, with its
       live units, for ``CNT_STRIPES`` and ``CNT_PAD_UNITS``

.. list-table:: ``ppl_blk``
   :header-rows: 1
   :widths: 34 8 20 38

   * - Signals
     - Dir
     - Peer
     - Meaning
   * - ``place_req_valid``, ``place_req_ready``, ``place_req``,
       ``place_rsp_valid``, ``place_rsp``
     - in, out
     - ``ppl_wbuf``
     - Next (page, die) of a stream's open superblock, and its mode. The
       response comes in the cycle after the request transfers
   * - ``delta_valid``, ``delta``
     - in, push
     - ``ppl_map``
     - Map deltas in pipeline order, for the valid counts
   * - ``pend_add_*``, ``pend_sub_*``, ``pend_dec_*``
     - in, push
     - ``ppl_wbuf``
     - Pending count of a superblock: live units of a stripe placed in it,
       units of a failed stripe taken back, one commit or remap retired
   * - ``rd_lookup_count``, ``rd_queued_count``
     - in
     - ``ppl_map``
     - Host reads that found a PPA, and those of them queued to their die
   * - ``ers_req_*``, ``ers_sts_*``
     - out, in
     - ``ppl_fop``
     - One erase per good die, statuses
   * - ``adm_req_valid``, ``adm_req_kind``, ``adm_req_amount``, ``adm_gnt``
     - out, in
     - ``ppl_nrg``
     - Admission of each die erase
   * - ``bad_valid``, ``bad_sb``, ``bad_die``
     - in, push
     - ``ppl_fop``
     - Die failed a program or erase in a superblock
   * - ``bevt_valid``, ``bevt_ready``, ``bevt``
     - out
     - ``ppl_jrnl``
     - Block events to log
   * - ``durable_seq``, ``durable_valid``, ``cur_seq``
     - in
     - ``ppl_jrnl``
     - Durable sequence, sequence of the newest record numbered
   * - ``log_erase_valid``, ``log_erase_ready``, ``log_erase_sb``,
       ``log_erase_dies``, ``log_erase_done``, ``log_erase_failed``
     - in, out, in, in, out, out
     - ``ppl_jrnl``
     - Erase of a reclaimed log superblock or an anchor block pair, and the
       dies that failed it
   * - ``tbl_rd_valid``, ``tbl_rd_ready``, ``tbl_rd_sb``,
       ``tbl_rd_rsp_valid``, ``tbl_rd_rsp``
     - in, out
     - ``ppl_jrnl``
     - Table read for the summary export, one summary entry per request
   * - ``dump_sb_valid``, ``dump_sb``
     - out
     - ``ppl_rcv``, ``ppl_jrnl``, ``ppl_csr``
     - The reserved dump superblock
   * - ``hold_blk``, ``free_count``
     - out
     - ``ppl_cmd``, ``ppl_gc``, ``ppl_csr``
     - Free superblocks at or below ``HOST_RESERVE``, free count
   * - ``dump_active``
     - in
     - ``ppl_dump``
     - A dump has started. No erase is taken or admitted from this cycle on
   * - ``init_start``, ``init_done``
     - in, out
     - ``ppl_rcv``
     - Table walk at format and mount. Every superblock becomes free except
       superblock 0 and the log superblocks, which become reserved
   * - ``sum_wr_valid``, ``sum_wr_ready``, ``sum_wr_sb``, ``sum_wr_entry``,
       ``sum_wr_count_only``
     - in, out
     - ``ppl_rcv``
     - Summary import at mount, and the valid counts of the map scan
       (``sum_wr_count_only``)
   * - ``bevt_apply_valid``, ``bevt_apply_ready``, ``bevt_apply``
     - in, out
     - ``ppl_rcv``
     - Block events of the replayed log, applied without logging
   * - ``close_start``, ``close_done``
     - in, out
     - ``ppl_rcv``
     - Close walk at the end of replay. ``close_start`` is held until
       ``close_done``
   * - ``dump_log``
     - in
     - ``ppl_rcv``
     - Reserve, erase and log the dump superblock, the last step of format
       and mount
   * - ``sweep_req_valid``, ``sweep_req_ready``, ``sweep_req_sb``,
       ``sweep_rsp_valid``, ``sweep_rsp``
     - in, out
     - ``ppl_gc``
     - Table entry and valid count for the sweep, answered in request order
   * - ``victim_valid``, ``victim_sb``, ``victim_done``, ``victim_retire``,
       ``victim_relocs``
     - in
     - ``ppl_gc``
     - Victim of a pass, its end, its retirement, and its relocations
       outstanding

.. list-table:: ``ppl_fop``
   :header-rows: 1
   :widths: 34 8 20 38

   * - Signals
     - Dir
     - Peer
     - Meaning
   * - ``<r>_req_valid``, ``<r>_req_ready``, ``<r>_req_data[63:0]``,
       ``<r>_req_last``
     - in, out
     - requesters ``jrnl``, ``hrd``, ``prg``, ``gc``, ``ers``, ``rcv``
     - Header beat (``op_id`` = requester context), then unit beats
   * - ``prg_retry``
     - in
     - ``ppl_wbuf``
     - The program requester's request is a GC program placed again after a
       failure, which passed no admission of its own
   * - ``<r>_sts_valid``, ``<r>_sts_data[63:0]``, ``<r>_sts_last``
     - out, push
     - the same requesters
     - Status header with the context restored, then unit beats of a read
   * - ``bad_valid``, ``bad_sb``, ``bad_die``
     - out, push
     - ``ppl_blk``, ``ppl_gc``
     - Program or erase failure of a die
   * - ``nrg_issue_valid``, ``nrg_issue_class``, ``nrg_done_valid[7:0]``,
       ``nrg_done_class[8]``
     - out, push
     - ``ppl_nrg``
     - Operation without admission entered the scheduler, status returned per
       channel
   * - ``data_busy``
     - out
     - ``ppl_dump``
     - A data program is queued or at a sequencer

.. list-table:: ``ppl_jrnl``
   :header-rows: 1
   :widths: 34 8 20 38

   * - Signals
     - Dir
     - Peer
     - Meaning
   * - ``dram_req``, ``dram_rsp``
     - out, in
     - AXI arbiter
     - Client 1
   * - ``durable_seq``, ``durable_valid``, ``cur_seq``
     - out
     - ``ppl_blk``, ``ppl_csr``
     - Durable sequence, newest sequence numbered
   * - ``hold_log``, ``log_free``
     - out
     - ``ppl_cmd``, ``ppl_csr``
     - Intake held for log space (section Log space), free count
   * - ``hold_relocation``
     - out
     - ``ppl_gc``
     - No new GC relocation may start (section Log space)
   * - ``nrg_rec_valid``, ``nrg_page_valid``, ``nrg_page_records``
     - out, push
     - ``ppl_nrg``
     - Block event staged, log page with its records handed to the scheduler
   * - ``flush_req``, ``flush_done``, ``commit_req``, ``commit_done``
     - in, out
     - ``ppl_dump``
     - Dump phases 3 and 5
   * - ``snap_stop``
     - in
     - top
     - ``fatal`` of the block. No snapshot reads the map again before reset

.. list-table:: ``ppl_nrg``
   :header-rows: 1
   :widths: 34 8 20 38

   * - Signals
     - Dir
     - Peer
     - Meaning
   * - ``cmd_adm_*``, ``gc_adm_*``, ``blk_adm_*``
     - in, out
     - ``ppl_cmd``, ``ppl_gc``, ``ppl_blk``
     - Admission requests and grants
   * - ``rec_drop_valid``, ``rec_drop_count``
     - in, push
     - ``ppl_map``, ``ppl_wbuf``, ``ppl_gc``
     - Expected records that will not be produced
   * - ``read_skip_valid``
     - in, push
     - ``ppl_map``
     - Admitted host read found no PPA
   * - ``estimate``, ``debt``, ``energy_low``
     - out
     - ``ppl_dump``, ``ppl_csr``
     - Live values
   * - ``holdup_load_en``
     - out
     - top
     - Health test load

.. list-table:: ``ppl_gc``
   :header-rows: 1
   :widths: 34 8 20 38

   * - Signals
     - Dir
     - Peer
     - Meaning
   * - ``gq_valid``, ``gq_ready``, ``gq_req``
     - out
     - ``ppl_cmd``
     - ``MOP_GC_CHECK`` and ``MOP_REMAP``
   * - ``gc_req_*``, ``gc_sts_*``
     - out, in
     - ``ppl_fop``
     - Victim page reads into GC slots, statuses with spare LPAs
   * - ``bad_valid``, ``bad_sb``, ``bad_die``
     - in, push
     - ``ppl_fop``
     - Die failed a program or erase in a superblock, taken for the victim
   * - ``adm_req_valid``, ``adm_req_kind``, ``adm_req_amount``, ``adm_gnt``
     - out, in
     - ``ppl_nrg``
     - Admission of GC reads and GC programs
   * - ``gcu_valid``, ``gcu_ready``, ``gcu_gc_slot``, ``gcu_lpa``,
       ``gcu_old_ppa``, ``gcu_last``
     - out
     - ``ppl_wbuf``
     - Live units into the GC stream, ``gcu_last`` closes an admitted group
   * - ``gcd_valid``, ``gcd_gc_slot``, ``gcd_ppa``
     - in, push
     - ``ppl_wbuf``
     - GC unit programmed at a new PPA, to be remapped
   * - ``gcx_valid``, ``gcx_gc_slot``
     - in, push
     - ``ppl_wbuf``
     - GC unit dropped in a dump, never to be programmed
   * - ``flush_req``, ``flush_stream``
     - out
     - ``ppl_wbuf``
     - Pad the partial stripe of a stream holding a victim's slot
   * - ``sweep_*``, ``free_count``
     - in
     - ``ppl_blk``
     - Table entries for the sweep, free superblocks
   * - ``victim_valid``, ``victim_sb``, ``victim_done``
     - out
     - ``ppl_blk``, ``ppl_csr``
     - Victim chosen, victim pass ended
   * - ``victim_retire``
     - out
     - ``ppl_blk``
     - With ``victim_done``, an uncorrectable read on a good die retires
       the victim
   * - ``victim_relocs``
     - out
     - ``ppl_blk``
     - Units of the victim from their GC check to the result of their remap
   * - ``hold_relocation``
     - in
     - ``ppl_jrnl``
     - No new pass or victim read while free log space is short
   * - ``gc_busy``
     - out
     - ``ppl_dump``
     - GC work that dump phase 1 waits for

.. list-table:: ``ppl_dump``
   :header-rows: 1
   :widths: 34 8 20 38

   * - Signals
     - Dir
     - Peer
     - Meaning
   * - ``power_fail``
     - in
     - top
     - Through ``ppl_sync`` and the filter to ``pf_latched``
   * - ``pf_latched``, ``dump_active``, ``dump_phase``
     - out
     - all units, ``ppl_csr``
     - Power-fail latch, dump started, running phase
   * - ``shutdown_req``, ``filter_cycles``
     - in
     - ``ppl_csr``
     - ``CTRL.SHUTDOWN``, ``POWER_FAIL_FILTER``
   * - ``dump_mode``, ``flush_req``
     - out
     - ``ppl_wbuf``
     - Dump stream on, flush every partial stripe
   * - ``data_busy``, ``live_slots``, ``pending_commits``, ``intake_idle``
     - in
     - ``ppl_fop``, ``ppl_wbuf``, ``ppl_cmd``
     - Phase 1 and 2 end conditions
   * - ``jrnl_flush_req``, ``jrnl_flush_done``, ``jrnl_commit_req``,
       ``jrnl_commit_summary``, ``jrnl_commit_done``
     - out, in
     - ``ppl_jrnl``
     - Phases 3 and 5
   * - ``sum_req``, ``sum_done``
     - out, in
     - ``ppl_blk``
     - Phase 4
   * - ``estimate``, ``debt``
     - in
     - ``ppl_nrg``
     - Phase 4 decision
   * - ``dram_error``
     - in
     - ``ppl_top``, ``ppl_map``
     - Error responses at the DRAM port, except those on the map's ID, which
       come as ``op_error`` without the write-backs and dump commits. A
       second one ends a running dump

.. list-table:: ``ppl_rcv``
   :header-rows: 1
   :widths: 34 8 20 38

   * - Signals
     - Dir
     - Peer
     - Meaning
   * - ``format_req``, ``mount_req``, ``mounted``, ``rcv_status``
     - in, in, out, out
     - ``ppl_csr``
     - Commands and state
   * - ``nothing_owed``
     - in
     - ``ppl_top``
     - No DRAM burst or flash operation of any unit outstanding, and no
       request raised, for the last 64 cycles (section Mount). Registered
   * - ``dram_req``, ``dram_rsp``
     - out, in
     - AXI arbiter
     - Client 3
   * - ``rcv_req_*``, ``rcv_sts_*``
     - out, in
     - ``ppl_fop``
     - Anchor and log page reads, format erases
   * - ``rq_valid``, ``rq_ready``, ``rq_req``
     - out
     - ``ppl_cmd``
     - Replay writes
   * - ``replay_written``
     - in, push
     - ``ppl_map``
     - Write response of a replay. A replay retires when its write is taken,
       before the response. After a fatal error a dropped replay gives a pulse
       too
   * - ``stage_*``
     - out, in
     - ``ppl_jrnl``
     - Staging SRAM access while unmounted
   * - ``sum_*``, ``bevt_apply_*``
     - out
     - ``ppl_blk``
     - Summary import and block events during replay
   * - ``resume_valid``, ``resume_page_no``, ``resume_position``,
       ``resume_seq``, ``resume_mount``
     - out
     - ``ppl_jrnl``
     - Where the log continues, and the new mount number
   * - ``track_valid``, ``track_first``, ``track_page_no``,
       ``track_first_seq``, ``track_position``, ``track_has_segment``,
       ``track_segment``, ``track_summary``
     - out, push
     - ``ppl_jrnl``
     - Header of each page as replay starts to apply it, the first of a
       mount marked (section Replay start)

``ppl_csr`` decodes APB, drives ``irq``, and holds the registers of
:doc:`registers`. It sends each unit its register values and takes status
levels and single-cycle event pulses for the counters from every unit.

Write, read and trim
--------------------

A WRITE is checked at intake, admitted by ``ppl_nrg`` and then takes its slot
from the host. Intake pushes the slot and its stream to ``ppl_wbuf``, reserves
a hazard entry and issues ``MOP_INSTALL``. ``ppl_map`` reads the entry and
writes the tag. If the old entry was a PPA or unmapped, the slot event
carries it as the slot's durable old value. If it was the tag of slot S, the
new slot inherits S's durable value and S is marked superseded. The install
retires after its write response, and intake queues the ``ST_OK`` completion.
The slot holds one pin from the install until that completion has
transferred, so its release beat can never overtake it.

Intake keeps one ownership bit per slot. A WRITE that passes its checks takes
its slot as it leaves the check stage, and a drop at a dump gives the slot
back. The take is decided from the checks that apply to a WRITE, without the
trim end sum, and is registered, so the slot's bit clears one cycle later. To
cover that cycle, the check stage also compares the slot of its descriptor
with the slot taken in the cycle before, and a second WRITE naming the same
slot right behind the first completes with ``ST_BAD_SLOT``. Intake treats the
admission grant alone as the take of its head, without its own request in
the term, because ``ppl_top`` passes the grant pulse only while the request
is raised. The hold inputs therefore do not lie on the path from the grant to
``wq_valid`` and the host request.

``ppl_wbuf`` queues the slot on its stream. Sixteen live slots form a stripe.
A superseded slot is dropped when it is popped. The block manager places the
stripe at the next (die, page) of the stream's open superblock, and the
program enters ``ppl_fop`` with 16 unit entries (slot address, unit index,
LPA). When it succeeds, each unit becomes ``MOP_COMMIT`` with the new PPA. A
commit that finds its own tag writes the PPA and emits a delta from the
slot's durable value to the PPA. A commit that finds anything else changes
nothing. A dump commit is decided by the ledger instead (section Dump). The slot then leaves through the release gate, which requires zero
pins and no queue, stripe or pending commit referring to the slot, and a
commit hit, a commit miss, or superseding.

A READ is admitted and issues ``MOP_LOOKUP``. An unmapped entry completes at
retire. A tag pins its slot (``SEV_PIN``) before the lookup retires, and the
completion names the slot. The pin is dropped when that completion transfers.
A PPA becomes a one-unit read, which ``ppl_map`` hands to the flash scheduler
before the lookup retires. The status returns to intake by command id.

A TRIM is expanded by intake in chunks of at most ``TRIM_CHUNK`` LPAs. Each
chunk is admitted for its LPA count and then issues one ``MOP_TRIM`` per LPA.
The hazard tracker holds the rest of the range as a range entry. A trim of a
PPA writes unmapped and emits a delta from the PPA. A trim of the tag of slot
S writes unmapped, supersedes S (``SEV_TRIM_TAG``) and emits a delta from S's
durable value, or none when that value is unmapped. The trim completes when
the operations of its last chunk have retired.

Map pipeline and hazards
------------------------

Every map operation passes the hazard tracker in ``ppl_cmd``. It has
``map_inflight`` entries (64 in production), one segment lock and one trim
range. An operation waits while its LPA matches an entry in flight, lies in
the locked segment, or lies in the remaining trim range (unless it is that
trim's own operation). Host descriptors issue in arrival order. Commits, GC
operations and replay have their own queues, so a blocked head of one source
never blocks another. Eligible heads are served round robin, one issue per
cycle. An entry frees when its operation retires.

The trim range test of each source's head is registered, so that no
magnitude compare lies on the path to the grant. A cycle ahead, both
operations that can be the head in the next cycle are tested against the
bounds of that cycle, which are those of a trim that starts or the present
ones. A trim operation issued in the same cycle raises the lower bound by one,
and only an equality compare with the present lower bound is needed to see it.

``ppl_map`` reads the 32-byte beat holding the entry, evaluates, writes the
entry with a 4-byte strobe if it changes, and retires the operation after the
write response, or at evaluate when nothing is written. A waiting operation
therefore always reads the current value. Responses of one ID return in order,
so the pipeline retires in issue order.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Operation
     - Behaviour
   * - ``MOP_LOOKUP``
     - A tag emits ``SEV_PIN``. A PPA becomes a one-unit read, handed to the
       flash scheduler before retire
   * - ``MOP_INSTALL``
     - Writes the tag and emits ``SEV_INSTALL`` with the old value, or with
       ``inherit`` and the superseded slot. No delta. The slot holds one pin
       until the WRITE completion transfers
   * - ``MOP_COMMIT``
     - If it finds its own tag, writes the PPA and emits ``SEV_COMMIT_HIT``
       and a delta with reason commit. Otherwise ``SEV_COMMIT_MISS``. A
       commit of the dump source hits when the ledger has not marked its slot
       superseded, whatever it finds, and its delta has reason dump commit
   * - ``MOP_REMAP``
     - If it finds the expected PPA, writes the new PPA and emits a delta
       with reason GC remap. Otherwise nothing
   * - ``MOP_GC_CHECK``
     - ``applied`` when the expected PPA is found. Writes nothing
   * - ``MOP_TRIM``
     - Writes unmapped unless already unmapped, as described above
   * - ``MOP_REPLAY``
     - Writes the entry without reading it. No delta

An operation whose own map write is answered with an error may or may not
have changed its entry, because AXI leaves that open. When it reaches the
retire head, ``ppl_map`` writes the value the operation read back to the same
entry, with the same beat address and strobe. The write-back enters the map's
write channel ahead of the queued writes, which belong to later operations
and therefore to other LPAs. The operation retires once a write-back is
answered OKAY, and a write-back answered with an error is issued again, up to
``RESTORE_TRIES`` (4) write-backs in all. The operation keeps its hazard entry
until then, so no later operation of the LPA and no snapshot of its segment
reads the entry before it is restored. When the fourth write-back is refused
too, the operation retires dropped all the same, and the entry's value is
unknown. No snapshot reads it, because the first error set ``fatal``, which
stops snapshots for good (section Errors and reset).
Operations behind it whose own writes also got an error restore their entries
in turn as each reaches the head. At most one write-back is outstanding. It
takes no place in the FIFO that tells operations' writes from replays', but
counts the responses owed ahead of it, and its own response never enters the
operations' response queue. It is issued only after the head's own response
has arrived, so the responses owed never exceed the operations in flight and
the queues keep their depths.
A replay needs no write-back. It has retired before its response arrives, and
a mount that fails on a DRAM error leaves the map to be rebuilt by the next
mount.

A replay operation frees its hazard entry when its write has been accepted on
the write data channel, not at the response. During replay nothing reads the
map, and writes of one ID reach memory in order, so two replays of one LPA
land in order. This keeps 64 entries from limiting replay to 64 writes per
DRAM round trip.

Deltas and slot events leave in pipeline order. The log writer numbers deltas
as they arrive, and the block manager takes the same stream for valid counts
(the old PPA's superblock minus one, the new one plus one). Valid counts
therefore count the durable map, in which a tag stands for its slot's durable
value. Every requester reserves room for its result before it issues, so the
pipeline never stalls on a consumer.

Write buffer
------------

The ledger holds per slot the LPA, the durable old entry, the stream, the
superseded flag, the pin count and where the slot is (queued, in a stripe,
committing). Each host stream, the GC stream (6) and the dump stream (7) has
its own queue. A stripe takes the next 16 live slots of one stream. A stream
whose queue holds 1 to 15 live slots and has taken none for ``IDLE_TIMEOUT``
cycles is padded, unless an admitted write of that stream (announced on
``wq_valid``) has not reached its queue yet. Such a write is still in the
stream's buffered count, so padding before it arrives would add a program
without taking a whole stripe out of the debt. The live units of a padded
stripe take units 0 onward and the rest name ``PAD_ADDR`` with
``spare_valid`` clear.

Every stripe of a host stream or of the dump stream closes only after
``ppl_nrg`` has taken it out of the buffered count. ``close_req_valid`` rises
with the stream that counts its slots (``close_req_stream``) and its live
units (``close_req_live``), the open stripe takes no slot until
``close_gnt``, and the stripe closes after the grant. ``ppl_nrg`` then counts
it as one closed stripe at a whole stripe cost until the scheduler takes its
header, so a padded close that raises the debt waits for admission, while a
full stripe or a close in a dump does not. GC stripes need no close request,
since their program was admitted. ``flush_req`` pads at once, and each
queue that ``flush_stream`` names keeps the request until it holds no slot, so
a request of one cycle pads every stream it names.

When a program fails, its units go back to the head of their queue and are
placed again, the die is marked bad by ``ppl_fop`` and the pending count of
the superblock drops by the stripe's live units. The pending count of a
superblock rises by the live units of every stripe placed in it and falls by
one for each commit hit or miss of those units. A failed GC program is placed
again as it is, since its group was admitted as one program, and goes to the
scheduler marked with ``prg_req_retry``.

In dump mode every queued slot, including the units of a failed program, is
moved to the dump stream, whose stripes are SLC programs in the dump
superblock, committed with the dump source. A partial stripe closes in dump
mode as soon as its queue is empty, whether the dump, a flush or the idle
timeout asks for it, but only when no admitted write of its stream is still to
be installed and no failed program is still returning units to its queue.
Every unit that arrived after the close would open a stripe of its own, padded
at once, and the dump would program more stripes than the ``ceil(B_s / 16)``
charged for the stream. An install that the map pipeline answers with an error
after a DRAM error (``map_rsp.error`` on ``MOP_INSTALL``) leaves the count of
writes on their way, so a write that will never arrive does not hold phase 2.

A dump commit does not rely on the map entry. DRAM may have taken the write of
a failed operation to it and refused the write-backs, or may refuse the entry
itself, and the map is discarded after the dump. The map pipeline reads the
slot's superseded flag from the ledger with its durable value, two cycles
after ``dur_rd_valid``. The ledger keeps a one-bit copy of the flag in each
control half for this read, written with the half and bypassed for the newest
two writes like the halves themselves. A supersede of the slot cannot be
in flight at the read, because the map retires the earlier operations of the
LPA, and the ledger takes their events, long before the commit reads its
entry. A slot that is not superseded is committed (``SEV_COMMIT_HIT``, a
delta with reason dump commit), and a superseded one misses. An error answer
to the dump commit's map read or write changes neither outcome nor delta, and
no write-back follows it.

A slot whose commit is answered with ``map_rsp.error`` goes back to the dump
queue, and the dump programs and commits it again. Only a commit of a host
stream can fail, so a slot is committed at most twice.

No GC stripe is handed to the scheduler in dump mode. A GC group still closes
when its last unit arrives, and every GC stripe that has not reached the
scheduler (closed, placed, or failed and waiting to be placed again) is let go
instead. Each of its units goes back to ``ppl_gc`` on ``gcx_valid``, one per
cycle, and a placed stripe gives back its
pending count as a failed program does. Unless the stripe's program failed
before, its admitted cost is still in the debt, and ``nrg_gc_drop_valid``
takes it out. The data stays at the victim's PPA,
which the map still holds. A GC program that was already handed over finishes
and is remapped as usual.

The per-slot tables, the stream links, the stripe units and the queue of
slots whose commit met a DRAM error are one-read, one-write RAMs behind the
RAM wrapper. A table of 32 bits or less packs 2 to 16 words into one row
(``ppl_wbuf_ram``), as many as fit in the 64 bits of a macro. A write enables
its lane through the wrapper's lane mask, and a read selects the lane by the
registered low address bits, so the read latency stays one cycle. In the
production configuration this takes the unit from 231 macros to 73. A table
deeper than 128 rows is built in banks of 128 rows, one macro deep, and each
bank's lane mask is gated with its bank select, so that a lane bit drives one
gate per bank rather than the mask pins of every macro.

The event lane (installs, pins, commits, trims) and the unpin lane (unpins and
queue pops) each own one half of a slot's control word and write only that
half, so both can update one slot in the same cycle. Their pin tests compare
the two halves directly instead of forming the count first. The release queue
registers the releases it takes, and a stripe takes its unit address base
(``SLOT_BASE`` or ``GC_BASE``) when it starts, so that neither the ledger's
release decision nor a base register reaches a RAM pin or the request port in
the same cycle.

A write address drives the lane mask of every macro of its table, so it comes
from a register or from early decisions only. The control halves and the
durable old entries are written a cycle after their update from the update's
register, and the newest two writes of each table are forwarded to its reads.
The stream, LPA and GC LPA tables take their writes from the ports through a
register, and an install's stream read forwards the write of the cycle before.
Each bank of the release queue keeps its write row in a register. The link
write address follows the tail push alone, and a popped slot holds the stripe
unit write port even when it turns out superseded, so GC units are written
only in a cycle in which no popped slot returns.

Block manager
-------------

The table holds per superblock the state, mode, stream, erase count, close
sequence, release sequence and bad-die mask in one RAM, read and written by
one pipeline that takes one operation per cycle from its requesters in round
robin. The granted operation is registered before the RAM is read, and the
entry written by the operation ahead is forwarded to the one behind it. The superblock states are those of the summary entry. Reserved
superblocks are superblock 0 (anchors), the log superblocks and one erased
dump superblock.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Function
   * - ``ppl_blk_table``
     - Table RAM, requester arbiter, read-modify-write with the last write
       forwarded
   * - ``ppl_blk_count``
     - Valid counts of closed superblocks as added minus removed, in two
       memories and a copy of each for table reads, and the empty test
   * - ``ppl_blk_bank``
     - Counts, pending count and write pointer of one open superblock
   * - ``ppl_blk_open``
     - Two banks per stream and placement
   * - ``ppl_blk_open_engine``
     - Opening of a stream's next superblock or of the dump superblock,
       with its table entry and log record
   * - ``ppl_blk_close_engine``
     - Closed records, count merge of a drained bank and release of an
       empty one
   * - ``ppl_blk_release``
     - Release queue, release at the durable sequence, read drain
   * - ``ppl_blk_pools``
     - Free pool, erased pool, free count and ``hold_blk``
   * - ``ppl_blk_erase``
     - Erases, two superblocks at a time, with admission and statuses
   * - ``ppl_blk_events``
     - Bad-die reports and the block events to the log writer
   * - ``ppl_blk_sweep``
     - Sweep reads, the victim of a pass and its retirement
   * - ``ppl_blk_init``, ``ppl_blk_mount``
     - Format and mount sequence, summary import, replayed events, close
       walk
   * - ``ppl_blk_updates``
     - Input registers of deltas and pending-count reports
   * - ``ppl_blk_check``
     - Reference counts for the assertions, in simulation only

Placement serves one stream at a time and returns the next (page, die) of the
stream's open superblock, skipping bad dies, die-major within a page row (dies
0 to D−1 for page p, then page p+1), so consecutive stripes go to different
channels. Each stream has two banks, so the next superblock of a stream opens
as soon as the last one fills, while the full one still waits for its commits.
When a superblock is full it is logged closed and records the current
sequence as its close sequence. The next superblock is the oldest erased one,
and opening it logs ``REC_SB_OPEN``. Host streams and the GC stream use TLC
mode, and the dump stream uses SLC mode in the dump superblock.

A bank counts the valid units and the pending count of its open superblock in
flops. Every new PPA of a delta points into an open superblock, so the count
memories see only the old side of a delta. When a full superblock's pending
count reaches zero, its bank writes the superblock's count into the count
memories and is free again. The count memories hold a closed superblock's
count as an added count less a removed count. A bank keeps the added count
(the removal count at the last release plus the valid count) in a register of
its own, stepped with the valid count, so the close writes it, and a table
read of a closing superblock takes it, with no adder behind the bank select.

Free superblocks wait in a FIFO, the free pool, in the order they were freed.
Format and mount fill it by a walk in superblock order, and releases append to
it. The block manager erases superblocks from its head so that one erased
superblock is ready for each host stream and for GC (``host_streams + 1``),
and an erased superblock opens in the order its erase finished. Every free
superblock is therefore used once before any is used again. Erase counts are
kept, logged and reported, but they play no part in the choice.

A closed superblock whose valid count and pending count are both zero takes
``cur_seq`` as its release sequence, at least one cycle after the event that
made it empty. Taking the release sequence only with no program or commit
outstanding prevents a superblock from being freed while its last stripes
still have to commit. The pending count of a GC victim also counts its
relocations, from each GC check until its remap retires, hit or miss
(``victim_relocs`` from ``ppl_gc``). A victim that empties while relocations
are outstanding takes ``cur_seq`` as its release sequence when they end, so a
late remap can never find one of its PPAs reused. The superblock becomes
free when ``durable_seq`` reaches its release sequence, and it is erased only
after its read drain. The block manager captures ``rd_lookup_count`` at
release and starts the erase only after ``rd_queued_count`` has passed that
value, so every host read that found a PPA in it is already queued to its
die. The compare is registered, so the superblock returns to the free pool at
the earliest one cycle after ``rd_queued_count`` has passed the captured
value. Each die erase is admitted on its own. When every good die's erase has
succeeded, the block manager logs ``REC_SB_ERASED``, and only then may the
superblock open. An erase failure marks the die bad and logs
``REC_DIE_BAD``. A superblock with no good die left is retired.

From the first cycle of ``dump_active`` the erase engine takes no new
superblock, neither a free one nor a reserved one from the log writer, and
withdraws its admission request. A grant that arrives while the request is
withdrawn is dropped, and ``ppl_nrg`` takes the erase out of the debt again. A
die erase granted before the dump is still handed to the flash scheduler,
which keeps it unissued until reset. Only die erases already at a sequencer
return their statuses. The erase engine waits for the others until reset, and
nothing in the dump waits on the erase engine. A data superblock with a die
erase that never returned stays erasing. It is never logged as erased and
never opens, and the close walk of the next mount makes it free, so every good
die is erased again before it is used. A log superblock or anchor pair left
partly erased stays reserved and is never reported done to the log writer, which
neither counts its pages as free nor enters it. The log superblock lies behind
the start of the durable anchor, and the anchor pair holds no anchor newer
than the durable one. The next mount erases each again before it is written.

``hold_blk`` is high while the free and erased data superblocks are at or
below ``HOST_RESERVE``. GC and the dump may allocate below it.

Sweep and victims
~~~~~~~~~~~~~~~~~

A sweep read returns the table entry of one superblock with its valid count,
which counts every delta that reached the block manager up to the cycle after
the read was taken. Reads are
answered in order and share the table pipeline with the other requesters.
While a pass runs, the victim keeps its place at the head of the release
queue, so a victim that empties in its pass is released only after the pass
has ended and a retire has reached the table. A retired victim is never
released, and its retire is logged as ``REC_SB_RETIRED``.

Format and mount
~~~~~~~~~~~~~~~~

``init_start`` starts a walk of the table that makes superblock 0 and the log
superblocks reserved and every other superblock free, clears the count
memories and fills the free pool. At format, recovery then erases superblock
0 and the log superblocks itself and sends ``dump_log``.

At mount, recovery then imports the newest summary (state, mode, stream, bad
dies and erase count of every superblock) and applies the block events of the
replayed log after it, with ``REC_DUMP_RESERVED`` setting the dump stream and
SLC mode. The valid counts come last, from the summary or from the map scan
(``sum_wr_count_only``). ``close_start`` empties the free pool and starts the
close walk, which reads each superblock's count and sets its state.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - State after replay
     - State after the close walk
   * - Open, closed, releasing
     - Closed, or free if its valid count is zero
   * - Reserved, other than superblock 0 and the log superblocks
     - Closed, or free if its valid count is zero. It is the dump superblock
       of an earlier mount
   * - Erasing, erased, free
     - Free
   * - Reserved superblock 0 or log superblock, retired
     - Unchanged

Every free superblock enters the free pool in superblock order. A superblock
that was open at the cut, or an earlier dump superblock that stays closed,
takes the walk's sequence as its close sequence.
``dump_log`` then reserves the superblock at the head of the free pool,
erases it and logs ``REC_DUMP_RESERVED``. Nothing is erased or logged before
``dump_log``.

Metadata log
------------

The log writer stages records in SRAM and assembles 64 KiB pages in the log
page buffers in DRAM, from which the sequencers program them. Deltas and block
events are numbered with one 64-bit sequence in arrival order. The open page
takes its page number when a snapshot attaches to it or when it closes. It is
closed when it is full, when a snapshot is due and cannot attach to it, when
a summary or commit page is due while it already holds a number, on a flush,
or after ``IDLE_CLOSE`` cycles (4,096) in which no record has arrived, so that
the records of a quiet spell become durable. The idle close waits
while the log is short (section Log space). The page's CRC-32C is computed as
it streams into its buffer, and the trailer goes at offset 65,472.

Two staging banks hold the open page and the page being assembled. A third
lane assembles summary and commit pages, which carry no records. Up to 16 pages
may hold numbers beyond the durable page, one per page buffer.

Up to one log page per channel is programmed at a time, each on a different
die, and positions follow the order given in :doc:`interface` (section Log
positions). Pages take consecutive page numbers. The durable sequence is the
last record of the longest run of pages, in page number order, whose programs
have all succeeded. A failed page is rewritten with the same content (same
page number, records and mount number) at the next free position. When the
last allowed rewrite of a page also fails (the third in production), the
writer programs no further log page and the block becomes fatal.

Checkpoints
~~~~~~~~~~~

Segments are snapshotted round robin, one each time ``SNAP_INTERVAL`` records
have been staged since the last one started, and back to back while the log
is short (section Log space). A snapshot locks its segment in the hazard
tracker, waits for the operations of the segment already issued to retire,
takes the next sequence as its snapshot sequence, streams the segment from the
map through the ledger (a tag is written as its slot's durable value) into the
page buffer at offset 0, and releases the lock. The remaining range of a trim
does not hold the lock. Chunks of the trim not yet issued wait for the lock
like any other operation in the segment, so their records are numbered after
the snapshot sequence. The snapshot attaches to the open page, ahead of that
page's records. Replay applies a segment and then every record of that page
and of later pages, in order. Records are absolute assignments, so a record
older than the snapshot that is applied again after it leaves the same value,
and every record newer than the snapshot lies after it.

Snapshots stop at a fatal error and start again only after reset. A snapshot
that is still waiting for its lock then gives the lock back without reading,
and its page is written without a segment (section Errors and reset). The
page reaches the replay start tracker as a page without a segment too, so it
takes no snapshot ordinal.

The round robin runs over stops. A format starts it at segment 0, and a mount
resumes it at the segment after the last snapshot that replay applied, so a
snapshot that a stop tore is simply taken again. Snapshots therefore lie in
the durable log in strict round-robin order, and the writer numbers them with
an ordinal. The snapshot of ordinal ``n`` is superseded once the snapshot of
ordinal ``n`` plus the segment count is durable, because that is the next
snapshot of the same segment.

A summary page of the block table is written at every start of the log
(a format or a mount) and whenever the round robin returns to segment 0. Its
valid counts are not trusted by recovery, but its erase counts, bad-die masks,
modes and states are, brought up to date by the block events after it.
Events numbered before the summary's ``first_seq`` are in it, and events
numbered during the export may or may not be, which is harmless because they
are applied again. A summary written by a dump counts like any other.

Replay start
~~~~~~~~~~~~

The replay start is the older of two pages: the oldest of the latest durable
snapshots of all segments, and the newest durable summary. A segment that has
no snapshot since format counts from the format point (page 0). A snapshot or
summary counts only once the durable page number has reached its page.

The writer tracks this per log superblock from the durable pages, which it
takes one per cycle in page number order. For each log superblock it keeps
the first and last page number placed in it, the ordinal of its last snapshot
and a flag that it holds one. A log superblock holds a needed snapshot while
the durable ordinal is below the ordinal of its last snapshot plus the
segment count. The format point counts as a snapshot of ordinal 0 in the
first log superblock. One more register holds the log superblock of the
newest durable summary.

A scan passes every log superblock, oldest first, that holds no needed
snapshot, is not the newest summary's, and holds no page that is still in
flight. The replay start follows the scan to the first page of a log
superblock once that page's number is above every page left behind. A
rewritten page can sit in the next log superblock with a number below pages
still in the previous one, and the start then waits until the scan has passed
both. A new anchor is written whenever the start moves to another log
superblock, with the first page's number, position and ``first_seq``.

A mount finds the same start again. Recovery hands the writer the header of
every page it applies, in page order (page number, ``first_seq``, position,
segment and whether it is a summary), and the writer resumes with the tracker
state it would have had without the stop. The newest anchor's start can lag
behind the tracked one, since snapshots written after it still count, which
only costs replay time. The writer writes a new anchor as soon as it starts
if the tracked start lies in another log superblock. If the anchor's start is
page 0, the first round after format has not completed and the format point
still counts.

Log space
~~~~~~~~~

Free log space (``LOG_FREE``) is counted in positions, one page each: the rest
of the write position's superblock and every other log superblock outside the
ring from the newest durable anchor's replay start to the writer that has been
erased. A superblock still waiting for its erase is not counted, because a
dump erases nothing. The count is summed over the log superblocks one per
cycle, so it lags the write position by up to one page, and a die marked bad
reaches it only after the next pass of the sum.

The writer also keeps the number of pages that a dump could still need. These
are the pages that have a page number but no position yet, the rewrites
waiting, the summary and commit pages, and the pages that records still to
come can fill. The last term is a constant of the configuration: one record
for every slot, every map operation in flight, every GC slot and the records
of a trim chunk, two block events per die, all packed at the capacity of a
segment page, plus one page they may start part full. The records of an
unnumbered open page start that part-full page, so the open page adds
nothing. The constant is 3 pages in the test configuration and 6 in
production.

The page timer can close a page after a single record, which would make every
record still to come a page of its own. The timer therefore closes no page
while ``hold_log`` is high. Records then fill their pages, and a page closes
only when it is full, when a snapshot needs it closed, or on a flush. With
the one page of lag added, the limits are these:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Signal
     - High while
   * - ``hold_relocation``
     - The free pages are fewer than the dump's pages plus 3. No new GC
       relocation starts
   * - ``hold_log``
     - ``hold_relocation`` is high, or the free pages are at or below
       ``LOG_RESERVE`` plus the segments that have no snapshot since format.
       WRITE and TRIM wait at intake, and the page timer is stopped
   * - Snapshot hold
     - The free pages are fewer than the dump's pages plus 2. No snapshot
       and no summary starts

A summary or snapshot starts only once the page number taken by the one
before it has reached the count, three cycles later, so two of them never
start on the same margin. The segments without a snapshot are counted only
in the first round after format, while the format point holds the replay
start, so intake leaves a page for each of them.

While ``hold_log`` is high, snapshots are due back to back, whether records
arrive or not, as long as the oldest log superblock of the window still holds
a needed snapshot. A summary is taken too when the newest durable summary
lies in that superblock and the durable log has left it. Each durable
snapshot supersedes one older one, so the start leaves the oldest superblock
after at most as many snapshots as that superblock holds, and never more than
a round. The anchor that follows makes the superblock erasable, and its erase
returns the space. A mount that finds the free pages at the reserve takes
these snapshots before it sets ``MOUNTED``. Snapshots written before a cut
stay durable, so each stop keeps the progress made before it.

``LOG_RESERVE`` covers the following, with ``S`` for the segments, ``P`` for
the positions of a log superblock, ``D`` for the dump's pages with nothing
pending (the constant above, the summary and the commit page) and ``T`` for
the channels:

* the snapshot pages that free the oldest log superblock and one summary,
  ``min(P, S) + 1``;
* the snapshot hold and the page of lag, ``D + 3``;
* ``k`` stops in a row, each costing ``D + T + 2``: the dump's pages, one
  position per channel left torn or beyond the log end, and the summary and
  block-event page of the next mount;
* the rewrite limit of failed pages, and the ``slc_pages`` positions that a
  die going bad in a log superblock takes.

The specification sets ``k`` to 2. The recovery window covers the same ``k``
stops (section Mount, step 2), and a larger ``k`` lengthens the probe walk at
the start and end of every replay. The reset value of ``LOG_RESERVE`` is this
bound for the configuration. The log must also hold one round of snapshot
pages, the records of a round at the longest snapshot interval, one log
superblock, because the start moves by whole superblocks, and the reserve.
Values of ``SNAP_INTERVAL`` above the longest interval that this allows act
as that interval, with records counted at the capacity of a page without a
segment, and ``ppl_jrnl`` refuses at elaboration a geometry in which that
interval is below the reset value of 1,024. Pages closed part full by the page
timer can bring the log to the reserve sooner, where the snapshots above
recover it.

.. list-table::
   :header-rows: 1
   :widths: 44 28 28

   * - Value
     - Test configuration
     - Production
   * - ``S``, ``P``, log positions
     - 12, 64, 256
     - 228,882, 43,648, 523,776
   * - ``D``, ``T``, cost of a stop
     - 5, 8, 15
     - 8, 8, 18
   * - Snapshot pages and summary, ``min(P, S) + 1``
     - 13
     - 43,649
   * - ``LOG_RESERVE`` bound and reset value, ``k`` = 2
     - 62
     - 44,381
   * - Longest snapshot interval, in records
     - 39,897
     - 3,698

The other configurations meet the bound as well: the 8 MiB dump configuration
with a reserve of 118 pages, the steady-state configurations with 63, 56 and
63 pages and the layout configuration with 6,183. The formal configuration,
whose two log superblocks cannot hold the bound, never builds the log writer.

Without a stop or a failed page, the free pages in a hold stay at or above
``LOG_RESERVE - min(P, S) - D - 2`` (43 in the test configuration), which
counts the snapshot pages and summary, the pages of records still to come and
the page of lag. A mount sets ``MOUNTED`` only once ``hold_log`` is low, that
is, after the erase that the moved start allows has returned its space.

A stop after ``MOUNTED`` finds the free pages above the reserve, since the
mount set ``MOUNTED`` only with ``hold_log`` low, so any number of such stops
in a row is covered. A stop before ``MOUNTED`` can cost a stop's pages
without any snapshot of its mount becoming durable, and ``LOG_RESERVE``
covers ``k`` of those in a row.

A fatal error stops snapshots until reset (section Errors and reset), and
this cannot block a dump. After the error, records come only from the map
operations already in flight, from block events and from the dump, and the
dump's pages count all of them. Intake and the snapshot hold keep the free
pages above that count without any help from snapshots, which only spend
pages. Summaries still start, but only above the snapshot hold. ``hold_log``
holds intake and the page timer but nothing that the dump waits for, since
the dump closes its pages by its flush and drops the descriptors still
waiting at intake. The back-to-back snapshots at the reserve only move the
replay start, so that space returns for further host writes, and those stop
at the fatal error in any case. A WRITE or TRIM that waits at the head of
intake for ``hold_log`` when the error arrives therefore waits until the dump
and completes with ``ST_POWER_FAIL``, unless a snapshot that was already
reading, or a summary, lets the space return first. The stop that ends the
dump is covered like any other, because the pages that ``LOG_RESERVE`` keeps
for snapshots are not spent. Snapshots resume after reset, and a mount that
finds the log at the reserve takes them before ``MOUNTED`` as usual.

Anchors
~~~~~~~

Anchors are written in SLC mode to superblock 0, each to the same page of a
mirror pair of dies (dies 2k and 2k+1, which sit on different channels). When
a pair's blocks are full, the next good pair is erased and used. A block that
holds the newest durable anchor is never erased. A failed anchor program
marks its die bad in superblock 0, and the anchor is written again on the
next pair whose dies are both good, which is erased first. When no such pair
is left, the block becomes fatal.
Each anchor also carries the bad-die masks of the log superblocks, each as it
was when the last erase of that superblock completed, or when the writer
entered it after that erase. A die that goes bad inside a pass of the log
reaches the anchor only with the next erase of its superblock, so recovery
still reads the pages written on it before it failed. In the rows after,
recovery counts one position more than the writer used, which the window
absorbs. A new anchor is written when the mask of a superblock changes at its
erase or at the writer's entry. No anchor is started while a dump runs, but
the mask of a superblock that a dump enters was taken at its erase, so the
newest anchor already carries it. The newest anchor holds an older mask only
when a die went bad in that superblock between its erase and the dump's entry,
or when the dump started before the anchor that followed the erase was durable.
Recovery then reads positions that hold no page of this pass (section Mount,
step 6).

A second set of masks in the anchor names every die the writer knows to be
bad, which is what the writer skips. It grows with failed log pages, block
events of the log superblocks and failed erases, and a new anchor is written
whenever it grows. A page that fails at the rewrite limit takes the records of
its failures with it, so this set is the only durable trace of those dies,
and the writer still writes anchors after the rewrite-limit fatal for that
reason. A mount hands the writer the union of these masks, the walk masks and
the dies of replayed records and summaries.
Every erase, including those of log superblocks and anchor blocks, goes
through the block manager and its admission.

Erase safety
------------

A block is erased only when no durable checkpoint plus log can still
reference it. For a data superblock this follows from three rules. Its
release sequence is taken only when its valid count and its pending count are
both zero, so every delta that moved an LPA out of it has been numbered. It
is freed only when the durable sequence reaches that number, so those deltas
are durable and replay ends with no entry in it. It is erased only after its
read drain, so no host read that looked it up is still to be queued. A log
superblock is erased only after a durable anchor starts replay beyond it. A
freed superblock is opened only after its erase has succeeded, and an erase
keeps queue order with every other operation on its (die, block), so no
program can run before an erase of its block that was queued earlier.

Flash scheduling
----------------

``ppl_fop`` keeps a queue per die (``fop_queue_depth`` entries) and allows at
most two operations per die at the sequencer, plus a third place that only
the log class may use. Per die it picks in class order: log and dump pages,
host reads, host programs, GC reads and programs, erases. An operation is
never picked ahead of an older erase of its (die, block), and an erase is
never picked ahead of an older operation of its (die, block). Each channel
then serves its dies round robin, one request at a time.

From the first cycle of ``dump_active`` no erase is issued. An erase at the
head of a die's erase list is no longer picked, and the operations behind it
in that list wait with it until reset. The second pick stage also refuses an
erase that the first stage picked in the cycle before the dump. The other
lists of the die are picked as before, so the dump's pages, which never share
a block with a queued erase, go ahead. No data program is held behind such an
erase either, because a superblock opens only after its erase has finished, so
``data_busy`` still falls. There are at most two such erases per die, one for
each superblock that the block manager erases at a time, and each keeps its
queue place and descriptor. The cost of an unissued erase stays in ``DEBT``
until reset, which can only make phase 4 skip a summary that it would
otherwise write.

Each channel takes the beats of one requester at a time. Headers are
arbitrated one cycle ahead, among the requesters whose die has queue room,
and a granted header is always taken in the next cycle. The descriptor
allocation and the energy event of a header therefore come from registers,
and no requester port reaches them in the same cycle. The pick has two
registered stages, the best class per die and then the round robin among the
dies of the channel. An operation whose last beat is taken in cycle n can
have its header on the channel from cycle n + 5.

Host reads, GC reads and programs and erases pass admission before they reach
the scheduler, and every other operation raises an energy event when its
header is taken. A GC program that ``ppl_wbuf`` places again after a failure
(``prg_retry``) passed no admission of its own, so it raises the event as
well, because its failed status has already removed its cost.

The op id sent to the sequencer holds the epoch, the die and the place, so it
is unique among outstanding operations. Each place keeps the requester, its
context, the class, the operation and the block, and routes the status back
with the context restored. A data program failure
sends a bad-die event to the block manager and the status to the writer. An
erase failure does the same. An uncorrectable host read becomes
``ST_MEDIA_ERROR``. The status streams of the 8 channels are taken round
robin into one routing stage.

Energy
------

Estimator
~~~~~~~~~

The estimator keeps the minimum of the current window and of the last complete
window. The difference of squares ``code² − VMIN²`` is exact in 24 bits, and
the product with ``ADC_LSB²`` and ``CAP`` is pipelined over several stages of
16×16 partial products, then shifted right by 57 and saturated to 48 bits.
No intermediate bit is dropped, so the only rounding is the final floor. The
ceiling ``floor(ESTIMATE × HEADROOM / 2^16)`` is a further pipelined product.

Every wide sum, product and compare of ``ppl_nrg`` that completes in one cycle
is written as a tree: partial products and terms are reduced by carry-save
adders to two words, which one Kogge-Stone carry tree adds
(``ppl_nrg_multiply``, ``ppl_nrg_fast_sum`` and ``ppl_nrg_fast_add``). The
nets of the carry tree carry the ``keep`` attribute, so synthesis keeps its
depth. An operator that synthesis builds itself, or a tree whose nets it may
merge, gets the smallest carry network that meets its own layout estimate, and
in the whole block such networks missed the clock in the bare netlist.

Border of the unit
~~~~~~~~~~~~~~~~~~

Every signal from another unit enters ``ppl_nrg`` through a register, and every
signal to another unit leaves one. The ADC samples come from a top-level port
and feed the window registers directly. The border adds these latencies.

.. list-table::
   :header-rows: 1
   :widths: 40 12 48

   * - Signal
     - Cycles
     - Effect
   * - Energy registers (``regs``)
     - 1
     - ``ESTIMATE`` follows a register write one cycle later, the ceiling and
       the limits likewise
   * - ``cmd_adm_*``, ``gc_adm_*``, ``blk_adm_*`` requests
     - 1
     - A request is first decided in the cycle after it rises
   * - ``cmd_adm_gnt``, ``gc_adm_gnt``, ``blk_adm_gnt``
     - 1
     - The grant pulse follows the decision by one cycle
   * - ``close_req_*``, ``close_gnt``
     - 1 each
     - As for the requests
   * - ``ht_start``, ``dump_active``, ``pf_latched``
     - 1
     - The health test starts, and aborts on a dump, one cycle later
   * - ``energy_low``
     - 1
     - Set in the cycle after ``ESTIMATE < DEBT``, and admission waits on it
   * - ``adc_code_used``, ``adm_held_event``, ``ht_status``
     - 1
     - Registered copies for ``ppl_csr``
   * - Flash, write buffer, log and map events
     - 0
     - Already registered in the first stage of the event pipeline

The admission request and grant are a handshake that answered in the same
cycle before, so the grant is now decided on the registered request and sent
one cycle later. The requester still holds its request up to and including
the cycle of the pulse, so the registered request of the two cycles after a
decision is the decided one and is skipped. One requester is therefore granted
at most once in three cycles, and three requesters can together take a grant
in every cycle. Intake withdraws its request when a dump starts or the block
turns fatal, and such a request may meet its pulse. ``ppl_top`` passes the
pulse to ``ppl_cmd`` only while the request is raised, and ``ppl_nrg`` sees in
its registered request of the next cycle that the requester had gone. It then
feeds the granted step into the event pipeline as a withdrawn step, which
takes its records, buffered unit or operation out of the counts again, so the
debt returns to what it was without the step.

Debt bookkeeping
~~~~~~~~~~~~~~~~

``ppl_nrg`` keeps the debt of :doc:`interface` (section Debt and admission) in
a register that events add to and subtract from. It keeps the counts ``B_s``
and ``R`` with their remainders modulo 16 and 4,092, so the ceiling terms
change only when a remainder wraps, and the count ``C`` of closed stripes.
The internal sum is wide enough never to overflow, and ``DEBT`` shows it
saturated to 48 bits, after one pipeline stage for the sum and one for the
saturation. Cost registers are
locked while mounted, so every cost leaves the debt exactly as it entered.

The debt is the sum of a base register, two pending registers and the fixed
part. The pending registers hold the change of the last cycle: the page and
stripe term, looked up from the counts after the events and the decision of
that cycle, and the class cost of the granted step. Every other term of the
next base comes from a register as well, the applied events from the last
stage of the event pipeline. The base, the two pending parts and the applied
events are reduced in carry-save form to two words ahead of one carry tree,
and so is the visible debt. A decision compares the debt against each of the
eight limits (the ceiling less the fixed part and one step cost). Because the
next base and the next limits depend on registers alone, each limit less the
base is computed a cycle ahead and registered, as a flag for a room beyond
±2\ :sup:`37` and the low 39 bits. The two pending parts lie within
±2\ :sup:`35`, so in the decision cycle only a 39-bit sign of the room less
them remains. The table entry that each candidate step would give is looked up
before the decision, and the one-hot decision only picks among them, so a
granted step adds its cost before the next comparison.

The record remainder after the events of a cycle and a candidate step is
computed once for each page step from −1 to +2, each by its own adder from the
remainder register, the applied events and the registered request. The lowest
page step whose result is not negative gives the new remainder and the page
index of the table lookup. The events alone, for a cycle without a grant or
with a close, are one more candidate of no records. Wrapping the remainder for
the events first and for the step after them put two adders and two compares
in a row ahead of the grant, and that path missed the clock in the bare
netlist of ``ppl_top``.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Event
     - Reported by
     - Change
   * - Grant of a host write, trim chunk, host read, GC read, GC program or
       die erase
     - ``ppl_nrg``
     - Its cost, in the decision cycle
   * - Stripe of a host or dump stream closed
     - ``ppl_wbuf``, as a request that ``ppl_nrg`` grants
     - ``B_s`` falls by the live units and ``C`` rises by one, in the
       decision cycle
   * - Stripe of a host or dump stream handed to the scheduler
     - ``ppl_wbuf`` and ``ppl_fop``, both when the scheduler takes the header
     - ``C`` falls by one, program cost added. A GC stripe adds nothing here,
       since its program was admitted
   * - GC stripe placed again after its program failed
     - ``ppl_fop``, when it takes the header
     - Program cost added again, since the failure removed it
   * - GC stripe let go in a dump
     - ``ppl_wbuf``
     - Its program cost removed, unless its program failed before
   * - Superseded slot dropped from a queue
     - ``ppl_wbuf``
     - ``B_s`` and ``R`` fall by one
   * - Failed program
     - ``ppl_wbuf``, ``ppl_fop``
     - Program cost removed, ``B_s`` rises by the live units, which a new
       close takes out again before the stripe is placed again
   * - Host lookup without a PPA
     - ``ppl_map``
     - ``COST_READ`` removed
   * - Commit miss, trim without delta, remap miss, abandoned GC copy
     - ``ppl_map``, ``ppl_gc``
     - ``R`` falls
   * - Block event staged
     - ``ppl_jrnl``
     - ``R`` rises by one
   * - Log, summary, commit or anchor page handed to the scheduler
     - ``ppl_jrnl``, ``ppl_fop``
     - ``R`` falls by its records, page cost added
   * - Status of any operation
     - ``ppl_fop``
     - Its class cost removed
   * - Grant whose request was withdrawn at its pulse
     - ``ppl_nrg``
     - The step's records, buffered unit and operation removed

Admission serves ``ppl_cmd``, ``ppl_gc`` and ``ppl_blk`` round robin with at
most one decision per cycle, and adds the cost in the decision cycle. Erases
need ``ERASE_MARGIN`` more room, so they are the first steps held as the debt
rises. A stripe close from ``ppl_wbuf`` (``close_req_valid``, its stream and
live units, held until ``close_gnt``) is decided from the stream's remainder
before the cycle's events. It is granted ahead of the other requests when it
costs nothing, during a dump, or when ``STRIPE`` more fits under the ceiling,
and no other request is decided in that cycle. A close also waits while the
units of a failed program are still on their way into ``B_s`` (the five
cycles after the return arrives), since the close may hold them and the count
must not go below zero.

A change of any register behind the ceiling or the step costs, seen by
comparing the register inputs with the unit's own copy, and the result of a
health test each load a hold counter. While it runs no step that raises the
debt is decided. The 24 cycles of the hold cover the longest way of a new
value to the limits: one cycle into the register copy, four through the
scale, six through the estimate with its alternating slots, and five through
the ceiling and the limits. Elaboration refuses a hold shorter than that sum.

Health test
~~~~~~~~~~~

The health test is a small state machine in ``ppl_nrg``. It lowers the
ceiling to the energy at ``HT_THRESH_LOW`` less ``HT_MARGIN``, waits for the
debt to fall below it, turns the load on, times the fall between the
thresholds on raw samples while tracking the longest sample gap, turns the
load off and runs an iterative restoring divider of 32 quotient bits for the
capacitance. The divider takes one quotient bit per cycle, which is far
shorter than any fall. Abort conditions and rounding are in :doc:`interface`.
The start, ``dump_active`` and ``PF_LATCHED`` reach it through the border
registers, so the load turns off no later than two cycles after
``PF_LATCHED`` rises. A result holds admission from the cycle it is written,
because the lowered ceiling of the test ends with it and the new capacitance
has yet to reach the limits.

Dump
----

``ppl_dump`` starts on the first cycle of ``PF_LATCHED`` while mounted, or on
``CTRL.SHUTDOWN``. It raises ``dump_active``, which stops intake at once, stops
GC from starting a relocation, stops snapshots and erase requests, and aborts
the health test. It then runs five phases, each after the previous one has
finished.

.. list-table::
   :header-rows: 1
   :widths: 8 50 42

   * - Phase
     - Work
     - Finished when
   * - 1
     - Flash operations already handed to the scheduler run, except erases
       not yet at a sequencer. Their commits and remaps produce records.
       ``dump_mode`` rises, so no new TLC stripe forms
     - ``data_busy`` and ``gc_busy`` are low, ``intake_idle`` is high, and no
       map operation or commit is outstanding
   * - 2
     - Every acknowledged live slot not yet durable, including the units of a
       failed program, is written in SLC stripes into the dump superblock and
       committed from tag to dump PPA. A failed program marks the die bad in
       the dump superblock and the units go to the next position
     - ``data_busy`` is low, and ``live_slots`` and ``pending_commits`` are
       zero
   * - 3
     - All staged records are written as log pages
     - Every page is durable
   * - 4
     - The block summary is written if ``ESTIMATE`` is at least ``DEBT`` when
       the phase starts, otherwise skipped
     - The summary page is durable, or it was skipped
   * - 5
     - The commit page is written, naming the summary page if phase 4 wrote
       one
     - The commit page is durable

The end condition of phase 1 or 2 must hold for 8 cycles in a row before the
phase ends, because a program status reaches the write buffer a few cycles
after the scheduler has dropped ``data_busy``, and the commits it starts show
in ``pending_commits`` only then. ``intake_idle`` counts only admitted host
work, so descriptors refused with ``ST_POWER_FAIL`` never hold phase 1.
GC units that are in the GC stream but in no stripe handed to a sequencer
when the dump starts are dropped with their GC slots. Their LPAs still map to
the victim, which stays valid, so nothing is lost. No GC program is issued
during a dump, and ``gc_busy`` covers only checks and the remaps of GC
programs already at a sequencer. Phase 1 does not wait for an erase at a
sequencer either, because it has nothing to commit. The dump's programs on
its die run after it in the sequencer's order, and its cost is already in the
debt.

Phase 1 also waits for the write-backs of map operations whose own map write
was answered with an error (section Map pipeline and hazards). Such an
operation issues up to 4 write-backs, one at a time, each after the answer to
the one before, and the write-backs of different operations do not overlap.
The write-backs therefore add at most ``map_inflight`` × 4 DRAM write round
trips to phase 1 (256 in production).

A log writer that stops (a page past the rewrite limit) or a second DRAM
error ends the dump in phase 7 without a commit page. Error answers to
write-backs and to dump commits are not counted. A dump that starts
with the log already stopped goes to phase 7 in its first cycle.
``DUMP_UNITS`` counts the dump commits that hit.

The dump superblock's SLC capacity must exceed the slot count plus one stripe
per die for retries. A dump cannot be interrupted. After phase 5 the block
waits for reset.

Recovery
--------

Format
~~~~~~

Format fills the map with unmapped entries, erases superblock 0, the log
superblocks and the first dump superblock, picks the first good anchor pair,
and writes page 0 (the summary) and page 1 (``REC_DUMP_RESERVED``) followed by
the first anchor, whose replay start is page 0. The block manager answers the
summary's table reads only once the dump superblock is erased and reserved,
and from then on it also erases ahead, so the summary shows the dump
superblock reserved with erase count 1 and the next free superblock erasing.
Every other superblock is free. The mount number is 1.

A power-fail, a DRAM error of the fill or a fatal fault of another unit
before the log resumes stops the format. It waits until the fill and every
erase have their responses, and then sets ``STATUS.MOUNT_FAILED`` with the
reason. Once the log resumes, a power-fail or a fatal fault stops the format
as it stops step 6 of a mount, and the failure is reported when
``nothing_owed`` is high. A format requested while the block is fatal fails at
once with ``RERR_FATAL`` and touches nothing.

Mount
~~~~~

Recovery runs in these steps. ``RCV_STATUS.STATE`` names the one running.

1. Anchor search, map fill and table layout, side by side. Recovery reads the
   first unit of page 0 of superblock 0 on every die into staging and checks
   each anchor's magic and CRC and the CRC of each of its two mask sets. The pair whose page 0 anchor has the
   highest ``anchor_no`` was started last. Recovery finds the last programmed
   page of that pair by a binary search on the erased flag of both mirrors,
   reads both mirrors of that page and of the page before it, and takes the
   valid anchor with the highest ``anchor_no``. A pair without one is marked
   tried and the next highest pair is searched. At the same time the map
   region is filled with unmapped entries in 16-beat bursts, and the block
   manager lays out its table with superblock 0 and the log superblocks
   reserved and every other superblock free.
2. Replay. Recovery walks log positions with the anchor's bad-die masks,
   starting ``W`` positions before the anchor's start position, with
   ``W = channels × (rewrite_limit + k) + 1``, with ``k`` the stops of the
   log reserve (section Log space), because every stop before a durable page
   of its mount can leave one more position per channel without a page. For each position it reads the unit
   that holds the trailer into the probe area of staging, with up to 16 such
   reads in flight, and keeps the trailer fields in a probe table. To choose
   the page with the next expected page number it scans the window from ``W``
   positions before the position of the page chosen last to ``W + 1`` after
   it (the anchor's start position for the first page). This covers the
   pages in flight at a cut, their rewrites, and the first page of a later
   mount that continued the log after a discarded page. Among the pages with
   the expected number and a valid trailer it takes the one with the highest
   mount number, the later position on a tie, and it stops at a page whose
   mount number is below that of the page chosen before it. The probe table
   is split into four banks by the low bits of its index, so the scan reads
   four neighbouring positions per cycle.

   Each chosen page is read into one of 24 fetch slots of staging, with at
   least eight such reads in flight on different channels. The read names,
   in rising order, only the units that hold content (the segment when the
   trailer's flag bit 0 is set, the records, a summary page's entries or a
   commit page's record), as the probed trailer sizes it, and unit 15, which
   holds the trailer. A page of 20 records is read as units 0 and 15, for
   example. The other units of the slot keep what an earlier page left
   there, and nothing reads them. The check then reads from the slot only
   the beats that carry content and the two trailer beats, and sizes that
   read from the probed trailer. The beats in between, which the writer
   leaves zero, are not read. Their share of the CRC-32C is applied by
   advancing the CRC register after the content with constant matrices for
   1, 2, 4 up to 1,024 zero beats, one for each set bit of the skipped-beat
   count, three matrices per cycle. A change confined to those zeros is therefore not detected,
   and it carries no information, since nothing reads those bytes. The check
   also compares the streamed trailer with the probed one, so a page whose
   size differs from the probe fails, and it requires each record's
   ``seq_low`` to follow ``first_seq`` and the record count to fit the page.
   A page that fails is rejected, and the choice is made again from the page
   accepted last.

   The beats that the apply stage reads (segment and records, the summary
   entries or the commit record) are stored in the staging SRAM, whose two
   banks form one ring of 4,096 beats. Each checked page follows the one
   checked before it in the ring, and up to eight checked pages wait there
   in log order. A burst of the check is issued only when the beats it
   stores are free, that is, when the apply stage has read them from the
   page that held them. Later pages are therefore checked while a long page
   is applied, and a short page needs almost no room. A bank takes one
   access per cycle, so the check's writes wait in a four-beat queue while
   the apply stage reads the same bank. Each burst is sized, and its room
   in the ring checked, in the cycle before it is requested, so the bursts
   of a page go out at most one every three cycles.

   The check does not wait for the end of a page before it reads the next
   one. Once every burst of a page has been issued, it takes the next chosen
   page whose fetch has landed, up to four pages beyond the one in check,
   and issues that page's bursts for the ring positions after it. Their
   beats wait on the read channel until the check of the page before them
   ends, so the DRAM round trip of a page is spent while earlier pages
   stream. A page is taken only while the waiting pages and the pages in
   check, itself included, number eight or fewer, so a page that passes
   always finds its place. It never waits for the apply stage with beats of
   later pages on the read channel, where the map's reads, which the apply
   stage may be waiting for, would queue behind them. When a page fails or
   the mount stops, the bursts already issued for later pages land and
   their beats are dropped.

   A segment is copied into the map with full-strobe bursts, a map delta with
   an LPA in range becomes a ``MOP_REPLAY`` of its new entry, and block events
   and summary entries go to the block manager in log order. As each page starts
   to apply, its header goes to the log writer, which finds the replay start
   from these headers (section Replay start).
3. Log end. The log ends at the first page number that the window cannot
   supply. A torn page and every record after it are discarded, while a
   rewritten page is still found. The durable sequence is the last record
   applied. If the page at the anchor's start is never found the mount fails
   with ``RERR_START_PAGE``.
4. Valid counts. They come from a summary only when the last page of the
   recovered log is a commit page with ``summary_written`` set, and the page
   it names was applied in this recovery with the same mount number.
   Otherwise recovery waits for every replay write to complete and scans the
   whole map, adding one to the superblock of every PPA.
5. Block states. Superblocks that were open at the cut are closed. A
   superblock that is still reserved after replay and is neither superblock 0
   nor a log superblock is the dump superblock of an earlier mount. Its SLC
   stripes hold the units of that mount's dump, which replay mapped, so it is
   closed as a superblock of the dump stream in SLC mode. Closed superblocks
   with a valid count of zero, including a dump superblock that no dump
   wrote, are released at once, and free ones are erased before use. The
   others keep their valid counts and are freed by the release rule when they
   empty, so no mount leaves a superblock reserved for good. Replay applies
   ``REC_DUMP_RESERVED`` as the reservation itself does (state reserved,
   stream 7, SLC), whatever the record's stream and mode fields hold.
6. New mount. The mount number becomes one more than the highest mount
   number seen in the anchor and in every trailer read. The log continues at
   the first position after the last programmed position of the final window,
   searched down from ``W + 1`` positions after the page accepted last once
   every page is applied. The search and the continuation both skip dies that
   the anchor's walk or known-bad masks, a replayed record or a summary marks
   bad in that log superblock. Such a die is not erased with its superblock,
   so it can still hold pages of an earlier pass above the log end. The walk
   masks do not always name it, because a die can go bad after its
   superblock's mask was taken, and a dump that starts before the anchor of a
   new mask is durable leaves the newest anchor with the mask of the pass
   before (section Anchors).
   Only superblocks in which a page numbered from the replay start on was
   found count, because a superblock ahead of the writer can still hold pages
   of the pass before the replay start until it is erased, and the writer
   enters it only after that erase. Positions in the superblock of the replay
   start that the walk reaches again after a full turn of the log are taken
   as empty without a read, since that superblock is erased only after the
   replay start has left it.
   The log writer takes that position, the next page number and sequence, the
   anchor's replay start, the pair and page for its next anchor, and the bad
   dies. The block manager then takes the next superblock of its free pool as
   the dump superblock, erases it and logs ``REC_DUMP_RESERVED``. Recovery
   waits until every record numbered so far is durable and the log writer's
   ``hold_log`` is low, and then sets ``MOUNTED``. While ``hold_log`` is high
   the writer takes snapshots back to back until the replay start leaves the
   oldest log superblock, whose erase frees the log before the host gets in
   (section Log space).

A power-fail, a DRAM error or a fatal fault of another unit in steps 1 to 5
stops the mount. Recovery stops every step, waits until nothing is owed by
DRAM, the flash or the map (including the responses of replay writes), and
then sets ``STATUS.MOUNT_FAILED`` with the reason.

A power-fail or a fatal fault in step 6 stops the mount too, but the log
writer and the block manager already run and recovery cannot stop them or see
their traffic. Every stopped format or mount therefore also waits for
``nothing_owed`` from ``ppl_top`` before it reports the failure, which matters
from step 6 on. ``ppl_top`` counts the bursts on the DRAM port and the
requests that the flash scheduler has taken from every requester, less their
responses and statuses, and raises ``nothing_owed`` once both counts have been
zero, with no DRAM or flash request raised, for 64 cycles in a row. The 64
cycles cover the few cycles in which the log writer or the block manager goes
from a response to its next request, such as the erase ahead that follows the
erase of the dump superblock. A log writer stopped by its own DRAM error
issues nothing more, so the wait ends when its bursts are answered and every
operation already taken by the flash scheduler has its status. A power-fail
leaves the log writer running, and the wait ends at the first pause of 64
cycles in its work. No dump starts before ``MOUNTED``, so the scheduler holds
no erase back and the wait always ends.

A mount requested while the block is fatal fails with ``RERR_FATAL`` and
touches nothing, because the map drops the replay writes of a fatal block. A
mount requested with a power-fail latched fails with ``RERR_POWER_FAIL`` in
the same way. Taking the command clears ``STATUS.MOUNT_FAILED`` and shows
``RCV_IDLE`` for one cycle, and the failure follows in the next cycle, so
that ``IRQ_STATUS.MOUNT_FAILED`` sets again after an earlier failure.

Besides its content beats, a page costs the scan that chooses it and a few
cycles of the check, as its DRAM round trip overlaps the pages before it. The
scan reads ``2W + 2`` positions four at a time, about 30 cycles with
``W = 41``, which bounds a log of 20-record pages near 0.6 deltas per cycle.
A page with a segment also costs the copy of the segment into the map, which
waits for the older replay writes of its class to be answered, so a log in
which every short page carries a segment replays well below 0.5.

Recovery sets ``fatal`` itself in the cycle after it takes an error response
on its DRAM port, whatever step runs. An error that arrives after a format or
mount has stopped for another reason therefore still makes the block fatal,
for example a response to the map fill that comes after an anchor search that
found no anchor. The step that saw the error flags it in the same cycle, so
a running format or mount fails with ``RERR_DRAM`` rather than
``RERR_FATAL``. To keep that order, the anchor search flags an error beat as
it takes it.

Recovery writes nothing to flash before step 6, so a cut during replay leaves
the state that the next mount finds. Each mount raises the mount number, and
every page trailer carries it. A page that an earlier recovery discarded, and
that still sits in the window, is therefore either beaten by the newer page of
the same number or rejected because its mount number is below its
predecessor's. Requiring the commit page to be the last recovered page keeps
an old dump's summary from supplying counts after a later unclean stop.

A segment copy (client 3) and replay writes (client 0) use different IDs, so
recovery orders them itself. The map retires a replay when DRAM takes its
write, so recovery counts the ``replay_written`` pulses, which come in issue
order, to know which writes have landed. Segments are grouped in classes by
their number modulo 64, and recovery keeps the issue number of the newest
replay write of each class. Before it copies a segment it waits until that
write of the segment's class has its response, and it holds the records of
that segment in a side queue until every write of the copy has its response.
The valid-count scan, the close of the block table and the report of a
failed mount all wait until every replay write has its response.

GC
--

When the free superblocks fall below ``GC_WATERMARK``, ``ppl_gc`` takes the best
victim of the last complete sweep. The sweep walks the table in the background
and compares cost-benefit scores ``age × (1 − u) / 2u`` by cross
multiplication, with ``u`` the valid count over the superblock's capacity and
the age measured in records from the superblock's close to the cycle the sweep
reads its entry. Of two equal
scores the lower superblock number wins. A superblock with a valid count of
zero is never a victim, because the release rule frees it, and neither is a
full superblock (valid count equal to its capacity), because relocating it
frees nothing, or a superblock that is open, reserved, retired or excluded.

The sweep keeps up to four table reads outstanding on the block manager's
sweep port and scores each entry in a pipeline: age and capacity from the
good dies and the mode, then free units, then the benefit ``age × free``
through a pipelined multiplier, then the cross multiplication against the
best entry of one of eight lanes. When the walk ends, the lanes are reduced
to one result. Before a pass starts, the chosen superblock is read again and
must still be closed, not empty and not excluded, since the sweep result can
be one walk old. The capacity counts the good dies only, while the valid count
also holds the units written to a die before a program failure marked it bad.
Such a superblock therefore scores as fuller than it is, and one whose valid
count reaches its good-die capacity is never a victim.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Function
   * - ``ppl_gc_sweep``
     - Table walk, scores, lanes and the verify read
   * - ``ppl_gc_mul``
     - Pipelined multiplier of the scores
   * - ``ppl_gc_reads``
     - Victim page reads, GC slot map and candidates from the statuses
   * - ``ppl_gc_slots``
     - GC slot free map and reservation for whole page reads
   * - ``ppl_gc_reloc``
     - Checks, live units, program groups, remaps and the relocation count
   * - ``ppl_gc_hold``
     - Victims excluded until the commits of their tag-held slots retire

The victim's pages are read into GC slots, several dies at a time, each read
admitted. A pass reads every page of every present die, page by page, the
dies bad in the victim included. A program failure marks its die bad in the
superblock, but the units on that die's earlier pages stay valid and are
counted, and only a read of that die can relocate them. The block table keeps
one mask of bad dies, so a die that was bad before the superblock opened is
read too. It holds no unit of this use of the superblock (its pages are
erased or left from an earlier use), so its reads cost die time and GC checks
that miss. A stale unit whose LPA holds a tag counts as held behind that tag,
as on any die. Each unit with ``spare_valid`` becomes ``MOP_GC_CHECK`` with
its PPA.
A unit whose entry still holds that PPA goes to the GC stream. Each group of
up to 16 such units is admitted as a GC program before it enters the stream.
Live units that wait together leave in full groups. A group closes short
only when its last unit is the only live unit, no read or check of the pass
is in flight, and either no page of the victim is left to read or every
earlier group of the pass has been remapped, or in a dump. Waiting for those
remaps frees the GC slots that the next read needs, so the group fills
instead of being padded, and the wait never depends on an admission.
When the program succeeds, each unit becomes ``MOP_REMAP`` from the old PPA to
the new one, so a host write or trim in between wins.

A page read reserves 16 GC slots, and a live unit keeps its slot until its
program has succeeded and its remap has issued, because a failed program
places the unit again from that slot. A configuration has 32 GC slots per
die, which is two GC stripes for every die: one can be at the die while the
next is read, checked and assembled. Victim reads therefore overlap the GC
programs, and the slots do not set the relocation rate. Up to
``gc_slots / 16`` page reads are in flight, as many as two for every die, and
a read starts only when 16 slots are free beyond those already reserved. The
slot search looks at the free map of the cycle before, so a slot freed in one
cycle can be handed out from the second cycle after. The slot on offer is
always the lowest such slot. The search leaves it out, so an allocation only
has to take the search result as the next offer. Without an allocation the
offer is kept unless a slot below it was freed in the cycle before. The offer
is also held decoded in two halves of its number, which mask it out of the
search without a decoder in front of the tree.

Each unit beat of a read carries its slot's DRAM address, ``GC_BASE`` plus
4 KiB times the slot. ``ppl_gc`` adds the slot to a registered copy of
``GC_BASE``, so the base register never reaches the request port in the same
cycle. The copy is always current in a pass, because ``GC_BASE`` is locked
while the block is mounted and GC runs only mounted.

Every unit read still takes a GC check and every relocated unit a remap. Both
pass the hazard tracker and the map pipeline together with host operations,
and a pass ends only when its last remap has returned, so the next victim
waits for the drain of the last. These, rather than the slots, can then bound
the relocation rate below what the dies allow.

The slots cost DRAM at ``GC_BASE`` and on-chip state in ``ppl_gc`` and
``ppl_wbuf``, in RAM wrappers except where noted.

.. list-table::
   :header-rows: 1
   :widths: 52 16 32

   * - Item
     - Per GC slot
     - Production, 2,048 slots
   * - DRAM at ``GC_BASE``
     - 4 KiB
     - 8 MiB
   * - ``ppl_gc`` unit table (LPA and old PPA)
     - 62 bits
     - 124 Kibit
   * - ``ppl_gc`` check, live and remap queues
     - 64 bits
     - 128 Kibit
   * - ``ppl_gc`` slot map of the reads
     - 11 bits
     - 22 Kibit
   * - ``ppl_gc`` free map and read tags, in flops
     - 2.1 bits
     - 4.3 Kibit
   * - ``ppl_wbuf`` superblock and LPA of each GC unit
     - 41 bits
     - 82 Kibit
   * - ``ppl_wbuf`` unit entries, job and status of the stripe numbers
       that the GC slots add (one per 16 slots)
     - 15 bits
     - 31 Kibit
   * - On-chip in all
     - 195 bits
     - 390 Kibit

A unit whose entry holds a tag is not copied, because its slot will commit
over it. Its superblock keeps the unit in its valid count until that commit,
since the count follows the durable map. When a pass leaves such units in its
victim, ``ppl_gc`` asks ``ppl_wbuf`` to pad and issue the partial stripes of the
streams that hold those slots, and excludes the victim until the commits of
those slots have retired. A single idle partial stripe can then never keep a
victim from emptying.

An uncorrectable unit on a good die of the victim stops the pass's reads, and
the pass retires the victim with its remaining units in place. The block
manager logs ``REC_SB_RETIRED`` so that a mount finds it retired. On a die
that is bad in the victim, an uncorrectable unit is no candidate and retires
nothing, because the page of the failed program, and later pages of that die
whose programs failed too, can read back uncorrectable. A live unit on an
earlier page of such a die that reads back uncorrectable cannot be told apart
from them. It is not relocated and stays in the valid count, so the victim is
not freed, and the sweep can choose it again. Every later pass on it reads it
whole and frees nothing until the host rewrites or trims that LPA, and while
it ranks first GC frees no other superblock.

A superblock is logged closed when its last stripe is allocated, so it can
become a victim while its last programs are still at the dies. A die is
therefore bad in the victim when the verify read says so, or when the flash
scheduler reports a failure of that superblock and die (``bad_valid``) from
the verify request to the end of the pass. The report of a failed program
reaches ``ppl_gc`` long before the status of any read that its die starts
after it, so the torn page never retires the victim. A failure reported
before the verify request whose mark has not yet reached the block table is
not seen, and its page retires the victim.

While the log writer raises ``hold_relocation``, GC starts no pass and asks
for no victim read, because each read leads to remap records. Candidates
already read go on through their checks, programs and remaps.

In a dump GC starts nothing. Checks not yet issued and live units not yet in
a group are dropped with their GC slots, and the write buffer reports each GC
unit it drops (``gcx_valid``), which frees its slot. ``gc_busy``, which dump
phase 1 waits for, then counts only checks in the map, units still to be
handed to the write buffer and the remaps of GC programs that finished.

Flow control and deadlock rules
-------------------------------

* Intake holds WRITE and TRIM at the host reserve and the log reserve. GC,
  checkpoints, commits and log pages keep running, so both conditions clear.
  The host reserve clears only if the data superblocks above
  ``HOST_RESERVE`` can hold the live data in whole superblocks, an open
  superblock for each stream in use and for GC, and at least one more
  superblock for GC to gain space in. With less room GC moves data without
  freeing superblocks, and intake stays held.
* A stripe, a log page, a commit and a remap never wait for admission, so the
  debt can always fall. Only new host work, GC work and erases wait.
* Each stream owns its queue and its room for results. A blocked source of
  map operations never blocks another source.
* Completion backpressure holds only the completion port. The completion FIFO
  is reserved at intake and the release FIFO holds every slot.
* The log and dump pages have a sequencer place of their own on every die.
* A superblock is released only with no program or commit outstanding, and
  GC pads the partial stripes that hold its victim's remaining slots.
* A trim expands in admitted chunks of at most one log page of records, and a
  dump drops its remaining range, so the dump's commits are never held.
* The health test waits for the debt under a lowered ceiling but never holds a
  stripe or a log page, so the debt can always fall below it.

Errors and reset
----------------

A DRAM error response on any client sets ``fatal``. The map operation that saw
it writes nothing, emits ``SEV_ERROR`` and no delta, and releases no slot,
unless it is a dump commit, which keeps the outcome the ledger gives it.
If the error answered its own map write, it first writes back the value it
read (section Map pipeline and hazards), again except a dump commit. A
write-back answered with an error sets ``fatal`` like any other DRAM error,
but it repeats the error already seen at its entry, so it does not end a
running dump, and neither does an error answer to a dump commit, which the
dump does not need. ``ppl_dump`` therefore takes the errors of the map's ID
from ``ppl_map`` (``op_error``, one cycle after the map takes a write
response or after the operation of a read response leaves the read queue,
write-backs and dump commits left out) and every other error response at the
DRAM port.
Every later map operation except those of the dump source
is dropped with ``error`` set, so the hazard entries still free. An operation whose map write
was issued before ``fatal`` set retires by its own write response instead,
with its slot event, delta and completion as usual. Its entry has changed, and
dropping it would leave a tag in the map for a slot the write buffer never
holds. A replay retires when its write is taken, so one taken before
``fatal`` set retires normally. A replay dropped after it writes nothing, and
``ppl_map`` still gives its ``replay_written`` pulse, in a cycle with no write
response, so that recovery's count of replays issued and answered meets and
the mount can end. A slot whose commit was
dropped stays live and is written again by the dump. A log page that exceeds
the rewrite limit also sets ``fatal``.

Once ``fatal`` is high, ``ppl_jrnl`` registers it as a snapshot stop that
holds until reset, and the page scheduler attaches no further snapshot. After
a fatal error no host record reaches the log, because every later map
operation except the dump's is dropped, so the log needs no further snapshot,
and the dump does not depend on one (section Log space). A snapshot that is
already reading finishes as before. A snapshot that waits for its segment
lock when the stop arrives still takes the grant, because the hazard tracker
has no way to take back a request, and releases the lock in the cycle after,
with no read and no slot lookup. The lane of its page then writes the records
from offset 0 and clears the segment flag in the trailer and in the page
information handed on, so the replay-start tracker counts no snapshot for it.

The stop must reach a snapshot before it can read the entry that failed. The
operation that saw the error keeps its hazard entry until it retires, and it
retires only after ``fatal`` is high (``ppl_map`` asserts this for every
retire in error). The lock of its segment can be granted only after the
hazard tracker has freed that entry and let its busy flag settle. The stop
register in ``ppl_jrnl`` follows ``fatal`` by one cycle, and a snapshot acts
on the second cycle of its grant, so a grant that rises while ``fatal`` is
high is always handed back unread. ``ppl_top`` checks this with an assertion
that a lock granted while ``fatal`` is high sees no snapshot read before it
is released.

An error beat of a snapshot read travels through the snapshot's read FIFO with
its flag. The snapshot looks up no tag of it, issues no further read, drops
the beats still to come, releases the segment lock and stays failed until
reset, so no later snapshot starts. The lane that receives the flagged beat
writes nothing more of its page and never hands it to the program scheduler.
Any DRAM error of the log writer also stops the program scheduler from
picking another page, rewrite or anchor, because a page buffer written with
an error may hold wrong data. The durable sequence and the replay start
therefore stay where they were, and the dump sequencer sees the log as
stopped.

Every control flop is reset by ``rst_n``. RAM contents are not, and no RAM is
read before it has been written since reset. The block table is written by
format or mount, a ledger entry by its slot's install, and an op id table
entry by the issue of its operation. Ready outputs at the top are gated by a flop that
sets at the first clock edge after reset, so no port takes a transfer in
reset or at that edge.
