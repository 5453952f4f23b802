Shared primitives
=================

The units build their queues, memories, synchronizers and arbiters from the
modules in ``rtl/prim``. They are listed with the package in
``rtl/ppl_prim.f``. Every primitive takes ``clk`` and the active-low
asynchronous reset ``rst_n``, resets its control state and keeps its
concurrent assertions at the end of its file.

FIFO
----

``ppl_fifo`` is a synchronous FIFO with a valid and ready pair on each side.
``in_ready`` is a register, so it is low during reset and in the first cycle
after it, and it never depends on ``out_ready`` in the same cycle. The flop
storage shows a pushed entry at the output in the next cycle. The RAM storage
keeps the entries in a ``ppl_ram_1r1w`` and reads ahead into a two-entry
output buffer, so an entry appears three cycles after its push and the FIFO
still moves one entry per cycle in both directions. ``count`` includes the
entries in the output buffer and the read in flight.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Parameter
     - Meaning
   * - ``DEPTH``
     - Capacity in entries, two or more, not necessarily a power of two
   * - ``data_t``
     - Entry type
   * - ``USE_RAM``
     - 0 for flop storage, 1 for RAM storage

RAM wrappers
------------

``ppl_ram_1p`` has one port (``enable``, ``write``, ``addr``, ``wr_data``,
``rd_data``). ``ppl_ram_1r1w`` has a read port (``rd_en``, ``rd_addr``,
``rd_data``) and a write port (``wr_en``, ``wr_addr``, ``wr_data``,
``wr_mask``) on the same clock. ``MASK_W`` splits the word into that many
equal lanes, each enabled by one bit of ``wr_mask``, so 1 gives whole-word
writes, the byte count gives byte enables and the width gives bit enables.

Reads have one cycle of latency. ``rd_data`` holds its value until the next
read. A read of a word that is written in the same cycle returns the old
word, and in the one-port wrapper a write cycle also reads, returning the old
word. The contents are not reset and survive a reset.

An address at or past ``WORDS`` must not be used, and an assertion checks
every enabled port. The behavioural array is built from arrays of
power-of-two depth, one for each bit set in ``WORDS``, so no index can pass
the end of an array: an address past the depth reads zero and writes
nothing. In the macro view the row multiplexer is padded with zero rows to a
power of two.

Without a define both wrappers hold a behavioural array. With
``PPL_SRAM_MACROS`` defined, an array of more than 4,096 bits is built from
ASAP7 fakeram macros, tiled in rows by address and columns by width, with the
row of a read registered for the output multiplexer. ``rtl/ppl_sram_models.f``
lists the simulation models of those macros, which are written for this
design and follow the read-first behaviour above. Synthesis takes the
macros' Liberty views in their place.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Wrapper
     - Shape of the array
     - Macro
   * - ``ppl_ram_1p``
     - up to 32 bits wide, up to 256 words
     - ``fakeram7_256x32``
   * - ``ppl_ram_1p``
     - up to 39 bits wide
     - ``fakeram7_2048x39``
   * - ``ppl_ram_1p``
     - up to 64 bits wide
     - ``fakeram7_128x64``
   * - ``ppl_ram_1p``
     - wider, up to 64 words
     - ``fakeram7_64x256``
   * - ``ppl_ram_1p``
     - wider
     - ``fakeram7_256x256``
   * - ``ppl_ram_1r1w``
     - up to 64 words
     - ``fakeregfile_64x64``
   * - ``ppl_ram_1r1w``
     - more words
     - ``fakeregfile_128x64``

Synchronizer
------------

``ppl_sync`` carries one bit into the clock domain through ``STAGES`` flops
(two or more). The output takes ``RESET_VALUE`` during reset and for
``STAGES`` cycles after it, and then follows the input with a latency of
``STAGES`` cycles.

Round-robin arbiter
-------------------

``ppl_rr_arb`` grants one of ``N`` requests in the same cycle (``grant`` one
hot and ``grant_index``). The search starts just past the last accepted
winner, and the pointer moves only when ``accept`` is high, so a grant that
is not taken stays where it is while the requests do not change. A request
that stays up is granted before any other requester is granted twice.

CRC-32C
-------

``ppl_crc32c`` computes the CRC-32C (reflected, polynomial 0x82F63B78, initial
value and final XOR 0xFFFFFFFF) of a message that arrives in beats of
``DATA_W`` bits, 256 by default. Byte ``i`` of a beat is ``in_data[8i+7:8i]``.
``in_bytes`` gives the valid bytes of a beat from byte 0 up. Every beat but
the last of a message must be full. A last beat with no bytes ends the
message without adding data, so an empty message gives zero. A beat is taken
in every cycle that ``in_valid`` is high, and the next message starts with
the beat after a last beat. The result appears with ``out_valid`` for one
cycle, four cycles after the last beat. ``clear`` throws away the message in
progress, every result not yet delivered and a beat in the same cycle.

The data path is split by the linearity of the CRC. The first stage shifts
the valid bytes to the top of the beat, so the zero bytes below them leave a
zero register unchanged. The second stage computes the contribution of the
beat from a zero register. The third folds it into the running value, which
is a 32 by 32 matrix product in the loop. The last beat of a message instead
passes the running value on to two finishing stages that advance it over the
number of valid bytes, three powers of the step matrix per stage. The
matrices are constants computed at elaboration by the functions in the
module.

AXI arbiter
-----------

``ppl_axi_arb`` shares the 256-bit DRAM port among ``N`` clients (4 by
default, at most one per value of the ``AXI_CLIENT_ID_W`` low ID bits).
Clients drive ID 0 in those bits. The arbiter writes the client index there
on the way out, routes B and R back by it and clears it again towards the
client. Write and read addresses are arbitrated separately, round robin, and
pass through two-entry buffers to the DRAM port. Each granted write address
enters a queue of ``WRITE_DEPTH`` entries, and write data is taken only from
the client at the head of the queue, up to its last beat, so W follows the
order of AW. B and R pass through two-entry buffers too. Because each client
has its own ID, its responses return in order and its writes land in order.
The arbiter keeps no state about transactions across a reset, so the DRAM
slave must not return responses for transactions issued before it.

Handshake check
---------------

``ppl_handshake_check`` holds only assertions: a valid that is not taken
stays high with a stable payload. Instantiate it once per channel, because
the simulator used for coverage mixes up multi-cycle assertions of different
iterations of a generate loop.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Checks
   * - ``prim_fifo``
     - Five depths and both storages against a queue model, count, ready,
       latency, sustained full rate, resets in mid-traffic
   * - ``prim_ram``
     - Six one-port and five 1R1W shapes against a shadow array, read-first
       collisions, masks, held read data, contents across a reset
   * - ``prim_ram_macros``
     - The same with ``PPL_SRAM_MACROS``, through the macro models
   * - ``prim_sync``
     - Four settings against a delay-line model with an input that changes
       between edges, resets at random phases
   * - ``prim_rr_arb``
     - Five sizes against an independent pointer model, fairness bound
   * - ``prim_crc32c``
     - The check value 0xE3069283 of ``123456789``, the four 32-byte vectors
       of the iSCSI specification (RFC 3720, appendix B.4) and 3,000 random
       messages against a bitwise C reference, partial beats, gaps, clear
       and reset in mid-message, latency
   * - ``prim_axi_arb``
     - Four clients and a DRAM model with random backpressure: address order
       and ID per client, write data against the address order seen by the
       DRAM, responses and read data routed in order, error responses,
       reset in mid-traffic
