Pipal-PLP interface
===================

Pipal-PLP (top module ``ppl_top``) keeps the logical-to-physical map of an
NVMe SSD in DRAM, makes it durable through a metadata log in flash, and makes
every acknowledged write survive a power cut. Host data never passes through
the block. The NVMe layer places write data in DRAM buffer slots and sends
descriptors, the block builds flash operations whose unit entries name DRAM
addresses, and channel sequencers move the data between DRAM and flash.

The block runs on one clock (``clk``, 320 MHz) with one active-low
asynchronous reset (``rst_n``). Every multi-byte value in DRAM, in flash and on
the ports is little-endian. A packed structure is laid out with bit 0 of the
structure in bit 0 of byte 0, and its members are packed from the most
significant end in the order in which ``ppl_pkg`` declares them. All bit
ranges below follow from that rule. Reserved fields are written as zero by
the block and ignored by the block on input, except where a check is stated.

The register map is in :doc:`registers`.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 6 10 56

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 320 MHz
   * - ``rst_n``
     - in
     - 1
     - Reset, asserted asynchronously, deasserted synchronously to ``clk`` by
       the integrator
   * - ``s_cmd_tvalid``, ``s_cmd_tready``, ``s_cmd_tdata``
     - in, out, in
     - 1, 1, 128
     - Command stream, one descriptor per beat
   * - ``m_cpl_tvalid``, ``m_cpl_tready``, ``m_cpl_tdata``
     - out, in, out
     - 1, 1, 64
     - Completion stream, one host completion or slot release per beat
   * - ``m_axi_awid``, ``m_axi_awaddr``, ``m_axi_awlen``, ``m_axi_awsize``,
       ``m_axi_awburst``, ``m_axi_awvalid``, ``m_axi_awready``
     - out (ready in)
     - 4, 40, 8, 3, 2, 1, 1
     - DRAM write address channel
   * - ``m_axi_wdata``, ``m_axi_wstrb``, ``m_axi_wlast``, ``m_axi_wvalid``,
       ``m_axi_wready``
     - out (ready in)
     - 256, 32, 1, 1, 1
     - DRAM write data channel
   * - ``m_axi_bid``, ``m_axi_bresp``, ``m_axi_bvalid``, ``m_axi_bready``
     - in (ready out)
     - 4, 2, 1, 1
     - DRAM write response channel
   * - ``m_axi_arid``, ``m_axi_araddr``, ``m_axi_arlen``, ``m_axi_arsize``,
       ``m_axi_arburst``, ``m_axi_arvalid``, ``m_axi_arready``
     - out (ready in)
     - 4, 40, 8, 3, 2, 1, 1
     - DRAM read address channel
   * - ``m_axi_rid``, ``m_axi_rdata``, ``m_axi_rresp``, ``m_axi_rlast``,
       ``m_axi_rvalid``, ``m_axi_rready``
     - in (ready out)
     - 4, 256, 2, 1, 1, 1
     - DRAM read data channel
   * - ``m_fl_req_tvalid[c]``, ``m_fl_req_tready[c]``, ``m_fl_req_tdata[c]``,
       ``m_fl_req_tlast[c]``
     - out, in, out, out
     - 1, 1, 64, 1
     - Flash request stream of channel ``c`` (0 to 7)
   * - ``s_fl_sts_tvalid[c]``, ``s_fl_sts_tready[c]``, ``s_fl_sts_tdata[c]``,
       ``s_fl_sts_tlast[c]``
     - in, out, in, in
     - 1, 1, 64, 1
     - Flash status stream of channel ``c`` (0 to 7)
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``, ``apb_paddr``,
       ``apb_pwdata``, ``apb_pstrb``, ``apb_pprot``
     - in
     - 1, 1, 1, 12, 32, 4, 3
     - APB4 request
   * - ``apb_pready``, ``apb_prdata``, ``apb_pslverr``
     - out
     - 1, 32, 1
     - APB4 response
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while any enabled interrupt status bit is set
   * - ``power_fail``
     - in
     - 1
     - Power-fail comparator output, asynchronous, active high
   * - ``adc_valid``, ``adc_code``
     - in
     - 1, 12
     - Holdup voltage samples
   * - ``holdup_load_en``
     - out
     - 1
     - Enables the known load of the capacitor health test

Every stream and channel transfers a beat at a rising edge of ``clk`` at which
its valid and ready are both high. A valid output of the block is never
withdrawn and its payload never changes until the beat transfers. The block
requires the same of every valid input (``s_cmd_tvalid``, ``s_fl_sts_tvalid``,
``m_axi_bvalid``, ``m_axi_rvalid``).

Geometry
--------

Sizes come from the configuration the block was built with. The production
values are listed here. Test configurations shrink the per-die sizes, the LPA
count and the slot counts, and keep the 8 channels. The geometry registers
report the built values.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Item
     - Production value
   * - Channels, dies per channel
     - 8, 8 (64 dies, die ``d`` on channel ``d[2:0]``)
   * - Multi-plane page
     - 64 KiB, 16 units of 4 KiB
   * - Pages per block
     - 2,048 in TLC mode, 682 in SLC mode
   * - Superblocks (blocks per die)
     - 1,024
   * - LPAs (4 KiB each)
     - 1,875,000,000
   * - Write buffer slots, GC slots
     - 2,048, 2,048
   * - Map segment
     - 8,192 entries (32 KiB)
   * - Host streams
     - 4 (streams 0 to 3)
   * - Superblock 0, log superblocks
     - anchor, superblocks 1 to 12

A superblock is the block of one index on every die. A physical page address
(PPA) is 31 bits.

.. list-table:: PPA (``ppa_t``)
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Field
     - Meaning
   * - 30:21
     - ``sb``
     - Superblock
   * - 20:10
     - ``page``
     - Page in the block
   * - 9:4
     - ``die``
     - Die
   * - 3:0
     - ``unit``
     - 4 KiB unit in the multi-plane page

A map entry is 32 bits. All ones means unmapped. Bit 31 set with the slot
number in bits 10:0 and zeros in bits 30:11 is a buffer tag. Bit 31 clear
means a PPA in bits 30:0. Tags exist only in DRAM and never appear in flash.

Command port
------------

Each beat on ``s_cmd_tdata`` is one descriptor (``cmd_desc_t``). The stream has
no ``tlast`` or ``tkeep``.

.. list-table:: Command descriptor
   :header-rows: 1
   :widths: 14 16 70

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - ``opcode``
     - 1 WRITE, 2 READ, 3 TRIM
   * - 7:4
     - reserved
     -
   * - 10:8
     - ``stream``
     - WRITE: host stream, below the host stream count. Ignored otherwise
   * - 15:11
     - reserved
     -
   * - 31:16
     - ``cmd_id``
     - Returned in the completion. The block does not interpret it
   * - 62:32
     - ``lpa``
     - WRITE and READ: the LPA. TRIM: the first LPA
   * - 63
     - reserved
     -
   * - 95:64
     - ``operand``
     - WRITE: slot number. READ: destination DRAM unit address (byte
       address = operand × 4096), bits 95:92 must be zero. TRIM: LPA count
   * - 127:96
     - reserved
     -

Descriptors are taken in arrival order. Every descriptor gets exactly one host
completion. Each descriptor has the effect it would have if the descriptors
ran one at a time in arrival order. Completions may leave in a different
order.

The block takes a descriptor when it has reserved a completion entry for it.
At most 256 descriptors are outstanding (taken and not yet completed on the
completion port). ``s_cmd_tready`` also falls while a descriptor at the head of
intake waits, as described under the operations below.

Checks
~~~~~~

A descriptor is checked in the order below. The first check that fails
completes the descriptor with its status, and nothing else changes.

.. list-table::
   :header-rows: 1
   :widths: 6 58 36

   * - Order
     - Condition
     - Status
   * - 1
     - ``opcode`` is not 1, 2 or 3
     - ``ST_BAD_OPCODE``
   * - 2
     - The block is not mounted (``STATUS.MOUNTED`` is 0)
     - ``ST_NOT_MOUNTED``
   * - 3
     - A dump has started (power-fail latched or shutdown requested)
     - ``ST_POWER_FAIL``
   * - 4
     - The block is fatal (``STATUS.FATAL``)
     - ``ST_FATAL``
   * - 5
     - ``lpa`` is not below the LPA count, or for TRIM ``lpa + operand``,
       computed without overflow, exceeds the LPA count
     - ``ST_LPA_RANGE``
   * - 6
     - WRITE with ``stream`` not below the host stream count, TRIM with
       ``operand`` zero, or READ with ``operand[31:28]`` not zero
     - ``ST_BAD_FIELD``
   * - 7
     - WRITE with ``operand`` not below the slot count, or naming a slot that
       the host does not own
     - ``ST_BAD_SLOT``

Slot ownership
~~~~~~~~~~~~~~

After reset the host owns every slot. A WRITE takes its slot from the host
when it is admitted, and the slot returns to the host when its release beat
transfers on the completion port. The check of every descriptor sees the
take of every earlier WRITE. A WRITE that completes with any status other
than ``ST_OK`` before admission leaves its slot with the host and produces no
release. A WRITE that was admitted and then completes with ``ST_FATAL`` keeps
its slot in the block until reset.

The NVMe layer must not change the data of a slot it does not own. The block
never writes slot data.

WRITE
~~~~~

The NVMe layer fills the slot, then sends WRITE. The block asks for energy
admission, installs a buffer tag for the slot in the map, and completes the
WRITE with ``ST_OK`` once the tag is in DRAM. From admission on, the block
will make the write durable. The slot is later programmed to flash with other
slots of its stream and released. The release beat for the slot never
transfers before the WRITE's own completion.

WRITE and TRIM wait at the head of intake while the free superblocks
(``FREE_SB``) are at or below ``HOST_RESERVE``, while the free log pages
(``LOG_FREE``) are at or below ``LOG_RESERVE``, or while they are fewer than
the pages a dump could still need plus three (``STATUS.HOLD_LOG`` shows both
log conditions). In the first round of snapshots after a format, until every
segment has one, the first limit is ``LOG_RESERVE`` plus the number of
segments without a snapshot. The second limit depends on the pages in flight
in the log writer. It lies between 8 and 24 free pages in the test
configuration and between 10 and 26 in production, so intake is always held
below 8 (or 10) free pages and never held by it at 24 (or 26) or more. READ is not held, but a
WRITE or TRIM waiting there holds every later descriptor behind it. While the
first limit holds intake, snapshots are taken back to back, so the wait lasts
at most one round of snapshots (one per segment), a summary and the erases of
the log superblocks that they free.

READ
~~~~

READ is admitted, then looks up its LPA.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Entry found
     - Completion
   * - Unmapped
     - ``ST_OK`` with ``unmapped`` set. The destination is not written
   * - Buffer tag of slot S
     - ``ST_OK`` with ``buffer_hit`` set and ``slot`` = S. The data is in
       slot S, which keeps its content until the host has taken it back
       through a release beat, and that release never transfers before this
       completion
   * - PPA
     - One flash read of one unit into the destination. ``ST_OK`` when it
       succeeds, ``ST_MEDIA_ERROR`` when the read status is not OK or the unit
       is uncorrectable or erased

TRIM
~~~~

TRIM unmaps ``operand`` LPAs from ``lpa`` on. The block expands it in chunks
of at most ``TRIM_CHUNK`` LPAs (never more than 4,092). Each chunk is
admitted on its own and then issues one map operation per LPA. Only one trim
expands at a time, so a TRIM that arrives while another is expanding waits at
the head of intake. The part of the range not yet issued stays locked.
Descriptors whose LPA lies outside it go ahead, and a READ or WRITE inside it
waits at the head of intake until the expansion has passed its LPA. The TRIM
completes with ``ST_OK`` after the map operations of its last chunk have
retired.

Completion port
---------------

Each beat on ``m_cpl_tdata`` is a ``cpl_t``.

.. list-table:: Completion
   :header-rows: 1
   :widths: 14 16 70

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - ``kind``
     - 0 host completion, 1 slot release
   * - 3:2
     - reserved
     -
   * - 7:4
     - ``status``
     - Host completion status, zero in a release
   * - 8
     - ``buffer_hit``
     - READ found a buffer tag, data is in ``slot``
   * - 9
     - ``unmapped``
     - READ found the LPA unmapped
   * - 15:10
     - reserved
     -
   * - 31:16
     - ``cmd_id``
     - The descriptor's ``cmd_id``, zero in a release
   * - 42:32
     - ``slot``
     - Buffer hit: the slot holding the data. Release: the released slot.
       Zero otherwise
   * - 63:43
     - reserved
     -

Host completions and slot releases wait in separate queues inside the block
and share the port in round-robin order. Only ``m_cpl_tready`` holds them
back. A low ``m_cpl_tready`` never stalls the map, the write buffer or any
flash work, and the release queue holds a release for every slot, so no
release is ever dropped.

Status codes
------------

.. list-table::
   :header-rows: 1
   :widths: 6 20 74

   * - Code
     - Name
     - Returned when
   * - 0
     - ``ST_OK``
     - The descriptor succeeded
   * - 1
     - ``ST_BAD_OPCODE``
     - Check 1 failed. Nothing changed
   * - 2
     - ``ST_LPA_RANGE``
     - Check 5 failed. Nothing changed
   * - 3
     - ``ST_BAD_SLOT``
     - Check 7 failed. Nothing changed
   * - 4
     - ``ST_BAD_FIELD``
     - Check 6 failed. Nothing changed
   * - 5
     - ``ST_NOT_MOUNTED``
     - Check 2 failed. Nothing changed
   * - 6
     - ``ST_POWER_FAIL``
     - A dump started before the descriptor was admitted (nothing changed),
       or a TRIM was cut short by a dump (the LPAs of its admitted chunks are
       unmapped, the rest are unchanged)
   * - 7
     - ``ST_MEDIA_ERROR``
     - READ whose flash read failed. Nothing changed
   * - 8
     - ``ST_FATAL``
     - The block was fatal at check 4, or the descriptor's own map operation
       saw a DRAM error or was dropped after one (see `Errors`_). The slot of
       such a WRITE is never programmed, and its LPA keeps its earlier
       content

Codes 9 to 15 are never returned.

DRAM port
---------

The DRAM port is an AXI4 master with a 256-bit data bus and 40-bit
addresses. It carries no lock, cache, protection, QoS, region or user
signals. The block has four DRAM clients, each with its own ID.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - ID
     - Client
     - Traffic
   * - 0
     - Map pipeline
     - Single-beat reads and writes of map entries
   * - 1
     - Log writer
     - Log page assembly in the log page buffers, segment snapshot reads of
       the map
   * - 3
     - Recovery
     - Map fill, staging page reads, segment copies into the map, map scan

IDs 2 and 4 to 15 are never used. The block summary is written by the log
writer and read back by recovery, on their own IDs. The block follows these
rules on every burst:

* The burst type is INCR and the size is 32 bytes (``awsize`` and ``arsize``
  are 5).
* A burst is 1 to 16 beats long, starts on a 32-byte boundary and never
  crosses a 4 KiB boundary.
* Write strobes are all ones, except a map entry write, which sets the four
  strobe bits of its entry only.
* Write data beats follow the order of their write addresses. A data beat may
  be presented before its address, as AXI4 allows.

The block relies on the AXI4 ordering rules for one ID: read data and write
responses of one ID return in issue order, and writes of one ID reach memory
in issue order. It never relies on order between IDs, and it issues a read of
an address only after the write response of every earlier write it made to
that address. The one exception is a map entry: the 32-byte beat that holds
an entry may be read while a strobed write to another entry of the same beat
is outstanding, and the bytes of that other entry are not used. Any number of bursts may be outstanding. The block may hold
``m_axi_bready`` and ``m_axi_rready`` low.

The block uses six DRAM regions, each set by a base register. The regions
must not overlap.

.. list-table::
   :header-rows: 1
   :widths: 16 28 56

   * - Region
     - Size
     - Content
   * - ``MAP_BASE``
     - 4 bytes per LPA
     - Entry of LPA ``l`` at ``MAP_BASE + 4·l``
   * - ``SLOT_BASE``
     - 4 KiB per slot
     - Slot ``s`` at ``SLOT_BASE + 4096·s``. Written by the NVMe layer, read
       by the sequencers
   * - ``GC_BASE``
     - 4 KiB per GC slot
     - GC slot ``g`` at ``GC_BASE + 4096·g``. Written and read by the
       sequencers
   * - ``LOG_BASE``
     - 2 MiB
     - 16 log page buffers of 64 KiB, buffer ``b`` at ``LOG_BASE + 65536·b``,
       and the anchor unit of 4 KiB at ``LOG_BASE + 16·65536``. The rest is
       not used
   * - ``STAGE_BASE``
     - 2 MiB
     - 32 recovery staging pages of 64 KiB
   * - ``PAD_ADDR``
     - 4 KiB
     - Zeros, written by firmware before format or mount. Pads partial
       stripes and anchor pages

The block reads the map, the log page buffers and the staging pages, and
writes the map, the log page buffers and nothing else. It never reads or
writes ``SLOT_BASE``, ``GC_BASE`` or ``PAD_ADDR``.

A response other than OKAY (SLVERR, DECERR, or EXOKAY, which the block never
asks for) on any R or B beat makes the block fatal. Every beat of a burst is
still accepted. See `Errors`_.

Flash channels
--------------

Each of the 8 channels has one request stream and one status stream, both 64
bits wide. Die ``d`` is on channel ``d[2:0]``. Every beat of a request or
status is one packed structure, and ``tlast`` marks the last beat of a
request or status. Beats of two requests, or of two statuses, on one channel
never interleave.

Requests
~~~~~~~~

A request is a header beat followed by ``unit_count`` unit beats.

.. list-table:: Request header (``fl_req_hdr_t``)
   :header-rows: 1
   :widths: 14 16 70

   * - Bits
     - Field
     - Meaning
   * - 2:0
     - ``op``
     - 0 read, 1 TLC program, 2 SLC program, 3 erase
   * - 3
     - ``slc``
     - 1 for an SLC program, 0 for every other operation
   * - 9:4
     - ``die``
     - Die, on this channel
   * - 19:10
     - ``block``
     - Block (the superblock index)
   * - 30:20
     - ``page``
     - Page in the block. Zero for an erase
   * - 31
     - reserved
     -
   * - 47:32
     - ``op_id``
     - Operation id, returned in the status
   * - 52:48
     - ``unit_count``
     - Unit beats that follow: 16 for a program, 1 to 16 for a read, 0 for
       an erase
   * - 63:53
     - reserved
     -

.. list-table:: Request unit entry (``fl_req_unit_t``)
   :header-rows: 1
   :widths: 14 16 70

   * - Bits
     - Field
     - Meaning
   * - 27:0
     - ``addr``
     - DRAM unit address (byte address = ``addr`` × 4096). Program: the
       source of the unit. Read: the destination
   * - 31:28
     - ``unit``
     - Unit in the multi-plane page
   * - 62:32
     - ``spare_lpa``
     - Program: the LPA stored in the unit's spare area. Zero for a read
   * - 63
     - ``spare_valid``
     - Program: the unit holds host or GC data for ``spare_lpa``. Zero for
       padding, log pages and anchors, and for a read

A program names all 16 units in order 0 to 15. A read names the units it
wants in rising unit order. The mode of a block is set by the first program
after its erase, and the sequencer reads a block in that mode.

The block never has more than three operations outstanding on one die
(issued and status not yet received), and op ids are unique among all
outstanding operations. The sequencer must accept a request for a die with
fewer than three outstanding operations without waiting for another die, and
must execute the operations of one die in the order of their requests. It
reads program data from DRAM after taking the request, and the block keeps
that data unchanged until the status arrives. For a read it must have written
every unit to DRAM, visibly to later DRAM reads, before it sends the status.

Statuses
~~~~~~~~

A status is a header beat, followed for a read by one unit beat per unit
requested, in the same order.

.. list-table:: Status header (``fl_sts_hdr_t``)
   :header-rows: 1
   :widths: 14 16 70

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - ``op_id``
     - Operation id of the request
   * - 17:16
     - ``result``
     - 0 OK, 1 program or erase failed, 2 read uncorrectable in at least one
       unit
   * - 18
     - ``erased``
     - Read: every unit read was erased
   * - 23:19
     - ``unit_count``
     - Unit beats that follow, equal to the request's for a read, 0 otherwise
   * - 63:24
     - reserved
     -

.. list-table:: Status unit entry (``fl_sts_unit_t``)
   :header-rows: 1
   :widths: 14 16 70

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - ``unit``
     - Unit in the multi-plane page
   * - 4
     - ``uncorrectable``
     - The unit's data could not be corrected
   * - 5
     - ``erased``
     - The unit was never programmed since its erase
   * - 36:6
     - ``spare_lpa``
     - LPA from the unit's spare area
   * - 37
     - ``spare_valid``
     - Spare-area valid flag as programmed
   * - 63:38
     - reserved
     -

The sequencer returns exactly one status per request. Statuses of one die
come in request order, and statuses of different dies and channels may come
in any order. The block routes a status by its op id and drops a status whose
op id is not outstanding. The status streams of the 8 channels are accepted
independently. When several arrive together the block takes them in
round-robin order, and ``s_fl_sts_tready`` of a channel is never low for
longer than it takes to route one status of every other channel.

APB and interrupt
-----------------

The APB4 port has a 12-bit byte address and 32-bit registers at word
addresses. Every transfer has exactly one wait state: ``apb_pready`` is low in
the first cycle of the access phase and high in the second. A read returns the
value that the register holds in the first cycle of its access phase.
``apb_pprot`` is ignored. ``apb_pslverr`` is set with ``apb_pready`` when the
transfer is refused, and a refused write changes nothing. A transfer is
refused when:

* the address is not mapped or not a multiple of 4,
* a write has ``apb_pstrb`` other than ``4'b1111``,
* a write targets a read-only register or a locked register,
* a write to ``CTRL`` asks for a command that is not allowed in the current
  state, or sets more than one command bit.

A write takes effect at the clock edge that completes the transfer, and every
unit sees the new value from the next cycle. Every writable register is one
32-bit word or is locked while the block is in use, so no unit ever sees half
of a write. ``irq`` is registered and is high while
``IRQ_STATUS & IRQ_ENABLE`` is not zero.

Power-fail, ADC and holdup load
-------------------------------

``power_fail`` is asynchronous. It passes a two-stage synchronizer and then a
filter that requires ``POWER_FAIL_FILTER`` consecutive high samples (a value
of 0 acts as 1). The filtered event sets ``STATUS.PF_LATCHED``, which stays set
until reset. A pulse shorter than ``POWER_FAIL_FILTER - 1`` clock periods never
latches, and a level held for ``POWER_FAIL_FILTER + 3`` periods always does.
If the block is mounted and no dump has started, the latch starts the dump.
While unmounted, it stops a format or mount in progress and refuses later
format and mount commands.

``adc_code`` is taken at every rising edge at which ``adc_valid`` is high. The
stream has no ready and samples may arrive in any cycle. A code is read as
``floor(V / LSB)`` of the holdup voltage ``V``.

``holdup_load_en`` is high only while the health test times the discharge. It
falls in the cycle after the test ends or aborts, no later than two cycles
after ``PF_LATCHED`` rises, and it is low in reset.

Energy
------

Estimate
~~~~~~~~

The estimator turns ADC codes into the usable holdup energy. Samples are
grouped into windows of ``ADC_WINDOW`` samples (0 acts as 1). The code used is
the minimum of the last complete window and of the samples of the current
window so far, so a falling voltage lowers the code with the next sample.
After reset the code is 0 until the first window completes.

The estimate is in units of 2\ :sup:`-40` J, 48 bits wide::

    E = floor(CAP × ADC_LSB² × (code² − VMIN²) / 2^57)   if code > VMIN
    E = 0                                                 otherwise

``CAP`` is the capacitance in farads as Q0.32 (farads × 2\ :sup:`32`),
``ADC_LSB`` is the ADC step in volts as Q0.32, and ``VMIN`` is the lowest usable
voltage as an ADC code. The formula is ½·C·(V² − Vmin²) with every rounding
downward. A result that does not fit 48 bits reads as all ones, which is
below the exact value. ``ESTIMATE`` shows E no more than 8 cycles after the
sample and 9 cycles after the register write that changed it. Over every code the estimate is
never above the exact value of the formula and within 0.25% of it.

Debt and admission
~~~~~~~~~~~~~~~~~~

The dump debt (``DEBT``, also 2\ :sup:`-40` J) is the energy of everything a
dump would still have to do. It is built from the cost registers, which are in
units of 2\ :sup:`-32` J and enter the debt multiplied by 256. Let
``STRIPE = max(COST_TLC_PROG, COST_SLC_PROG)`` and ``RPP = 4092`` records per
log page. Then::

    DEBT = 256 × ( COST_FIXED
                 + 2 × STRIPE + COST_LOG_PAGE
                 + N_tlc × COST_TLC_PROG + N_slc × COST_SLC_PROG
                 + N_read × COST_READ + N_erase × COST_ERASE
                 + N_log × COST_LOG_PAGE
                 + Σ over streams s of ceil(B_s / 16) × STRIPE
                 + C × STRIPE
                 + ceil(R / RPP) × COST_LOG_PAGE )

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Term
     - Counts
   * - ``COST_FIXED``
     - The block summary, the commit record, one retry of each, and static
       power over the longest dump
   * - ``2 × STRIPE + COST_LOG_PAGE``
     - One retry each for the programs of dump phases 1 and 2 and for the log
       pages of phase 3
   * - ``N_tlc``, ``N_slc``
     - TLC and SLC data programs handed to the flash scheduler whose status has
       not returned, and admitted GC programs not yet handed over
   * - ``N_read``
     - Admitted host and GC reads whose flash status has not returned. A host
       read leaves the count when its lookup finds no PPA
   * - ``N_erase``
     - Admitted die erases whose status has not returned
   * - ``N_log``
     - Log, summary, commit and anchor pages handed to the flash scheduler
       whose status has not returned
   * - ``B_s``
     - Admitted writes of stream ``s`` whose slot is neither in a closed
       stripe nor dropped as superseded, plus units returned to the stream by
       a failed program
   * - ``C``
     - Stripes of host and dump streams that the write buffer has closed
       (full, padded or closed by a dump) and not yet handed to the flash
       scheduler
   * - ``R``
     - Records staged and not yet in a page handed to the flash scheduler,
       plus expected records: one per admitted write not yet committed or
       dropped, one per LPA of an admitted trim chunk whose map operation has
       not retired, and one per unit of an admitted GC program not yet
       remapped

A write is charged its share of the dearer of an SLC and a TLC stripe, rounded
up to whole stripes per stream. Closing a stripe moves its live units out of
``B_s`` and adds one to ``C``. A full stripe always takes ``ceil(B_s / 16)``
down by one, so its close costs nothing, but a padded stripe raises the debt
by ``STRIPE`` unless ``ceil(B_s / 16)`` falls with it.
Handing a closed stripe to the flash scheduler moves it from ``C`` to the
program counts and never raises the debt. Stripes are therefore handed over
without admission, and so are log pages, summary, commit and anchor pages,
commits and remaps. Only these steps raise the debt and pass admission:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Step
     - Cost
   * - Host write
     - Increase of ``ceil(B_s / 16)`` times ``STRIPE``, plus increase of
       ``ceil(R / RPP)`` times ``COST_LOG_PAGE``, for one more write and one
       more record. Often zero
   * - Trim chunk
     - Increase of ``ceil(R / RPP)`` times ``COST_LOG_PAGE`` for the chunk's
       LPA count
   * - Host read
     - ``COST_READ``
   * - GC read
     - ``COST_READ``
   * - GC program
     - ``COST_TLC_PROG`` plus the increase of ``ceil(R / RPP)`` times
       ``COST_LOG_PAGE`` for 16 records
   * - Erase of one die's block
     - ``COST_ERASE``
   * - Stripe close
     - ``STRIPE``, unless ``ceil(B_s / 16)`` falls with the close

The admission ceiling is ``floor(ESTIMATE × HEADROOM / 2^16)``, or during a
health test the smaller of that and ``E_low − 256 × HT_MARGIN`` (zero if
negative), where ``E_low`` is the estimate formula at code
``HT_THRESH_LOW``. A step is granted in a cycle only if
``DEBT + 256 × cost ≤ ceiling``, and an erase only if
``DEBT + 256 × (cost + ERASE_MARGIN) ≤ ceiling``. This holds for every step
but a stripe close, including a host write whose cost is zero. A close that
costs nothing is granted whatever the debt, and during a dump every close is
granted at once. The write buffer closes a partial stripe in a dump only when
every admitted write and every returned unit of its stream has reached the
stripe, so ``ceil(B_s / 16)`` falls with the close. The exception is a write
whose map operation was dropped after a fatal error, which stays in ``B_s``
although it never reaches a stripe. At most
one step is granted per cycle, and its cost enters the debt in the cycle of
the decision, so every comparison sees every earlier grant. A close that can
be granted goes first, and requests from intake, GC and the block manager are
served round robin. A request waits until it is granted, and
``CNT_ADMIT_HELD`` counts the requests of intake, GC and the block manager
that were not granted at their first decision.

Requests are registered where they enter ``ppl_nrg`` and grants leave it from
a register. A request raised in cycle t is first decided in cycle t+1, and a
grant decided in cycle d is the grant pulse of cycle d+1, so the earliest
grant comes two cycles after the request rises. Because a request stays
raised until its pulse, the request seen in the two cycles after a decision
is still the decided one, and one requester is granted at most once in three
cycles. When a dump or a fatal error withdraws a request in the cycle of its
pulse, nothing transfers, and the step leaves the debt again as an event.

A new value of a register that enters the ceiling or a cost takes effect before
any later grant. A write that changes ``CAP``, ``ADC_LSB``, ``VMIN``,
``HEADROOM``, ``ERASE_MARGIN``, ``HT_THRESH_LOW``, ``HT_MARGIN`` or a cost
register holds admission for 24 cycles while the new value passes through the
estimate and the ceiling. If the APB transfer of the write completes in cycle
T, no step is granted in cycles T+3 to T+26. A grant in cycle T+1 or T+2 may
still use the old value, and every grant from T+27 on is checked against the
new one. A health test that ends with a result holds admission in the same way:
if ``CAP`` takes the result in cycle X, no step is granted in cycles X to X+25.
A write of the value that the register already holds starts no hold. The hold
applies to the requests of intake, GC and the block manager and to a stripe
close that raises the debt outside a dump. It changes no count and lowers no
debt. A close that costs nothing, every close during a dump and every step that
passes no admission go ahead while it lasts. A request that the hold keeps from
its first decision counts in ``CNT_ADMIT_HELD``.

The cost registers are upper bounds set by firmware and are locked while
mounted, so a cost leaves the debt exactly as it entered. The sum is kept
without overflow, and ``DEBT`` saturates at all ones. It shows the debt two
cycles after the grants and events it holds. A program failure
can raise the debt without admission (its units return to the buffered
term). ``STATUS.ENERGY_LOW`` is set from the cycle after ``ESTIMATE < DEBT``
holds until the cycle after it no longer holds, its interrupt fires on the
rising edge, and every admission waits while it is set. The energy granted to a
dump is the estimate at the moment ``PF_LATCHED`` sets.

Health test
~~~~~~~~~~~

``CTRL.HT_START`` measures the capacitance. The test runs in four steps.

1. The admission ceiling is lowered as above, and the test waits until
   ``DEBT`` is at or below it, so write load cannot make it abort.
2. ``holdup_load_en`` rises. If the first sample after that is already at or
   below ``HT_THRESH_HIGH``, the test aborts.
3. The test counts clock cycles from the first sample at or below
   ``HT_THRESH_HIGH`` to the first sample at or below ``HT_THRESH_LOW``, and
   subtracts the longest gap between two consecutive samples in that interval.
   The result is ``HT_CYCLES``. ``holdup_load_en`` then falls.
4. The capacitance is computed by an iterative divider and rounded down::

       HT_CAP_MEASURED = floor(HT_LOAD_CURRENT × HT_CYCLES × 2^16 /
                               ((HT_THRESH_HIGH − HT_THRESH_LOW) × ADC_LSB))

``HT_LOAD_CURRENT`` is the load current times the clock period in units of
2\ :sup:`-48` C (1 A at 320 MHz is 879,609). Firmware must program a value
that is not above the true load current. A code at or below a threshold ``t``
means the voltage has fallen below ``(t + 1) × ADC_LSB``, so the voltage falls
by exactly ``(HT_THRESH_HIGH − HT_THRESH_LOW) × ADC_LSB`` between the two
crossings. The counted interval less the longest sample gap is never longer
than the time between them, so the result is never high. On
success ``CAP`` takes the measured value. The test aborts, leaving ``CAP``
unchanged and turning the load off, when a dump starts, when ``ESTIMATE`` falls
below ``DEBT + 256 × HT_MARGIN`` while the load is on, or when ``HT_TIMEOUT``
cycles pass after the start. ``HT_STATUS`` gives the outcome and
``IRQ_STATUS.HT_DONE`` is set either way.

Persistent formats
------------------

The block writes three kinds of page to flash, each 64 KiB and programmed in
SLC mode: log pages (including summary and commit pages) in the log
superblocks, anchors in superblock 0, and data stripes of 16 units. A data
unit carries its LPA in its spare area only.

Records
~~~~~~~

A record is 16 bytes. Every record has a 64-bit sequence number, given in
arrival order at the log writer and starting at 1 after format. A record
stores only the low 16 bits of it, since a record's sequence is the page's
``first_seq`` plus its index in the page.

.. list-table:: Map delta record (``rec_delta_t``)
   :header-rows: 1
   :widths: 12 12 16 60

   * - Bytes
     - Bits
     - Field
     - Meaning
   * - 0
     - 7:0
     - ``rtype``
     - 1
   * - 1
     - 15:8
     - ``reason``
     - 0 commit, 1 trim, 2 GC remap, 3 dump commit
   * - 2..5
     - 47:16
     - ``lpa``
     - LPA, bit 31 zero
   * - 6..9
     - 79:48
     - ``old_entry``
     - Durable value before the change (PPA or unmapped)
   * - 10..13
     - 111:80
     - ``new_entry``
     - Value after the change (PPA or unmapped)
   * - 14..15
     - 127:112
     - ``seq_low``
     - Bits 15:0 of the record's sequence

A delta never holds a tag. For a buffered LPA the old value is the durable
value the slot replaced.

.. list-table:: Block event record (``rec_block_t``)
   :header-rows: 1
   :widths: 12 12 16 60

   * - Bytes
     - Bits
     - Field
     - Meaning
   * - 0
     - 7:0
     - ``rtype``
     - Event type, below
   * - 1..2
     - 23:8
     - ``sb``
     - Superblock
   * - 3
     - 31:24
     - ``die``
     - Die, for a die marked bad. Zero otherwise
   * - 4
     - 39:32
     - ``stream``
     - Stream, for a superblock opened (0 to 3 host, 6 GC, 7 dump). Zero
       otherwise
   * - 5
     - 47:40
     - ``mode``
     - Superblock opened: 0 TLC, 1 SLC. Zero otherwise
   * - 6..9
     - 79:48
     - ``count``
     - Superblock erased: its erase count after the erase. Zero otherwise
   * - 10..13
     - 111:80
     - reserved
     -
   * - 14..15
     - 127:112
     - ``seq_low``
     - Bits 15:0 of the record's sequence

.. list-table:: Record types
   :header-rows: 1
   :widths: 10 24 66

   * - ``rtype``
     - Name
     - Meaning
   * - 0
     - ``REC_PAD``
     - Unused space, all 16 bytes zero. Never counted in ``record_count``
   * - 1
     - ``REC_MAP_DELTA``
     - Map delta
   * - 2
     - ``REC_SB_OPEN``
     - Superblock opened with a stream and a mode
   * - 3
     - ``REC_SB_ERASED``
     - Superblock erased on every good die, with its erase count
   * - 4
     - ``REC_DIE_BAD``
     - Die marked bad in a superblock, for good
   * - 5
     - ``REC_DUMP_RESERVED``
     - Superblock reserved, erased, as the dump superblock
   * - 6
     - ``REC_SB_RETIRED``
     - Superblock retired for good after an uncorrectable GC read, with its
       remaining units in place

Log pages
~~~~~~~~~

A log page holds an optional map segment at offset 0, records after it, and a
64-byte trailer in bytes 65,472 to 65,535. With a segment the records start at
byte ``4 × segment entries`` (32,768 in production) and at most
``(65472 − 4 × segment entries) / 16`` fit (2,044 in production). Without one
they start at byte 0 and at most 4,092 fit. The space between the last record
and the trailer is zero. A segment holds the entries of LPAs
``segment × segment entries`` onward, 4 bytes each, with tags replaced by the
durable value of their slot. Entries past the last LPA are unmapped.

.. list-table:: Page trailer (``page_trailer_t``), offsets within the trailer
   :header-rows: 1
   :widths: 12 14 18 56

   * - Bytes
     - Bits
     - Field
     - Meaning
   * - 0..3
     - 31:0
     - ``magic``
     - 0x474C5050
   * - 4
     - 39:32
     - ``ptype``
     - 1 log, 2 summary, 3 commit
   * - 5
     - 47:40
     - ``flags``
     - Bit 0 the page holds a segment, bit 1 the last page of a dump (set on
       commit pages). Other bits zero
   * - 6..7
     - 63:48
     - ``version``
     - 1
   * - 8..11
     - 95:64
     - ``mount``
     - Mount number in effect when the page was first written, kept by a rewrite
   * - 12..15
     - 127:96
     - ``page_no``
     - Page number, consecutive over every page of the log
   * - 16..23
     - 191:128
     - ``first_seq``
     - Sequence of the first record of the page, or the next sequence when
       the page has none
   * - 24..25
     - 207:192
     - ``record_count``
     - Records in the page
   * - 26..27
     - 223:208
     - reserved
     -
   * - 28..31
     - 255:224
     - ``segment``
     - Segment number, when flag bit 0 is set. Zero otherwise
   * - 32..39
     - 319:256
     - ``snapshot_seq``
     - Sequence at the snapshot. The segment reflects every record below it
   * - 40..59
     - 479:320
     - reserved
     -
   * - 60..63
     - 511:480
     - ``crc``
     - CRC-32C of page bytes 0 to 65,531

The CRC is CRC-32C (Castagnoli, polynomial 0x1EDC6F41, reflected input and
output, initial value and final xor 0xFFFFFFFF) over page bytes 0 to 65,531,
stored little-endian in bytes 65,532 to 65,535. The CRC of the ASCII string
``123456789`` is 0xE3069283.

Summary and commit pages are log pages. They take the next page number, carry
no records (``record_count`` zero) and no segment.

A summary page holds one 16-byte entry per superblock, entry ``i`` at offset
``16·i``, and zeros after the last one. Its states, modes, bad dies and erase
counts reflect every record with a sequence below its ``first_seq``, and so do
the valid counts of a summary that a dump writes. Outside a dump the valid
counts may include or miss deltas numbered while the summary is exported, and
recovery takes valid counts only from a dump's summary (:doc:`design`,
section Recovery).

.. list-table:: Summary entry (``summary_entry_t``)
   :header-rows: 1
   :widths: 16 18 66

   * - Bits
     - Field
     - Meaning
   * - 21:0
     - ``valid_count``
     - Units of the durable map in the superblock, counted when the entry is
       exported
   * - 30:22
     - reserved
     -
   * - 50:31
     - ``erase_count``
     - Erases through the block manager since format. The format's own erases
       of superblock 0 and the log superblocks are not counted
   * - 53:51
     - ``stream``
     - Stream of an open or closed data superblock
   * - 54
     - ``slc``
     - Superblock written in SLC mode
   * - 57:55
     - ``state``
     - 0 free, 1 erasing, 2 erased, 3 open, 4 closed, 5 releasing, 6 reserved,
       7 retired
   * - 63:58
     - reserved
     -
   * - 127:64
     - ``bad_dies``
     - Bit ``d`` set when die ``d`` is bad in the superblock

A commit page holds the commit record (``commit_rec_t``) in bytes 0 to 31 and
zeros up to the trailer, whose flag bit 1 is set. It is the last page a dump
writes.

.. list-table:: Commit record
   :header-rows: 1
   :widths: 12 12 20 56

   * - Bytes
     - Bits
     - Field
     - Meaning
   * - 0..3
     - 31:0
     - reserved
     -
   * - 4..7
     - 63:32
     - ``dump_no``
     - Mount number in effect during the dump
   * - 8..15
     - 127:64
     - ``last_seq``
     - Sequence of the last record made durable by the dump
   * - 16
     - 135:128
     - ``summary_written``
     - 1 if this dump wrote a block summary, 0 if it skipped it
   * - 17
     - 143:136
     - ``reason``
     - 1 power-fail, 2 shutdown
   * - 18..19
     - 159:144
     - ``dump_sb``
     - Dump superblock used
   * - 20..23
     - 191:160
     - ``summary_page_no``
     - Page number of this dump's summary. Zero when none was written
   * - 24..31
     - 255:192
     - reserved
     -

Log positions
~~~~~~~~~~~~~

Log pages are written at positions taken in this order: log superblocks in
rising order, within each the SLC pages in rising order, within each page the
dies in rising order, skipping dies marked bad in that superblock. After the
last log superblock the order wraps. Consecutive positions are on different
channels.

Recovery counts positions with the bad-die masks of the anchor it starts
from. A die that is marked bad in a log superblock after the writer entered it
(a failed log page, for example) is not in those masks, so recovery still
reads it in every row of that superblock. Pages written on that die in earlier
rows are found, and in the later rows, which the writer skipped, recovery sees
one empty position per row. The page window steps over it, and the gaps never
add up, because the window is placed again at every page it accepts.

Anchors
~~~~~~~

An anchor page holds the anchor (``anchor_t``) in bytes 0 to 63. Bytes 64
onward hold two sets of bad-die masks, each with one 64-bit mask per log
superblock in log superblock order and followed by the CRC-32C of its mask
bytes. With ``L`` log superblocks the walk masks take bytes 64 to
``63 + 8L`` and their CRC the next 4 bytes, and the known-bad masks take the
``8L`` bytes after that, followed by their CRC. The rest of the page is zero.
The page is written in SLC mode to superblock 0, at the same page of two dies
(a mirror pair), and recovery reads only its first unit.

Recovery takes the log position order from the walk masks (section Log
positions). The walk mask of a log superblock names the dies that were bad
when its last erase completed, or when the writer entered it after that
erase. A die marked bad while the writer is inside that superblock enters its
walk mask only when the superblock is erased again, since the pages already
written on that die in earlier rows still belong to the log.

The known-bad masks name every die the log writer knew to be bad when it
wrote the anchor, including dies that failed a log page in the current pass.
The records of such a failure can be lost with the pages after it, so the
writer writes a new anchor whenever a die is added to these masks, and a
mount continues the log skipping them as well as the dies of the walk masks
and of the replayed records and summaries.

.. list-table:: Anchor
   :header-rows: 1
   :widths: 12 12 18 58

   * - Bytes
     - Bits
     - Field
     - Meaning
   * - 0..3
     - 31:0
     - ``magic``
     - 0x474C5050
   * - 4
     - 39:32
     - ``ptype``
     - 4
   * - 5
     - 47:40
     - ``flags``
     - Zero
   * - 6..7
     - 63:48
     - ``version``
     - 1
   * - 8..15
     - 127:64
     - ``anchor_no``
     - Rises by one with every anchor. The highest valid one is the newest
   * - 16..19
     - 159:128
     - ``mount``
     - Mount number in effect when it was written
   * - 20..23
     - 191:160
     - ``start_page_no``
     - Page number of the replay start
   * - 24..31
     - 255:192
     - ``start_seq``
     - Sequence of the first record at the replay start
   * - 32..33
     - 271:256
     - ``start_sb``
     - Log superblock of the replay start
   * - 34..35
     - 287:272
     - ``start_page``
     - SLC page of the replay start
   * - 36..37
     - 303:288
     - ``start_die``
     - Die of the replay start
   * - 38..39
     - 319:304
     - ``log_sb_first``
     - First log superblock
   * - 40..41
     - 335:320
     - ``log_sb_count``
     - Number of log superblocks
   * - 42..43
     - 351:336
     - ``dump_sb``
     - Dump superblock reserved when the anchor was written
   * - 44..59
     - 479:352
     - reserved
     -
   * - 60..63
     - 511:480
     - ``crc``
     - CRC-32C of anchor bytes 0 to 59, as defined above

Format, mount and dump
----------------------

Format
~~~~~~

``CTRL.FORMAT`` creates an empty volume. It fills the map region with
unmapped entries, erases superblock 0, the log superblocks and one dump
superblock on every die (a failed erase marks that die bad in that
superblock), writes the first anchor, a summary page and a
``REC_DUMP_RESERVED`` record, and waits until they are durable. The summary is
the block table as it is exported. Superblock 0 and the log superblocks are
reserved with erase count 0, the dump superblock is reserved with erase count
1, the next free superblock, which the block manager has started to erase
ahead, is erasing (state 1), and every other superblock is free with erase
count 0. The mount number after format is 1, the first page number 0 and the
first sequence 1. Free superblocks are erased when they are first needed. On
success ``STATUS.MOUNTED`` sets. A format that fails sets ``STATUS.MOUNT_FAILED``
with the reason in ``RCV_STATUS``. A fatal fault or a power-fail during a
format ends it with ``MOUNT_FAILED`` once nothing is owed by DRAM or flash
(section `Errors`_), and a format requested while the block is fatal fails at
once with error 7 and touches nothing.

Mount
~~~~~

``CTRL.MOUNT`` recovers the last durable state and then sets
``STATUS.MOUNTED``, only while ``STATUS.HOLD_LOG`` is low. A mount that finds
the free log pages at ``LOG_RESERVE`` first takes snapshots until the oldest
log superblock can be erased, and ``LOG_RESERVE`` at its reset value covers
two stops in a row before ``MOUNTED`` (:doc:`design`, section Log space).
Recovery writes nothing to flash until replay has ended,
so a cut during replay leaves the same state for the next mount. Every
acknowledged write that was durable at the cut reads back its content, and
every LPA holds an acknowledged version no older than its last durable one.
The new mount number is one more than the highest mount
number recovery saw. The rules that choose the recovered log are given in
:doc:`design`, section Recovery. A mount that fails sets
``STATUS.MOUNT_FAILED`` with the reason in ``RCV_STATUS``. Until replay has
ended it changes nothing in flash. A fatal fault (``STATUS.FATAL``) or a
power-fail during a mount ends it with ``STATUS.MOUNT_FAILED`` once nothing
is owed by DRAM or flash (section `Errors`_), and a mount requested while the
block is fatal fails at once with error 7 and touches nothing. Both failures
set ``IRQ_STATUS.MOUNT_FAILED``, also when ``STATUS.MOUNT_FAILED`` was already
set. A power-fail in the last step, after the
log has started again, can leave the new dump superblock erased and its
reservation record written, which the next mount replays like any other
record.

Dump
~~~~

A dump starts when ``PF_LATCHED`` sets while mounted, or on ``CTRL.SHUTDOWN``.
From that cycle:

* every descriptor not yet admitted completes with ``ST_POWER_FAIL``, and
  every later descriptor is taken and completes with ``ST_POWER_FAIL``,
* admitted writes and reads complete normally,
* a trim finishes its admitted chunk, drops the rest of its range and
  completes with ``ST_POWER_FAIL``,
* no GC relocation, snapshot or erase starts, and the health test aborts.

The dump then runs five phases, each after the previous one has finished.

1. Flash programs and reads already handed to the flash scheduler finish, and
   their commits are logged.
2. Every acknowledged slot not yet durable is programmed in SLC stripes into
   the dump superblock and committed. Programs that fail, including those
   already queued to a die that failed, are placed again (section `Errors`_).
3. All staged records are written as log pages.
4. The block summary is written if ``ESTIMATE`` is still at least ``DEBT`` when
   the phase starts. Otherwise it is skipped.
5. The commit page is written last.

Phase 1 does not wait for GC page reads. A GC read admitted before the dump
can still reach its die in a later phase, and its data is dropped. Its cost is
in the debt at the cut.

From the first cycle of the dump no erase reaches a channel. An erase still
queued in the flash scheduler, or handed to it later, waits there until reset,
and so does any later operation on its die and block. Its cost stays in
``DEBT`` until reset. An erase already at a sequencer finishes on its own, and
phase 1 does not wait for it, because an erase has nothing to commit and the
dump's programs on its die run after it in request order.

``DUMP_STATUS`` follows the phases, and at the end ``STATUS.DUMP_DONE`` and
``IRQ_STATUS.DUMP_DONE`` set. The block then waits for reset and keeps
completing descriptors with ``ST_POWER_FAIL``.

Errors
------

A descriptor that fails a check completes with its status and changes
nothing. A failed host read completes with ``ST_MEDIA_ERROR``. Flash program
and erase failures are handled inside the block, which marks the die bad in
that superblock and writes the data again elsewhere. Programs already queued
to that die in that superblock are still issued. Each of them that fails is
placed again in the same way, and one that succeeds is committed there. In a
dump every retry beyond the first of its phase uses energy that the debt does
not reserve. Failures are visible only in the counters.

A DRAM response other than OKAY is fatal. ``STATUS.FATAL`` and
``IRQ_STATUS.FATAL`` set, and the fatal state is cleared only by reset.
``STATUS.FATAL`` is set two cycles after the cycle in which the beat is taken
at the port, and ``IRQ_STATUS.FATAL`` one cycle later. When earlier responses
wait ahead of the beat in the block, or the client holds back its read data
(recovery does while its page check or valid-count scan is busy),
``STATUS.FATAL`` is set instead in the cycle after the one in which the client
takes the beat. For recovery this holds in every step of a format or mount,
also once the format or mount has stopped for another reason. A format or mount that is
still running then ends with ``MOUNT_FAILED`` when nothing is owed by DRAM or
flash, with ``RCV_STATUS`` error 2 unless another reason stopped it first.
Nothing is owed once every DRAM burst and every flash operation that the block
has issued has its response, and the block has raised no new DRAM or flash
request for 64 cycles. Once the log has started again in a format or in the
last step of a mount, this includes the log pages, anchors and erases of the
log writer and the block manager. When no new request is raised,
``MOUNT_FAILED`` sets about 70 cycles after the last response. No fixed bound
in cycles is given, because the wait includes the flash operations in
progress, erases among them, and a power-fail leaves the log writer running.
The map operation that saw the error writes nothing, commits nothing and
releases no slot, unless it is a dump commit, and every later map operation is
dropped except those of a dump. An operation whose map write was already
issued when the error arrived is not dropped. It completes by its own write
response, because its entry has changed. When the error answers the map write
of an operation other than a dump commit, DRAM may or may not have taken that
write. The block then writes the value that the operation
read back to the same entry, with the same beat address and strobe on the
map's ID, and issues this write-back at most 4 times. The operation completes
once a write-back is answered OKAY, or once the fourth write-back is answered
with an error, and in both cases it is dropped. No later operation of the LPA,
and no snapshot of its segment, reads the entry before that. If the fourth
write-back is refused, the entry's value is unknown. No snapshot reads it,
because snapshots stop at the first fatal error. Once ``STATUS.FATAL`` is
set, whatever its cause, the block starts no further snapshot until reset.
A snapshot that is waiting for its segment lock releases the lock without
reading the map, and the log page it was attached to is written without a
segment. A snapshot that was already reading the map when the error arrived
completes as usual. No snapshot reads the segment of the operation that saw
the error after the error, because that operation holds the segment until it
completes, which is after the fatal state is set. The log itself keeps running. A WRITE
or TRIM that passed its checks before the fatal error and waits at intake
while the log is short then waits for the dump and completes with
``ST_POWER_FAIL``, because the snapshots that would free log space no longer
run. It completes with ``ST_FATAL`` instead if log space returns before the
dump starts, which a snapshot that was already reading or a summary can
bring about.
The block stops acknowledging writes. Descriptors in flight whose map
operation is dropped, and every later descriptor, complete with ``ST_FATAL``.
Reads whose flash read was already issued complete normally. The block then
waits for firmware to request a shutdown. The dump that follows runs all five
phases and writes every acknowledged slot that is not durable to the dump
superblock, including slots whose commit was dropped. A dump commit does not
depend on DRAM, because the map is discarded at the cut and recovery rebuilds
it from flash. It is decided by the write buffer's record of the slot. The
slot is committed, and its delta logged, unless a later WRITE or TRIM of the
LPA whose map operation completed has superseded it. This holds whatever the
entry holds, for example the tag of a WRITE that completed with ``ST_FATAL``
after DRAM took its map write and refused the write-backs, and whatever DRAM
answers to the dump commit's own map read and write. An error answer to
either still makes the block fatal, but no write-back follows it. A slot
whose commit was dropped is therefore committed once more, by the dump, and
never more than twice. The first DRAM error that a dump meets, when none
came before it, leaves the dump running. A second DRAM error ends it without
a commit page (``DUMP_STATUS.PHASE`` = 7). Two kinds of error response are
not counted and never end the dump: one to a write-back, because it repeats
the error already seen at that entry, and one to the map read or write of a
dump commit.

A DRAM error on an access of the log writer itself (a snapshot read of the
map or a write to a log page buffer) stops the log instead. No log page or
anchor is handed to the flash scheduler after it, the page that a failed
snapshot attaches to is never completed, and no page after it becomes
durable. A dump then ends at once without a commit page
(``DUMP_STATUS.PHASE`` = 7), and the next mount recovers the log as it was
durable before the error. A log page that fails more than the rewrite limit
(3 in production) times in a row is also fatal, and no later log page is
written. Anchors that are due are still written, so the dies that failed
reach the known-bad masks (section Anchors). The block also becomes fatal when
superblock 0 has no pair of good dies left for an anchor. ``CTRL.SHUTDOWN``
and a power-fail are still accepted after any of these faults. The dump then
runs no phase, ``DUMP_STATUS.PHASE`` goes to 7 in its first cycle and no
commit page is written, so acknowledged writes that were not durable at the
fault are lost.

Reset
-----

``rst_n`` resets the one clock domain of the block, and every control register
of every unit. ``rst_n`` must be low at one rising edge of ``clk`` at least.
While ``rst_n`` is low every ready and valid output is low,
``irq`` and ``holdup_load_en`` are low, and no port takes a transfer. Let E0 be
the first rising edge of ``clk`` at which ``rst_n`` is high. No transfer
completes at E0. ``s_cmd_tready``, ``s_fl_sts_tready``, ``m_axi_bready`` and
``m_axi_rready`` are high in the cycle after E0, so the first transfer on any
port completes at the next edge, E1. An APB transfer may have
its setup phase in the cycle after E0, and then completes at the third edge
after E0 because of its wait state.

After reset every unit is unmounted, every register holds its reset value, the
host owns every slot and ``STATUS.PF_LATCHED`` is clear. DRAM is not cleared.

``rst_n`` can be asserted alone while the DRAM controller and the channel
sequencers keep running. The block forgets every operation it issued before
reset, drops every status it is still owed, and drops any later status whose
op id is not outstanding. Op ids and AXI IDs are reused at once after reset,
so a late status or response could be taken for a new one. The integrator
must therefore reset or quiesce the AXI slave and every sequencer together
with ``rst_n``, so that no status, read data or write response of an earlier
operation arrives after E0.

A reset without a completed dump is an unclean stop. Writes that were
acknowledged but not yet durable are lost, so firmware must request a shutdown
and wait for ``STATUS.DUMP_DONE`` before a planned reset. The next mount
recovers the last durable state.

Where requests meet
-------------------

The table gives the outcome wherever two requests can meet on one LPA, slot,
segment, superblock, die or queue. "Earlier" and "later" refer to command
arrival order for host descriptors.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Requests
     - Outcome
   * - WRITE then WRITE, one LPA
     - The later data wins. The earlier slot is superseded. It is dropped
       without a program if still queued, or its commit misses, and it is
       released either way. The later slot inherits the earlier one's durable
       old value
   * - WRITE then READ, one LPA
     - The READ returns the WRITE's data, as a buffer hit or from flash
   * - READ then WRITE, one LPA
     - The READ returns the earlier content, even when its completion leaves
       after the WRITE's
   * - WRITE then TRIM, one LPA
     - The LPA reads unmapped. The slot is superseded and released, and the
       log records its durable old value changing to unmapped
   * - TRIM then WRITE or READ, one LPA
     - The WRITE installs, or the READ looks up, only after the trim's map
       operation for that LPA has retired
   * - Read hit, then a rewrite of the same LPA
     - The hit pins its slot until the hit completion has transferred. The
       slot is released only after that, and its data is unchanged until the
       host reuses it
   * - Commit of slot S, rewrite of its LPA by slot T
     - The commit finds T's tag and misses. Nothing is written, no delta is
       logged, and S is released. T commits later against S's old value
   * - Commit and TRIM, one LPA
     - Either order leaves the LPA unmapped. A commit after the trim misses
   * - Two commits, one LPA
     - Only the commit of the slot whose tag the map holds hits. Their order
       is free
   * - GC remap or GC check, host WRITE or TRIM, one LPA
     - The host wins. A remap that does not find the old PPA changes nothing,
       and the GC copy is abandoned
   * - Segment snapshot, installs, commits, trims and remaps in its segment
     - The snapshot waits until no map operation in the segment is in flight,
       then later operations in the segment wait until the segment has been
       read. Tags are written as their slot's durable value, and their later
       commits are logged after the snapshot sequence
   * - Trim range, commands inside and outside it
     - Commands outside go ahead. A READ or WRITE inside waits at the head of
       intake until the expansion passes its LPA and then sees it unmapped.
       Commits and GC operations inside wait the same way
   * - Slot release, pin
     - A slot is released only with no pins and no queue, stripe or pending
       commit referring to it
   * - WRITE naming a slot not yet released
     - ``ST_BAD_SLOT``. Nothing changes
   * - Release beat of slot S, WRITE naming S
     - The host owns S from the edge at which the release transfers. A WRITE
       sent after it is checked against the new ownership
   * - Erase, later program or read of the same die and block
     - They run in queue order, after the erase
   * - Log page, other operations on a die
     - Log and dump pages are picked first and have a sequencer place of
       their own on every die, so they wait for at most two operations
       already at the sequencer
   * - Superblock closing, its last stripes still to commit
     - The superblock counts programs and commits outstanding against it. Its
       empty test and release sequence are taken only when that count is zero
   * - Release sequence, durable sequence
     - An empty superblock is released when ``DURABLE_SEQ`` reaches its release
       sequence, never earlier
   * - GC relocation from a superblock, the superblock emptied
     - The relocation counts in the superblock's pending count from its GC
       check until its remap retires, hit or miss. The superblock takes its
       release sequence only after that
   * - Host read that looked up a PPA, erase of that superblock
     - The erase is queued only after every such read has been queued to its
       die, so the read runs first and returns the content it looked up
   * - Power-fail, descriptor waiting for admission
     - ``ST_POWER_FAIL``. Nothing changes
   * - Power-fail, long trim
     - The admitted chunk finishes, the rest of the range is dropped, and the
       TRIM completes with ``ST_POWER_FAIL``. The dump's commits are never
       held by the range
   * - Power-fail, admitted writes
     - They complete with ``ST_OK`` and the dump makes them durable
   * - Power-fail, health test
     - The load turns off and the test aborts. The dump runs
   * - Power-fail, format or mount
     - The format or mount stops. Nothing newer becomes durable
   * - Completion backpressure, slot releases
     - Releases and host completions share the port. Only ``m_cpl_tready``
       holds them, and no internal stall does
   * - Admission requests in one cycle
     - One is granted per cycle, round robin, and each comparison includes
       every earlier grant
   * - Statuses on several channels in one cycle
     - Each channel is taken in turn. The outcome does not depend on the
       order
   * - Program failure, units of its stripe
     - The units go back to the head of their stream queue and are programmed
       again elsewhere. Their slots are never released in between
   * - APB write, unit reading the register
     - The unit sees the new value from the cycle after the transfer
