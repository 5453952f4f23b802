Pipal-PLP registers
===================

The register port is APB4 with a 12-bit byte address and 32-bit registers on
word addresses. Every transfer takes one wait state. Bits not listed in a
register read as zero and ignore writes.

Access types:

* RO: read only. A write gets PSLVERR.
* RW: read and write.
* W1C: read, and writing 1 to a bit clears it.
* WO: write only, reads as zero.

A register marked "mounted" in the lock column is locked while any of
``STATUS.MOUNTED``, ``STATUS.FORMATTING`` and ``STATUS.MOUNTING`` is set. A write
to it then gets PSLVERR and changes nothing. PSLVERR is also returned for an
address that is not listed, an address that is not a multiple of 4, and a
write whose ``apb_pstrb`` is not all ones.

Values wider than 32 bits are split into ``_LO`` and ``_HI`` registers. For
``ESTIMATE``, ``DEBT``, ``CEILING`` and ``DURABLE_SEQ``, reading ``_LO`` latches
the whole value, and ``_HI`` returns the upper bits of that latched value, so
an ``_LO`` read followed by an ``_HI`` read gives one consistent value. Each of
these four has its own latch, which resets to zero. The base registers are
read directly.

Identification and geometry
---------------------------

The geometry registers hold the sizes the block was built with. The reset
values listed are those of the production configuration.

.. list-table::
   :header-rows: 1
   :widths: 9 22 7 12 9 41

   * - Offset
     - Name
     - Access
     - Reset
     - Lock
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x50504C50
     -
     - Block identifier
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     -
     - Register map version
   * - 0x008
     - ``GEO_DIES``
     - RO
     - 0x03040808
     -
     - Channels, dies and streams
   * - 0x00C
     - ``GEO_PAGES``
     - RO
     - 0x02AA0800
     -
     - Pages per block
   * - 0x010
     - ``GEO_SUPERBLOCKS``
     - RO
     - 0x0C010400
     -
     - Superblocks and log superblocks
   * - 0x014
     - ``GEO_LPAS``
     - RO
     - 0x6FC23AC0
     -
     - LPA count
   * - 0x018
     - ``GEO_SLOTS``
     - RO
     - 0x08000800
     -
     - Buffer and GC slots
   * - 0x01C
     - ``GEO_MAP``
     - RO
     - 0x10402000
     -
     - Map segment and queue sizes

.. list-table:: VERSION
   :header-rows: 1
   :widths: 12 26 62

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - ``MINOR``
     - Minor version, 0
   * - 31:16
     - ``MAJOR``
     - Major version, 1

.. list-table:: GEO_DIES
   :header-rows: 1
   :widths: 12 26 62

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - ``CHANNELS``
     - Channels
   * - 15:8
     - ``DIES_PER_CHANNEL``
     - Dies per channel
   * - 23:16
     - ``HOST_STREAMS``
     - Host streams
   * - 31:24
     - ``REWRITE_LIMIT``
     - Log page rewrites allowed in a row

.. list-table:: GEO_PAGES
   :header-rows: 1
   :widths: 12 26 62

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - ``TLC_PAGES``
     - Pages per block in TLC mode
   * - 31:16
     - ``SLC_PAGES``
     - Pages per block in SLC mode

.. list-table:: GEO_SUPERBLOCKS
   :header-rows: 1
   :widths: 12 26 62

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - ``SUPERBLOCKS``
     - Superblocks
   * - 23:16
     - ``LOG_SB_FIRST``
     - First log superblock
   * - 31:24
     - ``LOG_SB_COUNT``
     - Log superblocks

.. list-table:: GEO_SLOTS
   :header-rows: 1
   :widths: 12 26 62

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - ``SLOTS``
     - Write buffer slots
   * - 31:16
     - ``GC_SLOTS``
     - GC slots

.. list-table:: GEO_MAP
   :header-rows: 1
   :widths: 12 26 62

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - ``SEGMENT_ENTRIES``
     - Entries per map segment
   * - 23:16
     - ``MAP_INFLIGHT``
     - Map operations in flight
   * - 31:24
     - ``FOP_QUEUE_DEPTH``
     - Flash queue depth per die

Control and status
------------------

``CTRL`` starts commands. A command that is not allowed in the current state,
or a write that sets more than one bit, gets PSLVERR and does nothing. A write
of zero does nothing. ``FORMAT`` and ``MOUNT`` are accepted while ``FATAL``
is set, and then fail at once with ``RCV_STATUS.ERROR`` 7 and touch nothing.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Command
     - Allowed when
   * - ``FORMAT``, ``MOUNT``
     - ``MOUNTED``, ``FORMATTING``, ``MOUNTING`` and ``PF_LATCHED`` are all 0
   * - ``SHUTDOWN``
     - ``MOUNTED`` is 1 and ``DUMP_ACTIVE`` and ``DUMP_DONE`` are 0
   * - ``HT_START``
     - ``MOUNTED`` is 1, ``DUMP_ACTIVE``, ``DUMP_DONE``, ``HT_BUSY`` and
       ``FATAL`` are 0, and ``HT_THRESH_HIGH`` is above ``HT_THRESH_LOW``

``STATUS`` bits 10 and 11 follow their comparisons from reset, which the reset
values of the registers compared make true. ``ENERGY_LOW`` is 0 in reset and
sets at E4 (:doc:`interface`, section Reset), once the debt of the reset costs
reaches the comparison, so reads that complete at E5 or earlier return
0x00000C00, and later ones return 0x00000E00 until firmware programs the
energy registers. The rise of these bits after reset sets ``ENERGY_LOW`` and
``INTAKE_HELD`` in ``IRQ_STATUS``.

``IRQ_STATUS`` bits are set by events and cleared by writing 1. An event in
the same cycle as the clearing write leaves the bit set.

.. list-table::
   :header-rows: 1
   :widths: 9 22 7 12 9 41

   * - Offset
     - Name
     - Access
     - Reset
     - Lock
     - Description
   * - 0x040
     - ``CTRL``
     - WO
     - 0x00000000
     -
     - Commands, read as zero
   * - 0x044
     - ``STATUS``
     - RO
     - 0x00000C00
     -
     - Block state
   * - 0x048
     - ``IRQ_STATUS``
     - W1C
     - 0x00000000
     -
     - Interrupt events, set on the event
   * - 0x04C
     - ``IRQ_ENABLE``
     - RW
     - 0x00000000
     -
     - Interrupt enables, one per IRQ_STATUS bit
   * - 0x050
     - ``POWER_FAIL_FILTER``
     - RW
     - 0x00000010
     -
     - Consecutive synchronized high samples that latch power-fail, 0 acts as 1 (``CYCLES``, bits 15:0)

.. list-table:: CTRL
   :header-rows: 1
   :widths: 12 26 62

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``FORMAT``
     - Format the volume
   * - 1
     - ``MOUNT``
     - Mount the volume
   * - 2
     - ``SHUTDOWN``
     - Run a dump and stop
   * - 3
     - ``HT_START``
     - Start a capacitor health test

.. list-table:: STATUS
   :header-rows: 1
   :widths: 12 26 62

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``MOUNTED``
     - Format or mount completed. Cleared only by reset
   * - 1
     - ``FORMATTING``
     - Format in progress
   * - 2
     - ``MOUNTING``
     - Mount in progress
   * - 3
     - ``MOUNT_FAILED``
     - The last format or mount failed
   * - 4
     - ``DUMP_ACTIVE``
     - Dump in progress
   * - 5
     - ``DUMP_DONE``
     - Dump ended
   * - 6
     - ``FATAL``
     - DRAM error, log rewrite limit exceeded, or no pair of good dies left
       in superblock 0 for an anchor
   * - 7
     - ``PF_LATCHED``
     - Power-fail latched
   * - 8
     - ``HT_BUSY``
     - Health test in progress
   * - 9
     - ``ENERGY_LOW``
     - ESTIMATE is below DEBT
   * - 10
     - ``HOLD_BLK``
     - FREE_SB at or below HOST_RESERVE
   * - 11
     - ``HOLD_LOG``
     - LOG_FREE at or below LOG_RESERVE (plus, in the first round after
       format, the segments without a snapshot), or below the pages a dump
       could still need plus three
   * - 12
     - ``GC_ACTIVE``
     - GC pass in progress

.. list-table:: IRQ_STATUS
   :header-rows: 1
   :widths: 12 26 62

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``MOUNT_DONE``
     - Format or mount completed
   * - 1
     - ``MOUNT_FAILED``
     - Format or mount failed
   * - 2
     - ``DUMP_DONE``
     - Dump ended
   * - 3
     - ``FATAL``
     - Block became fatal
   * - 4
     - ``POWER_FAIL``
     - Power-fail latched
   * - 5
     - ``ENERGY_LOW``
     - ESTIMATE fell below DEBT
   * - 6
     - ``HT_DONE``
     - Health test ended or aborted
   * - 7
     - ``INTAKE_HELD``
     - HOLD_BLK or HOLD_LOG rose

.. list-table:: IRQ_ENABLE
   :header-rows: 1
   :widths: 12 26 62

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``MOUNT_DONE``
     - Format or mount completed
   * - 1
     - ``MOUNT_FAILED``
     - Format or mount failed
   * - 2
     - ``DUMP_DONE``
     - Dump ended
   * - 3
     - ``FATAL``
     - Block became fatal
   * - 4
     - ``POWER_FAIL``
     - Power-fail latched
   * - 5
     - ``ENERGY_LOW``
     - ESTIMATE fell below DEBT
   * - 6
     - ``HT_DONE``
     - Health test ended or aborted
   * - 7
     - ``INTAKE_HELD``
     - HOLD_BLK or HOLD_LOG rose

DRAM regions
------------

Each base is a 40-bit byte address split over a pair of registers. The
regions and their sizes are given in :doc:`interface`, section DRAM port.

.. list-table::
   :header-rows: 1
   :widths: 9 22 7 12 9 41

   * - Offset
     - Name
     - Access
     - Reset
     - Lock
     - Description
   * - 0x080
     - ``MAP_BASE_LO``
     - RW
     - 0x00000000
     - mounted
     - Map region, address bits 31:12 (``ADDR``, bits 31:12)
   * - 0x084
     - ``MAP_BASE_HI``
     - RW
     - 0x00000000
     - mounted
     - Map region, address bits 39:32 (``ADDR``, bits 7:0)
   * - 0x088
     - ``SLOT_BASE_LO``
     - RW
     - 0x00000000
     - mounted
     - Write buffer slots, address bits 31:12 (``ADDR``, bits 31:12)
   * - 0x08C
     - ``SLOT_BASE_HI``
     - RW
     - 0x00000000
     - mounted
     - Write buffer slots, address bits 39:32 (``ADDR``, bits 7:0)
   * - 0x090
     - ``GC_BASE_LO``
     - RW
     - 0x00000000
     - mounted
     - GC slots, address bits 31:12 (``ADDR``, bits 31:12)
   * - 0x094
     - ``GC_BASE_HI``
     - RW
     - 0x00000000
     - mounted
     - GC slots, address bits 39:32 (``ADDR``, bits 7:0)
   * - 0x098
     - ``LOG_BASE_LO``
     - RW
     - 0x00000000
     - mounted
     - Log page buffers, address bits 31:12 (``ADDR``, bits 31:12)
   * - 0x09C
     - ``LOG_BASE_HI``
     - RW
     - 0x00000000
     - mounted
     - Log page buffers, address bits 39:32 (``ADDR``, bits 7:0)
   * - 0x0A0
     - ``STAGE_BASE_LO``
     - RW
     - 0x00000000
     - mounted
     - Recovery staging, address bits 31:12 (``ADDR``, bits 31:12)
   * - 0x0A4
     - ``STAGE_BASE_HI``
     - RW
     - 0x00000000
     - mounted
     - Recovery staging, address bits 39:32 (``ADDR``, bits 7:0)
   * - 0x0A8
     - ``PAD_ADDR_LO``
     - RW
     - 0x00000000
     - mounted
     - Zero unit for padding, address bits 31:12 (``ADDR``, bits 31:12)
   * - 0x0AC
     - ``PAD_ADDR_HI``
     - RW
     - 0x00000000
     - mounted
     - Zero unit for padding, address bits 39:32 (``ADDR``, bits 7:0)

Energy
------

Energy registers written by firmware are in units of 2\ :sup:`-32` J. The
estimate, the debt and the ceiling are in units of 2\ :sup:`-40` J. Their use
is defined in :doc:`interface`, section Energy. The cost registers reset to all
ones, so nothing is admitted until firmware has set them. With En the n-th
rising edge of ``clk`` after E0 (:doc:`interface`, section Reset), ``DEBT`` is
zero until E3, holds 256 × 2 × 0xFFFFFFFF from E3 for one cycle, and shows the debt of the
reset costs, 256 × 4 × 0xFFFFFFFF (0x3FFFFFFFC00), from E4. A write that changes
``CAP``, ``ADC_LSB``, ``VMIN``, ``HEADROOM``, ``ERASE_MARGIN``, a cost register,
``HT_THRESH_LOW`` or ``HT_MARGIN`` holds admission for the time that
:doc:`interface`, section Debt and admission, gives.

.. list-table::
   :header-rows: 1
   :widths: 9 22 7 12 9 41

   * - Offset
     - Name
     - Access
     - Reset
     - Lock
     - Description
   * - 0x100
     - ``CAP``
     - RW
     - 0x00000000
     -
     - Holdup capacitance, farads Q0.32. A successful health test writes it
   * - 0x104
     - ``ADC_LSB``
     - RW
     - 0x00000000
     -
     - ADC step, volts Q0.32
   * - 0x108
     - ``VMIN``
     - RW
     - 0x00000000
     -
     - Lowest usable voltage as an ADC code (``CODE``, bits 11:0)
   * - 0x10C
     - ``ADC_WINDOW``
     - RW
     - 0x00000010
     -
     - Samples per estimator window, 0 acts as 1 (``SAMPLES``, bits 15:0)
   * - 0x110
     - ``HEADROOM``
     - RW
     - 0x00000000
     -
     - Fraction of the estimate that admission may commit, Q0.16 (``FRACTION``, bits 15:0)
   * - 0x114
     - ``ERASE_MARGIN``
     - RW
     - 0x00000000
     -
     - Extra energy an erase must leave free, 2^-32 J
   * - 0x118
     - ``ADC_CODE``
     - RO
     - 0x00000000
     -
     - ADC codes
   * - 0x120
     - ``ESTIMATE_LO``
     - RO
     - 0x00000000
     -
     - Usable energy estimate, 2^-40 J, bits 31:0. Reading it latches the upper bits
   * - 0x124
     - ``ESTIMATE_HI``
     - RO
     - 0x00000000
     -
     - Usable energy estimate, 2^-40 J, bits 47:32 as latched (``VALUE``, bits 15:0)
   * - 0x128
     - ``DEBT_LO``
     - RO
     - 0x00000000
     -
     - Dump debt, 2^-40 J, saturating, bits 31:0. Reading it latches the upper bits
   * - 0x12C
     - ``DEBT_HI``
     - RO
     - 0x00000000
     -
     - Dump debt, 2^-40 J, saturating, bits 47:32 as latched (``VALUE``, bits 15:0)
   * - 0x130
     - ``CEILING_LO``
     - RO
     - 0x00000000
     -
     - Admission ceiling, 2^-40 J, bits 31:0. Reading it latches the upper bits
   * - 0x134
     - ``CEILING_HI``
     - RO
     - 0x00000000
     -
     - Admission ceiling, 2^-40 J, bits 47:32 as latched (``VALUE``, bits 15:0)
   * - 0x140
     - ``COST_TLC_PROG``
     - RW
     - 0xFFFFFFFF
     - mounted
     - TLC program of one multi-plane page, 2^-32 J
   * - 0x144
     - ``COST_SLC_PROG``
     - RW
     - 0xFFFFFFFF
     - mounted
     - SLC program of one multi-plane page, 2^-32 J
   * - 0x148
     - ``COST_READ``
     - RW
     - 0xFFFFFFFF
     - mounted
     - Read of up to one multi-plane page, 2^-32 J
   * - 0x14C
     - ``COST_ERASE``
     - RW
     - 0xFFFFFFFF
     - mounted
     - Erase of one block on one die, 2^-32 J
   * - 0x150
     - ``COST_LOG_PAGE``
     - RW
     - 0xFFFFFFFF
     - mounted
     - Log, summary, commit or anchor page program, 2^-32 J
   * - 0x154
     - ``COST_FIXED``
     - RW
     - 0xFFFFFFFF
     - mounted
     - Summary, commit record, their retries and static power of a dump, 2^-32 J

.. list-table:: ADC_CODE
   :header-rows: 1
   :widths: 12 26 62

   * - Bits
     - Field
     - Meaning
   * - 11:0
     - ``LAST``
     - Last sample
   * - 27:16
     - ``CODE``
     - Code used by the estimator

Health test
-----------

The test sequence and the formula for ``HT_CAP_MEASURED`` are in
:doc:`interface`, section Health test.

.. list-table::
   :header-rows: 1
   :widths: 9 22 7 12 9 41

   * - Offset
     - Name
     - Access
     - Reset
     - Lock
     - Description
   * - 0x180
     - ``HT_THRESH_HIGH``
     - RW
     - 0x00000000
     -
     - Upper threshold, ADC code (``CODE``, bits 11:0)
   * - 0x184
     - ``HT_THRESH_LOW``
     - RW
     - 0x00000000
     -
     - Lower threshold, ADC code (``CODE``, bits 11:0)
   * - 0x188
     - ``HT_LOAD_CURRENT``
     - RW
     - 0x00000000
     -
     - Load current times the clock period, 2^-48 C
   * - 0x18C
     - ``HT_MARGIN``
     - RW
     - 0x00000000
     -
     - Energy margin of the test, 2^-32 J
   * - 0x190
     - ``HT_TIMEOUT``
     - RW
     - 0xFFFFFFFF
     -
     - Cycles from the start after which the test aborts
   * - 0x194
     - ``HT_STATUS``
     - RO
     - 0x00000000
     -
     - Health test state and outcome
   * - 0x198
     - ``HT_CAP_MEASURED``
     - RO
     - 0x00000000
     -
     - Last measured capacitance, farads Q0.32
   * - 0x19C
     - ``HT_CYCLES``
     - RO
     - 0x00000000
     -
     - Last timed fall in cycles, less the longest sample gap

.. list-table:: HT_STATUS
   :header-rows: 1
   :widths: 12 26 62

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``BUSY``
     - Test in progress
   * - 1
     - ``DONE``
     - The last test produced HT_CAP_MEASURED
   * - 2
     - ``ABORTED``
     - The last test aborted
   * - 6:4
     - ``PHASE``
     - 0 idle, 1 waiting for the debt, 2 load on, 3 timing, 4 dividing
   * - 11:8
     - ``REASON``
     - Abort reason: 1 dump started, 2 estimate within HT_MARGIN of the debt, 3 timeout, 4 started at or below HT_THRESH_HIGH

Log, flow control and recovery
------------------------------

``DURABLE_SEQ`` is the sequence of the last record of the longest run of log
pages, in page number order from the replay start, whose programs have all
succeeded. It is zero until the first record is durable. A superblock released
at sequence ``s`` is freed once ``DURABLE_SEQ`` is at least ``s``.

The reset value of ``LOG_RESERVE`` is the log-space bound of the
configuration. The table gives the production value, 0x0000AD5D (44,381),
and the test configuration resets to 0x0000003E (62). The bound is derived
in the design document, section Log space. It is also the largest value that
firmware may set, because the longest snapshot interval and the length of an
intake hold are derived from it. The block accepts any value, and one near the
size of the log holds WRITE and TRIM for good.

.. list-table::
   :header-rows: 1
   :widths: 9 22 7 12 9 41

   * - Offset
     - Name
     - Access
     - Reset
     - Lock
     - Description
   * - 0x200
     - ``SNAP_INTERVAL``
     - RW
     - 0x00000400
     -
     - Records staged between segment snapshot starts. 0 acts as 1, and
       values above the longest interval that the log holds act as that
       interval (39,897 in the test configuration, 3,698 in production)
   * - 0x204
     - ``TRIM_CHUNK``
     - RW
     - 0x00000FFC
     -
     - Largest trim chunk in LPAs. 0 and values above 4092 act as 4092 (``LPAS``, bits 12:0)
   * - 0x208
     - ``IDLE_TIMEOUT``
     - RW
     - 0x00007D00
     -
     - Cycles a partial stripe may wait before it is padded, 0 never pads
   * - 0x20C
     - ``HOST_RESERVE``
     - RW
     - 0x00000004
     -
     - Free superblocks at which WRITE and TRIM are held (``SUPERBLOCKS``, bits 15:0)
   * - 0x210
     - ``GC_WATERMARK``
     - RW
     - 0x00000008
     -
     - Free superblocks below which GC runs (``SUPERBLOCKS``, bits 15:0)
   * - 0x214
     - ``LOG_RESERVE``
     - RW
     - 0x0000AD5D
     -
     - Free log pages at which WRITE and TRIM are held (``PAGES``, bits 23:0)
   * - 0x218
     - ``FREE_SB``
     - RO
     - 0x00000000
     -
     - Free and erased data superblocks (``SUPERBLOCKS``, bits 15:0)
   * - 0x21C
     - ``LOG_FREE``
     - RO
     - 0x00000000
     -
     - Free log pages (``PAGES``, bits 23:0)
   * - 0x220
     - ``DURABLE_SEQ_LO``
     - RO
     - 0x00000000
     -
     - Durable sequence, bits 31:0. Reading it latches the upper bits
   * - 0x224
     - ``DURABLE_SEQ_HI``
     - RO
     - 0x00000000
     -
     - Durable sequence, bits 63:32 as latched
   * - 0x228
     - ``NEXT_PAGE_NO``
     - RO
     - 0x00000000
     -
     - Page number that the next page to be numbered will take. A page takes
       its number when a snapshot attaches to it or when it closes, so an
       open page with a segment holds ``NEXT_PAGE_NO`` − 1, and an open page
       without one takes ``NEXT_PAGE_NO`` when it closes
   * - 0x22C
     - ``MOUNT_NO``
     - RO
     - 0x00000000
     -
     - Mount number in effect, 0 before format or mount
   * - 0x230
     - ``DUMP_STATUS``
     - RO
     - 0x00000000
     -
     - Dump progress
   * - 0x234
     - ``DUMP_UNITS``
     - RO
     - 0x00000000
     -
     - Units committed to the dump superblock by the last dump
   * - 0x238
     - ``RCV_STATUS``
     - RO
     - 0x00000000
     -
     - Format and mount progress
   * - 0x23C
     - ``RCV_PAGES``
     - RO
     - 0x00000000
     -
     - Log pages applied by the last mount, each page from the replay start
       to the log end that passed its checks, whatever it carries. Anchors,
       pages past the log end and rejected pages are not counted
   * - 0x240
     - ``RCV_RECORDS``
     - RO
     - 0x00000000
     -
     - Records applied by the last mount
   * - 0x244
     - ``RCV_CYCLES``
     - RO
     - 0x00000000
     -
     - Cycles from the first to the last page applied by the last mount
   * - 0x248
     - ``GC_STATUS``
     - RO
     - 0x00000000
     -
     - GC state
   * - 0x24C
     - ``MAP_INFLIGHT``
     - RO
     - 0x00000000
     -
     - Map operations in flight

.. list-table:: DUMP_STATUS
   :header-rows: 1
   :widths: 12 26 62

   * - Bits
     - Field
     - Meaning
   * - 2:0
     - ``PHASE``
     - 0 no dump, 1 to 5 the running phase, 6 done, 7 failed
   * - 3
     - ``CAUSE``
     - 0 power-fail, 1 shutdown
   * - 4
     - ``SUMMARY_WRITTEN``
     - Phase 4 wrote the summary
   * - 5
     - ``SUMMARY_SKIPPED``
     - Phase 4 skipped the summary
   * - 25:16
     - ``DUMP_SB``
     - Reserved dump superblock

.. list-table:: RCV_STATUS
   :header-rows: 1
   :widths: 12 26 62

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - ``STATE``
     - 0 idle, 1 format, 2 anchor search, 3 map fill, 4 replay, 5 valid count rebuild, 6 dump reservation, 7 done, 8 failed
   * - 11:8
     - ``ERROR``
     - 0 none, 1 no valid anchor, 2 DRAM error, 3 replay start page not found, 4 power-fail, 5 no superblock for the dump, 6 no good anchor pair, 7 block fatal (a fault outside recovery, or a format or mount requested while fatal)
   * - 12
     - ``SUMMARY_COUNTS``
     - Valid counts came from a dump summary

.. list-table:: GC_STATUS
   :header-rows: 1
   :widths: 12 26 62

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``ACTIVE``
     - GC pass in progress
   * - 25:16
     - ``VICTIM``
     - Current or last victim

.. list-table:: MAP_INFLIGHT
   :header-rows: 1
   :widths: 12 26 62

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - ``CURRENT``
     - Now
   * - 15:8
     - ``PEAK``
     - Highest since reset

Event counters
--------------

Every counter is 32 bits, counts from zero after reset and wraps. Host
completion counters count beats transferred on the completion port.

A write to a counter loads the written value at the edge that completes the
transfer, so firmware can clear or preload it. Events that the counter takes
at that edge are added to the written value, so none is lost.

.. list-table::
   :header-rows: 1
   :widths: 9 22 7 12 9 41

   * - Offset
     - Name
     - Access
     - Reset
     - Lock
     - Description
   * - 0x300
     - ``CNT_WRITES``
     - RW
     - 0x00000000
     -
     - WRITE completions with ST_OK
   * - 0x304
     - ``CNT_READS``
     - RW
     - 0x00000000
     -
     - READ completions with ST_OK
   * - 0x308
     - ``CNT_BUFFER_HITS``
     - RW
     - 0x00000000
     -
     - READ completions with buffer_hit
   * - 0x30C
     - ``CNT_TRIMS``
     - RW
     - 0x00000000
     -
     - TRIM completions with ST_OK
   * - 0x310
     - ``CNT_ERRORS``
     - RW
     - 0x00000000
     -
     - Host completions with any other status
   * - 0x314
     - ``CNT_RELEASES``
     - RW
     - 0x00000000
     -
     - Slot release beats
   * - 0x318
     - ``CNT_STRIPES``
     - RW
     - 0x00000000
     -
     - Data programs handed to the flash scheduler
   * - 0x31C
     - ``CNT_PAD_UNITS``
     - RW
     - 0x00000000
     -
     - Padding units in data programs
   * - 0x320
     - ``CNT_PROG_FAILS``
     - RW
     - 0x00000000
     -
     - Data program failures
   * - 0x324
     - ``CNT_ERASE_FAILS``
     - RW
     - 0x00000000
     -
     - Erase failures
   * - 0x328
     - ``CNT_READ_UNCORR``
     - RW
     - 0x00000000
     -
     - Host reads that complete with a media error. GC and recovery reads are
       not counted
   * - 0x32C
     - ``CNT_LOG_PAGES``
     - RW
     - 0x00000000
     -
     - Log, summary and commit pages programmed successfully
   * - 0x330
     - ``CNT_LOG_REWRITES``
     - RW
     - 0x00000000
     -
     - Log page rewrites
   * - 0x334
     - ``CNT_SNAPSHOTS``
     - RW
     - 0x00000000
     -
     - Segment snapshots
   * - 0x338
     - ``CNT_GC_VICTIMS``
     - RW
     - 0x00000000
     -
     - GC victims chosen
   * - 0x33C
     - ``CNT_GC_RELOCATIONS``
     - RW
     - 0x00000000
     -
     - GC remaps that hit
   * - 0x340
     - ``CNT_ERASES``
     - RW
     - 0x00000000
     -
     - Die erases completed successfully
   * - 0x344
     - ``CNT_ADMIT_HELD``
     - RW
     - 0x00000000
     -
     - Admission requests not granted at their first decision, each counted
       once
