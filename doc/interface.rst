==========================
Misima-EGR interface
==========================

Misima-EGR gathers embedding rows for a batch of samples and reduces each bag
of rows to one pooled vector. Host software places every row of up to 256
tables either in the on-chip tier (2 MB of SRAM with SECDED, loaded through
its own AXI4 subordinate port) or in off-chip memory behind two 512-bit AXI4
read ports, and records the placement in the engine's placement map. The host
then writes job descriptors into a 64-entry job ring and advances the producer
index. For each job the engine reads the table list and the CSR arrays
(offsets, indices, optional weights) over the host port, fetches every row
from its tier, pools each bag in FP32 and sends the pooled vectors, in job,
sample and table order, either as AXI4-Stream packets or as AXI4 writes to
memory. Jobs complete in ring order.

A backward job runs one training step instead. It sums the gradients of the
bags that referenced each row, applies SGD or row-wise Adagrad to the row and
writes it back to its tier, off-chip through write channels of the two table
ports (see Backward jobs).

The instances of a die can share a table too large for one of them. Each
reduces the rows it holds, and the table's home instance adds the partials
that the others send over the chip network (not in this release, see Exchange
between instances).

This document specifies everything visible at the ports and registers. The
register and descriptor offsets are also given by the register description
and the generated C header of the software directory.

Clock and reset
===============

The block has one clock (``i_clk``, 450 MHz target) and one synchronous
active-low reset (``i_rst_n``). There is no clock-domain crossing. The
minimum reset is one cycle (one rising edge of ``i_clk`` with ``i_rst_n`` low).

While ``i_rst_n`` is low, every ``valid`` and ``ready`` output of every port is
low and ``o_irq`` is low, so no port accepts or offers a transfer. Reset
returns every queue, counter, credit pool, pointer and state table to idle and
every register to the reset value given in the register tables. In both map
copies the row length ``D``, the range count and the exponent offset of every
table reset to 0 (not configured). SRAM contents are not cleared and are unknown until written.
This covers the on-chip tier data, the placement-map ranges, the job ring
entries and the ``JOB_STATUS`` words.

AXI gives no way to abandon a transaction that is outstanding across a reset
of one side. The reset is therefore shared with the AXI peers of every port
(host memory, table memories, the register host, the load-port host and the
stream sink), following the AXI reset rule. To reset the block alone, software
sets ``CTRL.stop``, waits until ``STATUS.idle`` reads 1 (no job in flight and
no transaction outstanding on any port other than the register port, at which
point ``STATUS.halted`` also reads 1), and then asserts the reset. Jobs that
were queued but not yet taken are discarded by the reset.

An access presented on any port in the first cycle after reset ends is
accepted and completes normally. It may see wait states, but no transfer is
lost or refused because of the reset.

The exchange ports, not in this release (see Exchange between instances),
face the chip network, which is not reset with the block and keeps serving
the other instances. While ``i_rst_n`` is low, ``m_axis_xchg_tvalid`` and
``s_axis_xchg_tready`` are low, and the network holds the packets addressed
to the instance. From the first cycle after reset the receive port accepts
every beat, and discards what a source sends until that source's sync arrives
(see Exchange between instances, Sync).

To reset one instance of a group alone (not in this release), software sets
``CTRL.stop``, waits until ``STATUS.halted`` reads 1 and asserts the reset.
``STATUS.idle`` then also means that no packet is partly sent on
``m_axis_xchg``. When the instance is enabled again, its sync makes each peer
fail it for the peer's current job (see Exchange between instances, Sync). A
member whose packets to the instance wait for credit continues once it has
answered the instance's sync.

With the exchange (not in this release), the reset of an instance, alone or
with its group, may be asserted only while the instance and each instance of
its ``XCHG_PEERS`` have ``XCHG_CTRL.enable`` at 1 and show each other in
``XCHG_STATUS.synced``, or while the instance has not set
``XCHG_CTRL.enable`` since its last reset. No sync to or from the instance is
then in the network across the reset. A sync that crosses a reset would be
taken for a new one, so credit returns sent before the reset would pass and
overfill a partition later, and two instances could answer each other's syncs
without end.

Ports
=====

.. list-table:: Interfaces
   :header-rows: 1
   :widths: 22 26 22 30

   * - Prefix
     - Kind
     - Widths
     - Use
   * - ``s_axil_``
     - AXI4-Lite subordinate
     - 16-bit address, 32-bit data
     - registers, placement map, job ring, status
   * - ``m_axi_host_``
     - AXI4 manager, read and write
     - 48-bit address, 512-bit data, 4-bit ID
     - table lists, offsets, indices, weights; pooled vectors and poison
       bitmaps in memory mode
   * - ``m_axi_tbl0_``, ``m_axi_tbl1_``
     - AXI4 manager, read and write
     - 48-bit address, 512-bit data, 7-bit read ID, 6-bit write ID
     - off-chip row reads, at most 128 outstanding each; row and state
       writes of backward jobs, at most 64 outstanding each
   * - ``s_axi_load_``
     - AXI4 subordinate, read and write
     - 32-bit address, 512-bit data, 8-bit ID
     - loading and reading back the on-chip tier
   * - ``m_axis_out_``
     - AXI4-Stream manager
     - 512-bit data, ``tkeep``, ``tlast``, 17-bit ``tuser``
     - pooled vectors in stream mode
   * - ``o_irq``
     - level output
     - 1
     - interrupt, high while an enabled interrupt status bit is set
   * - ``i_instance_id``
     - static input
     - 3
     - this instance's number on the die, constant while ``i_rst_n`` is
       high, not in this release (see Exchange between instances)
   * - ``m_axis_xchg_``
     - AXI4-Stream manager
     - 512-bit data, 3-bit ``tdest`` and ``tid``, ``tlast``, 1-bit ``tuser``
     - packets to the other instances, not in this release (see Exchange
       between instances)
   * - ``s_axis_xchg_``
     - AXI4-Stream subordinate
     - 512-bit data, 3-bit ``tdest`` and ``tid``, ``tlast``, 1-bit ``tuser``
     - packets from the other instances, not in this release (see Exchange
       between instances)

.. list-table:: Signals present on each interface
   :header-rows: 1
   :widths: 22 78

   * - Interface
     - Signals
   * - ``s_axil_``
     - ``awaddr``, ``awvalid``, ``awready``, ``wdata``, ``wstrb``, ``wvalid``,
       ``wready``, ``bresp``, ``bvalid``, ``bready``, ``araddr``, ``arvalid``,
       ``arready``, ``rdata``, ``rresp``, ``rvalid``, ``rready``
   * - ``m_axi_host_``
     - ``arid``, ``araddr``, ``arlen``, ``arsize``, ``arburst``, ``arvalid``,
       ``arready``, ``rid``, ``rdata``, ``rresp``, ``rlast``, ``rvalid``,
       ``rready``, ``awid``, ``awaddr``, ``awlen``, ``awsize``, ``awburst``,
       ``awvalid``, ``awready``, ``wdata``, ``wstrb``, ``wlast``, ``wvalid``,
       ``wready``, ``bid``, ``bresp``, ``bvalid``, ``bready``
   * - ``m_axi_tbl0_``, ``m_axi_tbl1_``
     - ``arid``, ``araddr``, ``arlen``, ``arsize``, ``arburst``, ``arvalid``,
       ``arready``, ``rid``, ``rdata``, ``rresp``, ``rlast``, ``rvalid``,
       ``rready``, ``awid``, ``awaddr``, ``awlen``, ``awsize``, ``awburst``,
       ``awvalid``, ``awready``, ``wdata``, ``wstrb``, ``wlast``, ``wvalid``,
       ``wready``, ``bid``, ``bresp``, ``bvalid``, ``bready``
   * - ``s_axi_load_``
     - ``awid``, ``awaddr``, ``awlen``, ``awsize``, ``awburst``, ``awvalid``,
       ``awready``, ``wdata``, ``wstrb``, ``wlast``, ``wvalid``, ``wready``,
       ``bid``, ``bresp``, ``bvalid``, ``bready``, ``arid``, ``araddr``,
       ``arlen``, ``arsize``, ``arburst``, ``arvalid``, ``arready``, ``rid``,
       ``rdata``, ``rresp``, ``rlast``, ``rvalid``, ``rready``
   * - ``m_axis_out_``
     - ``tdata``, ``tkeep``, ``tlast``, ``tuser``, ``tvalid``, ``tready``
   * - ``m_axis_xchg_``, ``s_axis_xchg_``
     - ``tdata``, ``tdest``, ``tid``, ``tlast``, ``tuser``, ``tvalid``,
       ``tready`` (not in this release)

Signals not listed (lock, cache, protection, QoS, region, user on the AXI4
ports, ``tstrb`` on the streams, ``tkeep`` on the exchange streams, ``tid``
and ``tdest`` on the output stream) are absent. A peer that has them ties
them to their defaults.

Every port follows the AXI handshake rules: a valid never waits on the
matching ready, and the payload is held stable while valid is high and ready
is low.

AXI4 manager rules
------------------

Every burst issued by the engine is INCR with 64-byte beats (``arsize`` and
``awsize`` equal 6), starts on a 64-byte boundary and never crosses a 4 KB
boundary. On the host port every write beat has all 64 strobes high. On the
table ports the strobes are those of Backward jobs, Writes.

.. list-table:: IDs on the manager ports
   :header-rows: 1
   :widths: 30 15 55

   * - Stream
     - ID
     - Notes
   * - table-list reads
     - 0
     - host port read channel
   * - offsets reads
     - 1
     - host port read channel
   * - indices reads, and references of backward jobs
     - 2
     - host port read channel
   * - weights reads, and factors of backward jobs
     - 3
     - host port read channel
   * - unique-row reads (backward jobs)
     - 4
     - host port read channel
   * - vector and bitmap writes
     - 0
     - host port write channel
   * - row reads
     - 0 to 127
     - each table port; an ID is not reused while outstanding
   * - row and state writes
     - 0 to 63
     - each table port's write channel; an ID is not reused while
       outstanding

Read data may return in any order across IDs and may be interleaved beat by
beat between bursts of different IDs. Data of one ID returns in request order,
as AXI requires. A row read is one burst of ``lines`` beats
(``arlen`` = ``lines`` - 1, at most 15) at byte address ``line * 64``. It goes
to table port ``p``, where ``p`` is the exclusive OR of byte-address bits 47 to
12 (line-address bits 41 to 6).

The engine reads from host memory only 64-byte lines that hold data it needs
(table descriptors of a job it checks, ``offsets[0..B]`` of each table, and
the indices and weights of bags it fetches; for a backward job the unique
rows, ``offsets[0..U]``, and the references and factors of its unique rows).
It may read a line more than once. A backward job reads its offsets,
references and factors on the offsets, indices and weights streams, and its
unique rows on a stream of their own. It writes only the output and bitmap regions of memory-mode jobs.

Reads on each host stream follow job order. The streams run ahead of one
another, so the table list of the next job and the offsets of a taken job
are read while the indices and weights of earlier jobs are still being read.

Stream rules
------------

On the output stream, ``tdata`` bytes whose ``tkeep`` bit is low are zero,
and ``tuser`` is constant over a packet. Backpressure on ``tready`` stalls
the output and, once internal queues fill, job processing, but it never
changes any result. The exchange streams, not in this release, follow their
own rules (see Exchange between instances).

Jobs
====

Job ring
--------

The job ring holds 64 entries of 64 bytes at register offset ``0x1000``.
Entry ``e`` occupies offsets ``0x1000 + 64e`` to ``0x103F + 64e``, and 32-bit
word ``w`` of the entry holds descriptor bits ``32w + 31`` to ``32w``.

``RING_PROD`` and ``RING_CONS`` are 7-bit free-running indices. Entry number is
the index modulo 64. The ring is empty when the indices are equal and full
when ``(RING_PROD - RING_CONS) mod 128 = 64``. The entries from ``RING_CONS``
up to but not including ``RING_PROD`` belong to the engine. Software writes a
descriptor into a free entry and then advances ``RING_PROD``. The engine takes
jobs in ring order while ``CTRL.enable`` is 1 and ``CTRL.stop`` is 0. It may
start job ``j + 1`` while job ``j`` drains. When a job completes, its status
is written to ``JOB_STATUS`` and ``RING_CONS`` advances by one.

The engine reads and checks the table list of the oldest job not yet taken
while earlier jobs are still running, and takes the job once the check is
done. The outcome of a job (aborted or not) is decided when it is taken. If
intake closes before then, because ``CTRL.stop`` is set or ``CTRL.enable``
is cleared, the job is not taken. Its table-list reads already issued
complete and their data is discarded, it writes no error-log entry and no
vector, and it stays in the ring. Only table-list reads are made for a job
that is not taken. When intake reopens, the whole table list is read and
checked again, and the job's outcome and vectors follow that read alone.

From the ``RING_PROD`` write that hands a job to the engine until the job
completes, software must not change the job's table list or CSR arrays. The
one exception is the time while ``CTRL.stop`` is 1 after ``STATUS.halted``
has read 1. Every job still in the ring is then not taken, and no read for it
is in progress or can start, so software may rewrite its table list and CSR
arrays before it clears ``CTRL.stop``. The job then runs with the new
contents.

Job descriptor
--------------

Bits not listed are reserved. Software writes them as zero and the engine
ignores them.

.. list-table:: Job descriptor (64 bytes)
   :header-rows: 1
   :widths: 18 12 14 56

   * - Field
     - Bits
     - Word, bits
     - Meaning
   * - ``tag``
     - 15:0
     - 0, 15:0
     - job tag, returned in ``JOB_STATUS``, ``tuser`` and the error log
   * - ``copy``
     - 16
     - 0, 16
     - placement-map copy used by every lookup of the job
   * - ``omode``
     - 17
     - 0, 17
     - output mode: 0 stream, 1 memory
   * - ``ofmt``
     - 18
     - 0, 18
     - output format: 0 FP32, 1 BF16
   * - ``irq_en``
     - 19
     - 0, 19
     - set ``IRQ_STATUS.job_done`` when the job completes
   * - ``batch``
     - 55:32
     - 1, 23:0
     - ``B``, number of samples (0 to 16,777,215)
   * - ``tables``
     - 72:64
     - 2, 8:0
     - ``T``, number of tables in the table list (valid 1 to 256)
   * - ``seq``
     - 111:96
     - 3, 15:0
     - job sequence number of a forward job with sharded tables and ignored
       otherwise, not in this release, so the bits are always ignored
       (see Exchange between instances)
   * - ``tlist_addr``
     - 175:128
     - 4 and 5, 47:0
     - byte address of the table list
   * - ``out_addr``
     - 239:192
     - 6 and 7, 47:0
     - byte address of the output region (memory mode)
   * - ``bitmap_addr``
     - 303:256
     - 8 and 9, 47:0
     - byte address of the poison bitmap (memory mode)

A 48-bit address field occupies the whole of its lower word and bits 15:0 of
its upper word. Bits 20 to 22 and words 10 and 11 hold the fields of backward
jobs (see Backward jobs). A forward job has ``kind`` = 0, and the engine
ignores its bits 21 and 22 and words 10 and 11.

Table list
----------

The table list holds ``T`` table descriptors of 64 bytes each, descriptor
``t`` at ``tlist_addr + 64t``. The same table number may appear more than once
in a list.

.. list-table:: Table descriptor (64 bytes)
   :header-rows: 1
   :widths: 18 12 14 56

   * - Field
     - Bits
     - Word, bits
     - Meaning
   * - ``table``
     - 7:0
     - 0, 7:0
     - table number, 0 to 255, selecting the placement-map entry
   * - ``pool``
     - 9:8
     - 0, 9:8
     - pooling mode: 0 sum, 1 mean, 2 weighted sum, 3 reserved
   * - ``sharded``
     - 16
     - 0, 16
     - 1 when the table is sharded across a group of instances, not in this
       release, so the bit is ignored (see Exchange between instances)
   * - ``home``
     - 22:20
     - 0, 22:20
     - home instance of a sharded table, not in this release, so the
       bits are ignored (see Exchange between instances)
   * - ``members``
     - 31:24
     - 0, 31:24
     - member mask of a sharded table, bit ``i`` for instance ``i``, not in
       this release, so the bits are ignored (see Exchange between
       instances)
   * - ``offsets_addr``
     - 111:64
     - 2 and 3, 47:0
     - byte address of the offsets array
   * - ``indices_addr``
     - 175:128
     - 4 and 5, 47:0
     - byte address of the indices array
   * - ``weights_addr``
     - 239:192
     - 6 and 7, 47:0
     - byte address of the weights array, read in weighted-sum mode only

Alignment
---------

``tlist_addr``, ``out_addr`` and ``bitmap_addr`` are 64-byte aligned. Their
bits 5:0 are ignored and taken as zero. ``offsets_addr``, ``indices_addr`` and
``weights_addr`` are 4-byte aligned. Their bits 1:0 are ignored and taken as
zero.

CSR arrays
----------

For each table of a job the offsets array holds ``B + 1`` unsigned 32-bit
values, the indices array unsigned 32-bit row numbers and the weights array
FP32 values, one per index, all little-endian. Bag ``(s, t)`` of sample ``s``
and table-list position ``t`` holds the indices at array positions
``offsets[s]`` to ``offsets[s+1] - 1`` of table ``t``'s arrays, with the
weights at the same positions. Its length ``n = offsets[s+1] - offsets[s]``
is 0 to 1,024. ``offsets[0]`` need not be zero. Element ``k`` of an array lies
at byte address ``base + 4k``, computed in 48 bits.

Job rules
---------

A job with ``T`` between 1 and 256 and ``B`` of at least 1 proceeds as
follows. The engine reads the whole table list and checks it before the job's
first bag. The check fails when a table-list read returns an error response,
when a descriptor has pooling mode 3, when a descriptor names a table
whose ``D`` is 0 in the job's map copy, or when a sharded descriptor has a
member mask that lacks its home or this instance (not in this release, see
Exchange between instances). A job that passes emits exactly ``B`` vectors
for each table-list position whose table is not sharded or has this
instance as its home, ``B * T`` when no table is sharded, as in every job of
this release. There is one vector per such bag, including zero-length and
poisoned bags, in sample order and, within a sample, in table-list order.

A job that is aborted emits no vectors and performs no writes. It completes
in its ring order with a nonzero error status and writes one error-log entry.

The first row of the following table that matches a job decides its outcome.

.. list-table:: Job outcomes
   :header-rows: 1
   :widths: 44 56

   * - Condition
     - Outcome
   * - ``T`` is 0 or greater than 256
     - aborted with ``table_bad``, table list not read
   * - ``T`` valid and ``B`` = 0 (forward job)
     - completes successfully with status 0, no vectors, no reads of the
       table list, no writes
   * - any beat of the table-list read has a response other than OKAY
     - aborted with ``tlist_resp`` only
   * - a descriptor has pooling mode 3, names a table with ``D`` = 0 in
       the job's copy, or is sharded with a member mask that lacks its home
       or this instance (the last not in this release)
     - aborted with ``table_bad``
   * - otherwise
     - ``B`` vectors for each position not sharded or homed here (``B * T``
       without sharded tables, as in this release); status 0 unless an
       output write fails

Placement map
=============

The placement map holds, for each of the two copies and each of the 256
tables, a row length ``D``, a range count and 16 row ranges. Each job names
the copy that every one of its lookups uses, so the tier and address of every
row follow from the ring contents alone.

.. list-table:: Map entry of one table in one copy
   :header-rows: 1
   :widths: 18 22 60

   * - Field
     - Values
     - Meaning
   * - ``D``
     - 0 to 256
     - elements per row, 0 means not configured
   * - ``count``
     - 0 to 16
     - number of valid ranges, ranges 0 to ``count - 1``
   * - ``exp_offset``
     - -16 to 15
     - exponent offset ``k`` of the table's FP8 ranges (see Row formats)
   * - ``last_row[r]``
     - 32 bits
     - last row number of range ``r``, inclusive
   * - ``stride[r]``
     - 16 bits
     - lines between consecutive rows of range ``r``
   * - ``base[r]``
     - 42 bits
     - line of the range's first row
   * - ``tier[r]``
     - 1 bit
     - 0 off-chip, 1 on-chip
   * - ``fmt[r]``
     - 3 bits
     - row format: 0 FP32, 1 BF16, 2 FP16, 3 INT8, 4 E4M3, 5 E5M2
   * - ``remote[r]``
     - 1 bit
     - 1 when another instance holds the range's rows (see Remote ranges),
       not in this release, so the bit is ignored

Ranges are consecutive. Range ``r`` covers rows ``first_row[r]`` to
``last_row[r]``, where ``first_row[0] = 0`` and
``first_row[r] = last_row[r-1] + 1``. Row index ``x`` belongs to the
lowest-numbered valid range ``r`` with ``x <= last_row[r]``. An index above ``last_row`` of every valid range is an
address error (with ``count`` = 0 every index is an address error). The row's
line is ``base[r] + (x - first_row[r]) * stride[r]``, computed modulo 2^42,
and the row occupies ``lines`` consecutive lines, given by its format and
``D`` (see Row formats).

For an off-chip row the byte address is ``line * 64``. A row whose lines cross
a 4 KB page (``line mod 64 + lines > 64``) is an address error. For an
on-chip row the line is a tier line, and ``line + lines > TIER_LINES`` is an
address error, where ``TIER_LINES = NUM_BANKS * 2048`` (32,768 at full size,
4,096 at the reduced size). A row with an address error is not read and
poisons its bag.

Map copies
----------

A ``MAP_CMD`` write that commits to a copy named by any ring entry between
``RING_CONS`` and ``RING_PROD`` is refused with SLVERR and changes nothing. A
copy therefore never changes under a queued or draining job, and software
learns that a copy is free again from ``RING_CONS``. The usual update is to
write the idle copy, queue the following jobs naming it, and rewrite the
first copy once every job naming it has completed.

Staging and commit
------------------

Map entries are written through staging registers. Software writes ``D``,
``count`` and ``exp_offset`` into ``MAP_META`` and the 1,536-bit map word into the 48
``MAP_STAGE`` registers, then writes ``MAP_CMD`` with the table, the copy and
``write`` = 1. The whole entry (meta and word) is replaced at once. A
``MAP_CMD`` write with ``write`` = 0 reads the entry of (copy, table) back
into ``MAP_META`` and ``MAP_STAGE``. The word of an entry never committed
reads back unknown, and its meta reads 0.

Range ``r`` occupies bits ``96r + 95`` to ``96r`` of the map word, and
``MAP_STAGE[w]`` holds word bits ``32w + 31`` to ``32w``, so range ``r`` is in
``MAP_STAGE[3r]`` to ``MAP_STAGE[3r + 2]``.

.. list-table:: Range layout within its 96 bits
   :header-rows: 1
   :widths: 18 14 34 34

   * - Field
     - Bits
     - Stage word, bits
     - Notes
   * - ``last_row``
     - 31:0
     - ``3r``, 31:0
     -
   * - ``stride``
     - 47:32
     - ``3r+1``, 15:0
     -
   * - ``base``
     - 89:48
     - ``3r+1``, 31:16 and ``3r+2``, 25:0
     - base bits 15:0 in the first, 41:16 in the second
   * - ``tier``
     - 90
     - ``3r+2``, 26
     -
   * - ``fmt``
     - 93:91
     - ``3r+2``, 29:27
     -
   * - ``remote``
     - 94
     - ``3r+2``, 30
     - not in this release, stored and ignored
   * - reserved
     - 95
     - ``3r+2``, 31
     - written as zero

A ``MAP_CMD`` commit is refused with SLVERR, changing nothing, when
``MAP_META`` holds ``D`` above 256 or ``count`` above 16, or when a valid
range (``r`` below ``count``) of the staged word has ``fmt`` 6 or 7. The
format of a range at or above ``count`` is not checked. The check applies to
remote ranges too.

Remote ranges
-------------

Remote ranges are not in this release (see Exchange between instances). The
``remote`` bit is stored and ignored, and a range with it set is read as a
local range. A range with ``remote`` = 1 covers rows of a sharded table that
another instance of its group holds. Each member maps the whole table in the
copy its jobs name, its own rows in local ranges and the rest in remote
ranges, so every member classifies every index of a bag. A remote row is
neither read nor counted on either tier. Its range's ``tier``, ``stride``,
``base`` and ``fmt`` are not used, and no address check is made for it. The
bag length ``n`` counts every index, remote ones included.

In a forward job a remote row is only valid in a table that the job's
descriptor marks as sharded. Elsewhere it is an address error (``row_addr``)
and poisons its bag, and a backward job skips a target row in a remote range
with ``row_addr``.

Row formats
===========

Every row starts on a 64-byte line and occupies ``ceil(bytes / 64)`` lines,
at most 16. Elements are little-endian.

.. list-table:: Row formats
   :header-rows: 1
   :widths: 12 24 64

   * - Format
     - Bytes per row
     - Layout
   * - FP32
     - ``4D``
     - element ``e`` at byte ``4e``
   * - BF16
     - ``2D``
     - element ``e`` at byte ``2e``
   * - FP16
     - ``2D``
     - element ``e`` at byte ``2e``
   * - INT8
     - ``P + 4``, ``P = 4 * ceil(D / 4)``
     - signed element ``e`` at byte ``e``, FP16 scale at byte ``P``, FP16 bias
       at byte ``P + 2``
   * - E4M3
     - ``D``
     - element ``e`` at byte ``e``
   * - E5M2
     - ``D``
     - element ``e`` at byte ``e``

Bytes of a row's lines beyond the row's bytes are ignored (their ECC is
still checked on the on-chip tier). A 256-element row takes 16 lines in FP32,
8 in BF16 and FP16, 5 in INT8 and 4 in E4M3 and E5M2.

FP8 formats
-----------

E4M3 and E5M2 are the 8-bit floating-point formats of the OCP 8-bit
Floating Point Specification (OFP8). A byte holds a sign bit ``s``, an
exponent field ``E`` and a mantissa field ``M``.

.. list-table:: FP8 encodings
   :header-rows: 1
   :widths: 20 40 40

   * - Property
     - E4M3
     - E5M2
   * - fields
     - ``s`` bit 7, ``E`` bits 6:3, ``M`` bits 2:0
     - ``s`` bit 7, ``E`` bits 6:2, ``M`` bits 1:0
   * - exponent bias
     - 7
     - 15
   * - zero
     - ``E`` = 0, ``M`` = 0 (both signs)
     - ``E`` = 0, ``M`` = 0 (both signs)
   * - subnormal
     - ``E`` = 0, ``M`` > 0: ``(-1)^s * M/8 * 2^-6``
     - ``E`` = 0, ``M`` > 0: ``(-1)^s * M/4 * 2^-14``
   * - normal
     - ``E`` > 0 and not NaN: ``(-1)^s * (1 + M/8) * 2^(E-7)``
     - 0 < ``E`` < 31: ``(-1)^s * (1 + M/4) * 2^(E-15)``
   * - infinity
     - none
     - ``E`` = 31, ``M`` = 0 (both signs)
   * - NaN
     - ``E`` = 15, ``M`` = 7 only (``0x7F``, ``0xFF``)
     - ``E`` = 31, ``M`` > 0
   * - largest finite magnitude
     - 448 (``E`` = 15, ``M`` = 6)
     - 57,344 (``E`` = 30, ``M`` = 3)

Every FP8 element of a table is scaled by ``2^k``, where ``k`` is the
table's ``exp_offset`` in the map copy the job names. The element value is
the decoded value times ``2^k``, exactly: every encoding at every ``k`` from
-16 to 15 is a normal FP32 value or a zero, so no rounding takes place. A
zero keeps its sign, an E5M2 infinity stays an infinity of its sign, and a
NaN becomes ``0x7FC00000``. The offset applies only to the table's E4M3 and
E5M2 ranges, and ranges of other formats ignore it.

Arithmetic
==========

All arithmetic is IEEE 754 binary32 with round to nearest even. Subnormal
inputs and results are kept, never flushed. Every NaN result is the canonical
quiet NaN ``0x7FC00000``. The results below are bit-exact functions of the
inputs and do not depend on timing, backpressure, merges or the order of
memory responses.

Element value
  BF16 and FP16 elements convert to FP32 exactly, and E4M3 and E5M2 elements
  as given under FP8 formats. An INT8 element ``q``
  becomes ``q * scale + bias`` with the scale and bias converted to FP32, the
  product exact in FP32 and the add rounded. In weighted-sum mode the value
  is multiplied by the FP32 weight of its index and rounded. Sum and mean
  modes do no multiply.

Path partials
  The tier of every row comes from the map copy the job names. On each path
  (on-chip and off-chip) the rows of a bag that lie on that tier are numbered
  0, 1, 2 and so on in index order. Row ``i`` of a path is added into partial
  ``i mod 4``, element by element. The four partials start at +0.0 for every
  bag and every row is added, so a single row ``x`` gives ``x + 0``. The path
  partial is ``(p0 + p1) + (p2 + p3)``.

Bag result
  The bag sum is ``on + off`` when both paths had rows (on-chip partial as
  the first operand), the one path's partial when only one path had rows, and
  +0.0 when neither had (zero-length bag). Mean mode multiplies the sum by
  ``R[n]``, the FP32 value nearest ``1/n`` (ties to even) for bag length
  ``n``, and rounds. A zero-length bag gives +0.0 in every mode.

Sharded bag result
  Not in this release (see Exchange between instances). On a member of a
  sharded table the bag sum as above, without mean and rounding, is the
  member's partial, which it sends to the home. On the home the operands of
  a bag are its own bag sum, taken first when the home had rows in the bag,
  and then the partial of every other member that had rows, in ascending
  instance number. The bag sum is
  ``((local + c_a) + c_b) + ...``, each add rounded and element by element.
  A single operand is taken as it is, and a bag with no rows on any member
  gives +0.0. The mean multiplies this sum by ``R[n]`` for the whole bag
  length ``n``.

Output rounding
  FP32 output is the bag result. BF16 output rounds it to nearest even, and a
  NaN becomes ``0x7FC0``.

Output
======

Vectors leave in job order, within a job in sample order, and within a sample
in table-list order. The positions of sharded tables whose home is another
instance emit no vector (not in this release). A vector has the ``D``
elements of its table. Element ``e`` of an FP32 vector is at byte ``4e`` and
of a BF16 vector at byte ``2e``.

.. list-table:: Vector size
   :header-rows: 1
   :widths: 20 40 40

   * - Output format
     - Beats per vector
     - Valid bytes
   * - FP32
     - ``ceil(D / 16)``
     - ``4D``
   * - BF16
     - ``ceil(D / 32)``
     - ``2D``

A poisoned vector has all elements zero and is flagged as poisoned.

Stream mode
-----------

Each vector is one packet. ``tlast`` is high on its last beat. ``tkeep`` is
all ones on every beat except the last, where bit ``k`` is high for byte
``k`` below the vector's remaining valid bytes.

.. list-table:: tuser
   :header-rows: 1
   :widths: 20 80

   * - Bits
     - Meaning
   * - 0
     - poison, 1 for a poisoned vector
   * - 16:1
     - job tag

Memory mode
-----------

Beat ``k`` of the job's vector stream is written to ``out_addr + 64k``, so the
vectors lie back to back from the output address, each padded to a whole
number of 64-byte beats. Padding bytes are written as zero. The poison
bitmap of ``ceil(V / 512)`` beats goes to ``bitmap_addr``, where ``V`` is
the job's vector count (``B * T`` without sharded tables, as in this
release). Bitmap beat ``k`` covers vectors ``512k`` to ``512k + 511`` and is written after the last
of them, or after the job's last vector, so the bitmap writes are interleaved
with the vector writes of a long job. Bit ``v`` of the bitmap (byte ``v / 8``, bit ``v mod 8``) is
1 when vector ``v`` of the job, counted in output order from 0, is poisoned.
Bitmap bits beyond the job's last vector are written as zero. Write bursts
are of free length and never cross 4 KB, and the engine may write the
vectors and bitmap of job ``j + 1`` before job ``j`` completes.

Completion
----------

Jobs complete in ring order. A stream-mode job completes when the last beat
of its last vector is accepted. A memory-mode job completes when the write
responses of all its vector and bitmap writes have returned. A job with
sharded tables (not in this release) also waits until the last beat of every
packet it sends has been accepted on ``m_axis_xchg``, and a job that emits no
vector here completes then. An aborted job or a job with ``B`` = 0 completes
once every earlier job has completed. A backward job completes as Backward
jobs, Order and completion states.

At completion, at one clock edge, ``JOB_STATUS[e]`` of the job's entry ``e``
is written, ``RING_CONS`` advances by one, and ``IRQ_STATUS.job_done`` is set
when the descriptor's ``irq_en`` is 1.

A write error response (SLVERR or DECERR) on a memory-mode write does not
stop the job. Its remaining writes are issued, and the job completes with
``out_resp`` in its status and one error-log entry.

Backward jobs
=============

A backward job runs one training step on the tables of its table list. For
each table, host software lists the distinct rows that the forward batch
referenced (the unique rows, strictly ascending) and, for each unique row, its
references: rows of the table's gradient array that hold the gradients of
the bags containing it, one reference per occurrence, with an optional FP32
factor each. The engine adds the referenced gradient rows into one aggregated
gradient ``g`` per unique row, applies the job's optimizer to the row and
writes the row back, and for row-wise Adagrad also updates the row's state.
A backward job emits no vectors and writes nothing on the host port.

This is the forward CSR form with bags over unique rows and indices over
gradient rows. The engine does not sort or merge the lists, and every unique
row is read and written at most once per job.

Job descriptor
--------------

A backward job has ``kind`` = 1 and uses the fields below. It ignores
``batch``, ``omode``, ``ofmt``, ``out_addr`` and ``bitmap_addr``. ``tag``,
``copy``, ``irq_en``, ``tables`` and ``tlist_addr`` keep their forward
meaning.

.. list-table:: Backward fields of the job descriptor
   :header-rows: 1
   :widths: 18 12 14 56

   * - Field
     - Bits
     - Word, bits
     - Meaning
   * - ``kind``
     - 20
     - 0, 20
     - 0 forward, 1 backward
   * - ``optim``
     - 21
     - 0, 21
     - optimizer: 0 SGD, 1 row-wise Adagrad
   * - ``gfmt``
     - 22
     - 0, 22
     - gradient format: 0 FP32, 1 BF16
   * - ``lr``
     - 351:320
     - 10, 31:0
     - learning rate, FP32
   * - ``eps``
     - 383:352
     - 11, 31:0
     - epsilon, FP32, used by Adagrad only

Table descriptor
----------------

The table list of a backward job holds ``T`` backward table descriptors of
64 bytes, descriptor ``t`` at ``tlist_addr + 64t``.

.. list-table:: Backward table descriptor (64 bytes)
   :header-rows: 1
   :widths: 18 12 14 56

   * - Field
     - Bits
     - Word, bits
     - Meaning
   * - ``table``
     - 7:0
     - 0, 7:0
     - table number, selecting the placement-map entry
   * - ``factors``
     - 10
     - 0, 10
     - 1 when every reference has a factor in the factors array
   * - ``uniq_count``
     - 55:32
     - 1, 23:0
     - ``U``, number of unique rows (0 to 16,777,215)
   * - ``offsets_addr``
     - 111:64
     - 2 and 3, 47:0
     - byte address of the offsets array (``U + 1`` entries)
   * - ``refs_addr``
     - 175:128
     - 4 and 5, 47:0
     - byte address of the references array
   * - ``factors_addr``
     - 239:192
     - 6 and 7, 47:0
     - byte address of the factors array, read only when ``factors`` is 1
   * - ``rows_addr``
     - 303:256
     - 8 and 9, 47:0
     - byte address of the unique-row array (``U`` entries)
   * - ``grad_addr``
     - 367:320
     - 10 and 11, 47:0
     - byte address of the gradient array
   * - ``grad_rows``
     - 415:384
     - 12, 31:0
     - ``G``, number of rows of the gradient array
   * - ``grad_pitch``
     - 420:416
     - 13, 4:0
     - gradient row pitch in 64-byte lines: 1, 2, 4, 8 or 16
   * - ``state_addr``
     - 495:448
     - 14 and 15, 47:0
     - byte address of the state array, used by Adagrad only

``offsets_addr``, ``refs_addr``, ``factors_addr``, ``rows_addr`` and
``state_addr`` are 4-byte aligned, and their bits 1:0 are ignored and taken
as zero. Bits 5:0 of ``grad_addr`` are ignored and taken as zero.

Arrays
------

Every array element is a little-endian 32-bit value, element ``k`` at byte
address ``base + 4k`` computed in 48 bits. The unique-row array holds the row
numbers ``rows[0]`` to ``rows[U-1]``. Unique row ``u`` owns references
``offsets[u]`` to ``offsets[u+1] - 1`` of the references array, and their
factors at the same positions of the factors array. Its reference count is
``n = offsets[u+1] - offsets[u]``.

A reference ``r`` names row ``r`` of the table's gradient array. That row
holds a gradient vector of ``D`` elements in the job's gradient format
(FP32 at byte ``4e``, BF16 at byte ``2e``), occupying
``ceil(D * 4 / 64)`` or ``ceil(D * 2 / 64)`` lines from line
``grad_addr / 64 + grad_pitch * r``. The host fills the rows so that the
gradient of every bag of the forward job that contained the unique row is
referenced once. For a table listed once in the forward job, row ``r``
usually holds the gradient of the bag of sample ``r``. For a table listed at
several positions, the host gives each position its own range of rows, so
that one backward descriptor updates each row once.

For Adagrad the state array holds one FP32 accumulator per row of the table,
the state of row ``x`` at byte ``state_addr + 4x`` computed in 48 bits, for
rows of either tier. SGD reads no state.

Table-list check
----------------

A backward job is checked as a forward job is, before its first row. Besides
``tlist_resp`` and a table with ``D`` = 0 in the job's copy, the check fails
with ``table_bad`` when a descriptor's ``grad_pitch`` is not 1, 2, 4, 8 or
16, is smaller than the gradient vector's lines, or when ``grad_addr / 64``
is not a multiple of ``grad_pitch``. Gradient rows therefore never cross a
4 KB boundary. The pooling mode field (bits 9:8) is not used and not checked.
``B`` takes no part, so a backward job with a valid ``T`` and ``B`` = 0 is
processed like any other.

Walk
----

A backward job walks its tables in table-list order and, within a table, the
unique rows in array order. A unique row with ``n`` = 0 is passed over: it is
neither read nor written, and this is not an error, also when its ``rows[u]``
entry came with an error response. When ``offsets[u]`` or ``offsets[u+1]``
came with an error response, ``n`` is unknown and the row is skipped. Every other unique row is
checked (see Skipped rows) and, if it passes, becomes one bag of the job. The
engine reads its target row (the row to update, located through the job's
map copy as a forward index is), for Adagrad the 64-byte line of the state
array that holds the row's state, and the gradient rows of its references in
reference order. A bag has at most 16,777,215 references.

Gradient sum
  Reference ``i`` of a unique row (0 to ``n - 1``) is converted to FP32
  exactly, multiplied by its factor and rounded when ``factors`` is 1, and
  added into partial ``i mod 4``. The four partials start at +0.0 and
  ``g = (p0 + p1) + (p2 + p3)``. This is the off-chip path partial of a
  forward bag, with references in place of rows.

Optimizer
  ``w`` is the target row converted to FP32 (FP32, BF16 and FP16 exactly) and
  ``a`` the row's FP32 state. Every operation below is one binary32
  operation, rounded to nearest even.

  .. list-table::
     :header-rows: 1
     :widths: 24 76

     * - Optimizer
       - Update, for every element ``e`` below ``D``
     * - SGD
       - ``w'[e] = w[e] - lr * g[e]``
     * - row-wise Adagrad
       - ``q`` = sum of the squares ``g[e] * g[e]`` in the order below;
         ``a' = a + q * R[D]``; ``m = lr / (sqrt(a') + eps)``;
         ``w'[e] = w[e] - m * g[e]``

  ``R[D]`` is the FP32 value nearest ``1/D`` that the mean pooling mode uses.
  The square root and the division are correctly rounded. The squares are
  summed in a fixed order: element ``e`` belongs to lane ``e mod 16`` and
  beat ``b = e / 16`` adds into partial ``b mod 4`` of its lane, every partial
  starting at +0.0. Each lane gives ``(p0 + p1) + (p2 + p3)``, and the 16
  lane sums are added as a balanced tree in lane order,
  ``(((l0 + l1) + (l2 + l3)) + ((l4 + l5) + (l6 + l7))) + (((l8 + l9) +
  (l10 + l11)) + ((l12 + l13) + (l14 + l15)))``. Lanes and beats beyond ``D``
  add nothing.

Conversion
  ``w'`` is written in the row's format: FP32 as computed, BF16 and FP16
  rounded to nearest even. An FP16 result beyond the format's range becomes
  an infinity of the same sign, and a NaN becomes ``0x7FC0`` in BF16 and
  ``0x7E00`` in FP16. ``a'`` is written as FP32. INT8, E4M3 and E5M2 rows are
  not trained.

Writes
------

An off-chip target row is written as one AXI4 write burst on the table port
of its read (the port hash of its first line), from its first line, with
``awlen`` = ``lines - 1`` and strobes high on exactly the row's bytes (bytes
0 to ``4D - 1`` or ``2D - 1`` from the row's start). The state ``a'`` is
written as one beat at the line that holds it, on that line's port, with the
strobes of its four bytes only. No other bytes are written.

Each table port has a write channel with 6-bit IDs. At most 64 writes are
outstanding on each port, and an ID is not reused while its write is
outstanding. Write responses may return in any order across IDs. The engine
may offer a burst's first W beat before its AW is accepted, and W data on
each port follows the order of the AW transfers.

An on-chip target row is written through the tier as a load-port write is: a
line that the row covers whole is written with fresh check bits, and a
partial last line is a read-modify-write in which the bytes beyond the row
keep their contents (see ECC). Every scrub of a written line is cancelled as
a load-port write cancels it. A word that has become uncorrectable since the
target row was read, and that the row covers only in part, keeps its raw
data and check bits and the row's bytes in it are discarded, as a load-port
write would discard them, and nothing is logged, because tier writes have
no response. The written data is visible to every row read
and load read issued after the job completes.

Order and completion
--------------------

A backward job reads and writes the same rows, and AXI orders no read
against a write, so backward jobs are serialized. A backward job reads no
row before every earlier job has completed, and the job after it reads no
row before the backward job has completed. The table lists, offsets and
arrays of later jobs may be read meanwhile. A backward job completes when
every write response of its writes has returned, every tier write is done
and its counts are final. It then completes in ring order as every job does
(``JOB_STATUS``, ``RING_CONS``, ``IRQ_STATUS.job_done``). ``CTRL.stop``
takes effect after a backward job that was taken has completed.

A reset during a backward job, shared with the AXI peers as every reset is,
can leave a target row or state partly written, and it clears the counters
and the error log. Every target row and state of that job is then undefined,
and the host restores the job's tables from its own copy before running it
again. Rows and states that the job does not update are left untouched.

Skipped rows
------------

Every unique row with ``n`` above 0 is updated exactly once or not at all. A
row that is not updated because of an error is skipped: it writes one
error-log entry and counts once in ``ROWS_SKIPPED``. The entry holds the
table number, the unique row's position ``u`` in the ``sample`` field, and
the union of the row's causes.

The row checks are made together before the row's bag is made. When any of
them applies, the row is skipped and none of its lines are read. A ``csr_resp``
of the row's own entries (``rows[u]``, ``offsets[u]`` or ``offsets[u+1]``)
is then the entry's only cause. Otherwise the entry holds every row check
that applies.

.. list-table:: Row checks
   :header-rows: 1
   :widths: 14 86

   * - Cause
     - Condition
   * - ``csr_resp``
     - a beat carrying ``rows[u]``, ``offsets[u]`` or ``offsets[u+1]`` has a
       response other than OKAY
   * - ``bag_bad``
     - ``offsets[u+1] < offsets[u]``, or ``n`` above 16,777,215
   * - ``row_order``
     - ``u`` > 0 and ``rows[u] <= rows[u-1]``, where ``rows[u-1]`` is the
       previous entry of the array, whatever its own outcome, and came
       without an error response
   * - ``row_addr``
     - ``rows[u]`` is outside the table's ranges or in a remote range (not
       in this release), an
       off-chip target row crosses a 4 KB page, or an on-chip target row
       runs past the tier
   * - ``target_fmt``
     - the target row's range has a format that cannot be trained (INT8,
       E4M3 or E5M2)
   * - ``stride_short``
     - the target row's range has a stride smaller than the row's line count,
       so the row's write-back would reach the next row

Once the bag is made, the causes below poison it. Its gradient rows are read
as described, the row is not written, and its entry holds the union of the
bag's causes.

.. list-table:: Causes after the bag is made
   :header-rows: 1
   :widths: 14 86

   * - Cause
     - Condition
   * - ``ref_bad``
     - a reference is ``G`` or above; that gradient row is not read, and the
       other references are read as usual
   * - ``csr_resp``
     - a beat carrying a reference or factor of the row has a response other
       than OKAY; the references whose reference or factor came in that beat
       are not read
   * - ``row_resp``
     - a beat of the target row, the state line or a gradient row read has
       SLVERR or DECERR
   * - ``ecc_uncorr``
     - a line of an on-chip target row has an uncorrectable word

A write response of SLVERR or DECERR on a row or state write sets
``wr_resp``: the job completes with ``wr_resp`` in its status, one entry is logged per
failing write (table and ``u`` of its row), and the contents of the row or
state are unknown. Such a row counts in ``ROWS_UPDATED``, not in
``ROWS_SKIPPED``. The engine issues no exclusive write, so EXOKAY is not a
valid response to its writes; it is taken as OKAY.

Entries of rows skipped after their bag was made appear in unique-row order.
The order between them and the entries of rows skipped by the row checks, and
of write errors, is free.

Exchange between instances
==========================

The die carries eight instances of the block, each with its own memory
channels and its own shard of the tables. A table too large for one shard is
split by row ranges across several instances, its group. Every member of the
group runs the same forward job and reduces the rows that it holds, and each
member other than the table's home sends its partial of every bag of the
table to the home. The home adds the partials, applies the mean and the
output format and emits the vector. Only forward jobs exchange partials. A
backward job on each member trains the rows that the member holds.

The ports, registers and descriptor fields of this section are specified
ahead of the block. The exchange unit exists and is tested alone, but
``msm_top`` does not yet have these ports, and ``ID`` still reads the FP8
release's value 0x4D534D03.

Sharded tables
--------------

A forward table descriptor with ``sharded`` = 1 names the table's ``home``
and its ``members``, the home included. The table-list check fails with
``table_bad`` when the member mask lacks the home or this instance. Host
software gives every member the same job: the same ``B``, ``seq`` and table
list, and the same CSR arrays for the sharded tables. Each member maps the
whole table with the same ``D`` (see Remote ranges). The formats of the
members' ranges may differ, since partials travel as FP32.

On an instance that is a member but not the home, a bag of the table is a
member bag. It takes a bag slot and is reduced like any other bag, but its
bag sum goes to the home as a partial and it emits no vector. On the home,
each bag of the table waits for one packet from every other member and is
then completed as described under Arithmetic, Sharded bag result. A job
therefore emits no vector for a table homed elsewhere (see Job rules), and
the same table at two positions counts as two tables.

A job with sharded tables carries a 16-bit sequence number ``seq``. Host
software draws the numbers from one counter for every instance that exchanges
partials with another, one higher for each job with sharded tables, and each
instance runs its jobs with sharded tables in increasing ``seq`` order. An
instance skips the numbers of jobs it has no part in. Numbers compare by
serial arithmetic: ``a`` is older than ``b`` when ``(b - a) mod 2^16`` lies in
1 to 32,767, so the jobs in progress on the die must lie within 32,767
numbers of one another. Numbers kept per group are not enough when groups
overlap, because an instance in two groups sends its markers to every peer,
and a home of one group would take the other group's numbers for a newer job
and fail the instance.

Exchange ports
--------------

.. list-table:: Exchange stream signals
   :header-rows: 1
   :widths: 26 8 8 58

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``m_axis_xchg_tdata``
     - out
     - 512
     - header or data line
   * - ``m_axis_xchg_tdest``
     - out
     - 3
     - destination instance, equal to the header's ``dest``
   * - ``m_axis_xchg_tid``
     - out
     - 3
     - source instance, always ``i_instance_id``
   * - ``m_axis_xchg_tlast``
     - out
     - 1
     - last beat of a packet, the header when it has no data lines
   * - ``m_axis_xchg_tuser``
     - out
     - 1
     - 1 on a header beat, 0 on a data beat
   * - ``m_axis_xchg_tvalid``, ``m_axis_xchg_tready``
     - out, in
     - 1
     - handshake
   * - ``s_axis_xchg_*``
     - in
     - as above
     - receive side, with ``s_axis_xchg_tready`` an output

A packet is a header beat followed by its data beats. The send port offers
the beats of a packet in order and may lower ``tvalid`` between them, but
never interleaves the beats of two packets. The chip network delivers the
beats of one source to one destination in order, and may interleave the
beats of different sources at a receiver.

The receive port holds ``tready`` high in every cycle outside reset, because
every data packet has room reserved before it is sent (see Credits). It takes
the source of every beat from ``tid`` and ignores ``tdest``. It frames a
partial by the ``lines`` field of its header and does not check ``tlast``. A
header of any other kind is one beat, whatever its ``lines`` field holds.

Packets
-------

.. list-table:: Packet kinds
   :header-rows: 1
   :widths: 8 18 74

   * - Kind
     - Packet
     - Use
   * - 0
     - partial
     - a member bag's partial, or its empty or poisoned notice, sent to the
       home
   * - 1
     - credit return
     - receive-buffer lines freed at the receiver, returned to the sender
   * - 2
     - job marker
     - the sender has started the job ``seq``
   * - 3
     - sync
     - the sender has been reset, or answers a sync (see Sync)

.. list-table:: Header beat
   :header-rows: 1
   :widths: 12 10 78

   * - Field
     - Bits
     - Meaning
   * - ``kind``
     - 1:0
     - packet kind
   * - ``src``
     - 4:2
     - sending instance
   * - ``dest``
     - 7:5
     - destination instance
   * - ``seq``
     - 23:8
     - job sequence number (partial, marker)
   * - ``sample``
     - 47:24
     - sample of the bag (partial)
   * - ``tpos``
     - 55:48
     - table-list position of the bag (partial)
   * - ``empty``
     - 56
     - the member had no rows in the bag (partial)
   * - ``poison``
     - 57
     - the member's bag is poisoned (partial)
   * - ``lines``
     - 62:58
     - data beats that follow, 0 to 16 (partial)
   * - ``credit``
     - 71:64
     - lines returned, 1 to 128 (credit return)

Fields that a kind does not use, and bits 63 and 511 to 72, are zero when
sent and ignored when received. The receiver relies on ``tid`` and not on
``src`` or ``dest``.

A partial of a bag of a table with row length ``D`` has ``ceil(D / 16)`` data
lines, each 16 FP32 values with element ``16l + k`` at bits ``32k + 31`` to
``32k`` of line ``l``. Elements at and above ``D`` in the last line carry no
meaning, and the home ignores them. A poisoned bag is sent with ``poison`` =
1, ``empty`` = 0 and no data lines. A bag in which the member had no rows, and
which is not poisoned, is sent with ``empty`` = 1 and no data lines. A header
with both flags set is taken as poisoned.

Members
-------

A member sends exactly one partial to the home for each of its member bags,
the bag sum in FP32 with no mean and no rounding, as soon as the bag is
complete. Member bags leave in bag order, and they pass home bags that still
wait for their remote partials. A bag slot of a member bag is freed in bag
order, after the partial has been handed on.

When an instance reaches the first bag of a job with sharded tables, it sends
a job marker with the job's ``seq`` to every instance of ``XCHG_PEERS`` to
which it has sent its sync. Markers and partials leave in one stream in bag
order, so the marker of a job leaves after every partial of the jobs before
it and before every partial of the job. A partial that waits for credit holds
back the markers and partials behind it. A partial to an instance to which
no sync has been sent yet waits until the sync has been sent.

A job completes on a member when its vectors are out and the last beat of
every packet it sends has been accepted, in ring order as every job does.

Home
----

The home combines its bags of a sharded table in bag order. For each bag it
takes one packet from each other member, in ascending instance number, from
the head of that member's partition of the receive buffer. A packet is at the
head only once its last beat has arrived, and a partition whose only packet
is still arriving counts as empty. A home bag that is poisoned on the home
still takes its packets.

For each member ``s`` the home keeps ``started[s]``, the ``seq`` of the
newest marker from ``s``, which is not valid after reset or a sync from
``s``. The home's current job is the ``seq`` of its latest bag to start a
combine. The first row of the following table that matches decides what a
combine of job ``q`` does with member ``s``.

.. list-table:: Head of a member's partition at a combine
   :header-rows: 1
   :widths: 46 54

   * - Case
     - Outcome
   * - ``s`` has failed for job ``q``
     - nothing taken, bag poisoned
   * - head packet of a job older than ``q``
     - packet dropped, its lines returned; the head is examined again
   * - head packet of job ``q`` for this bag: a partial with the bag's
       ``sample`` and ``tpos`` and, unless it is empty or poisoned, the
       bag's line count
     - packet used and its lines returned once read; a poisoned partial
       poisons the bag
   * - head packet of job ``q`` for another bag
     - packet dropped, its lines returned; ``s`` fails for job ``q``
       (mismatch)
   * - head packet of a newer job, or partition empty while ``started[s]``
       is newer than ``q``
     - ``s`` fails for job ``q`` (newer)
   * - partition empty and ``started[s]`` equal to ``q``
     - wait; after ``XCHG_TIMEOUT`` cycles of this wait ``s`` fails for job
       ``q`` (timeout)
   * - partition empty and ``started[s]`` older than ``q`` or not valid
     - wait, with no limit

A marker of job ``q + 1`` leaves a member after its partials of job ``q``,
so an empty partition behind a newer marker holds nothing more of job ``q``.
The wait before a member's marker has no limit, because a member can be busy
with a long backward job or a job without sharded tables. The timeout count
starts at zero for each bag and member and counts the cycles in which the
combine waits on ``s`` with ``started[s]`` equal to ``q``. The member fails
once the count is at least a nonzero ``XCHG_TIMEOUT``.

Failure
  A member that fails for job ``q`` stays failed for the rest of the job.
  The bag being combined and every later bag of job ``q`` that needs it take
  nothing from it and are poisoned with ``remote_poison``. Its packets of
  job ``q`` are dropped at the head of its partition, as soon as the buffer's
  read side is free, and on arrival for those that arrive later. Their lines
  are returned, and each counts in ``XCHG_DROPS`` without a log entry. A
  failure is logged once per member and job. A combine of another job finds
  the member healthy.

Background drain
  While no combine reads the buffer, the home drops any head packet of a job
  older than its current job, or of the job for which its member has failed,
  returns its lines and counts it in ``XCHG_DROPS``.

Credits
-------

The receive buffer holds 1,024 lines in eight partitions of 128, partition
``s`` for the packets from instance ``s``. Every beat of a partial, its
header included, takes one line. Credit returns, markers and syncs take no
line and no credit, and are absorbed on arrival.

A sender holds 128 lines of credit toward each destination after reset, and
again each time it sends a sync to it. It starts a partial only when its
credit toward the home covers the whole packet, ``1 + lines``, and spends
that credit when it starts it. A home frees a packet's lines when it has read
the packet or dropped it, and adds them to the count owed to its source.
Whenever the count owed to a source is nonzero, the receiver sends it the
whole count in one credit return, once it has sent its own sync to that
source. The sender adds it to its credit. A credit return never raises the
credit above 128 while the reset rule of Clock and reset is kept.

The send port chooses each packet once the last beat of the packet before
it has been offered. It takes syncs first, then a marker at the head of the
member stream, then credit returns, and then a partial at the head of the
member stream, so a packet that becomes due while that beat waits for
``tready`` goes after the one chosen then. A sync to an instance waits while
the home reads a packet of that instance, so that the instance's new packets
find its partition empty. The order between destinations of one kind is
free.

A partial whose header arrives while its source's partition has fewer than
``1 + lines`` free lines is dropped whole without being written (overflow).
Its lines are not returned, because only a fault or a stale credit can cause
it, and it is logged with ``xchg_drop``. A partial of a job for which its
source has failed, and that fits, is dropped on arrival and its lines are
returned.

A header from a source whose partial is still expecting data beats cuts that
partial short (cut). The unfinished packet is dropped, its written lines are
freed without a credit return, since the reset that cut it restores the
sender's credit, and it is logged with ``xchg_drop``. A partial that was
already being dropped on arrival (overflow or a failed job) is not logged or
counted again when a header cuts it. The new header is then taken as usual.
A data beat from a source with no partial open is discarded.

Sync
----

After reset the unit waits for every source. Every beat from a source in the
wait is discarded, without a count or log entry, until a sync from that
source arrives, which ends the wait and needs no answer. The unit sends no
partial, marker or credit return to an instance before it has sent its own
sync to it.

Software enables the exchange once after each reset by writing 1 to
``XCHG_CTRL.enable``, and the unit then sends a sync to every instance of
``XCHG_PEERS``. A sync that arrives from a source outside the wait means that
the source has been reset. The unit then clears the source's partition,
discarding every packet buffered or partly received from it, and zeroes the
lines owed to it. It fails the source for the current job, logs the sync and
answers with a sync of its own. A partition cleared this way returns no
lines, and its packets do not count in ``XCHG_DROPS``. Answers are sent only
while the exchange is enabled, and at most one sync is pending toward each
instance, so an answer owed when the exchange is enabled goes out as that
instance's sync.

Host software sets ``XCHG_PEERS`` on every member of a group to include every
instance that shares a sharded table with it, before it enables the
exchange. It enables the exchange on every instance and waits until each
shows every instance of its ``XCHG_PEERS`` in ``XCHG_STATUS.synced`` before it
queues a job with sharded tables. A marker sent before then reaches only the
instances that have had the sender's sync, and the other homes wait on the
sender for that job with no limit. An instance left out of another's
``XCHG_PEERS`` gets no sync from it, other than the answer to a sync of its
own that arrives outside the wait. A member's partials to a home missing
from its mask then wait for good, and a home returns no credit to a member
missing from its mask, whose partials stop once its 128 lines are spent.

A packet, credit return or marker that the network still holds from before a
reset is discarded by a receiver in its wait, or arrives before the sync that
resets its effect, so it never reaches a later job. This holds for a reset of
the whole group and for one instance reset alone (see Clock and reset).

A job with sharded tables that one member aborts at its table-list check
sends no marker and no partial from that member. The homes' bags of the job
wait on that member until it starts a later job with sharded tables, whose
marker fails it for the job (newer). A job that the home aborts leaves the
members' packets of that job in the partitions until the home starts a bag of
a later job, which drops them, and members that run out of credit meanwhile
wait.

On-chip tier load port
======================

The load port reads and writes the on-chip tier. Byte address ``a`` maps to
tier line ``a / 64``, and beat ``k`` of a burst addresses
``(addr & ~63) + 64k``. Only INCR bursts of 64-byte beats are supported.
As AXI requires, a burst must not cross a 4 KB boundary, so it has 1 to 64
beats. The response to a burst that crosses 4 KB is not defined.

A beat whose 64 strobes are all high replaces the line without reading it.
Any other strobe pattern is a read-modify-write of the whole line, in which
bytes with strobe low keep their contents. A beat with no strobe high neither
reads nor writes the line. The write response of a burst is returned after
every beat has been written, so a read or row read issued after the response
sees the new data. Read data of one burst returns in order, and bursts are
answered in the order accepted, independently on the read and write channels.
Row reads never delay a load-port beat, because they keep off the bank of a
load-port access. A load-port beat waits at most 12 cycles for its access to
the tier, which the port's reads and writes share with scrubs and optimizer
writes.

.. list-table:: Load-port responses
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Response
   * - INCR, size 6, every beat inside the tier
     - OKAY
   * - ``awsize`` or ``arsize`` other than 6, or burst type other than INCR
     - SLVERR; no beat written, read beats return zero data
   * - beats at or beyond ``TIER_LINES * 64``
     - those beats are not written and reads return zero data with DECERR;
       the write response is DECERR when any beat was beyond the tier
   * - read of a line with an uncorrectable word
     - SLVERR on that beat (data as given under ECC)
   * - write beat whose strobes cover some but not all of the eight bytes of
       an uncorrectable word
     - the write response is SLVERR (see ECC)

ECC
---

Each 64-bit word of the tier (eight per line) carries its own (72,64) SECDED
code. The check bits are not visible at the ports. Every read of a line (row
read, load read or the read of a read-modify-write) checks all eight words and
returns each word according to its own state: a clean word as stored, a
correctable word corrected, and an uncorrectable word with its stored data
bits, errors included.

A read with at least one corrected word counts once in ``ECC_CORR`` and
records its line in ``ECC_ADDR``. A read with at least one uncorrectable word
counts once in ``ECC_UNCORR``, so a read of a line holding both counts in
both. An uncorrectable word poisons the bag of a row read (``ecc_uncorr``).
On the load port it is reported only by the response, and no ECC event of
the load port writes an error-log entry.

A row read or load read with a corrected word queues a scrub, which writes
the line back as it was read: corrected words with their corrected code,
clean words unchanged, and uncorrectable words with their raw stored data and
check bits, so they stay detectably bad. A queued scrub is written within 90
cycles of the read that queued it, unless a write of its line cancels it
first. A line read again before its scrub is written is corrected and counted
again. A scrub waits for the small scrub queue in a register of the read path
that found the error (two paths for row reads and one for load reads), and a
scrub that finds that register still holding an earlier scrub is dropped, so
the line keeps its error until a later read corrects it and queues a new
scrub. The first read of a line after an error appears is therefore always
corrected and counted, and each later read counts only if it comes before a
scrub of the line has been written.

A load read of a line holding one correctable and one uncorrectable word thus
returns SLVERR with the correctable word corrected and the uncorrectable word
as stored, counts once in ``ECC_CORR`` and once in ``ECC_UNCORR``, sets
``ECC_ADDR`` to the line, and queues a scrub that repairs the correctable word
and keeps the uncorrectable one.

A scrub never puts back data older than a load write. Once a write beat has
been written, every read of the line returns its data until the line is
written again. To this end a load-port write cancels every scrub of its line
whose read came before the write, whether the scrub is still between its read
and the queue or waiting in the queue. A scrub queued by a read after the
write is kept.

The outcome of a write beat over a line with errors depends on its strobes.

.. list-table:: Load write beats over a line with errors
   :header-rows: 1
   :widths: 16 30 38 16

   * - Strobes
     - Read of the line
     - Line afterwards
     - Response
   * - all 64 high
     - none
     - new data with a fresh code in every word
     - OKAY
   * - none high
     - none, so nothing is counted and no scrub is queued or cancelled
     - unchanged, errors included
     - OKAY
   * - any other pattern
     - checked and counted like any read, but queues no scrub
     - clean words, and correctable words once corrected, merged with their
       strobed bytes under a fresh code; an uncorrectable word with all eight
       strobes high takes the new data under a fresh code; any other
       uncorrectable word keeps its raw stored data and check bits, and its
       strobed bytes are discarded
     - SLVERR when strobed bytes were discarded, otherwise OKAY

An uncorrectable word whose strobes are all low is therefore kept without an
error response, and only a write of all eight bytes of the word repairs it.

SRAM contents are unknown after power-up, so software must initialize every
line it uses with a full-line write before any row read of it.

Registers
=========

The register port is AXI4-Lite with a 16-bit byte address and 32-bit data.
Address bits 1:0 are ignored. The port answers OKAY except where stated.

.. list-table:: Access rules
   :header-rows: 1
   :widths: 22 78

   * - Case
     - Rule
   * - byte strobes
     - every write must have all four strobes high; a write with any strobe
       low is refused
   * - RO register written
     - refused
   * - WO register read
     - SLVERR, returns 0
   * - reserved bits
     - read 0, writes ignored
   * - unmapped address
     - SLVERR; reads return 0
   * - refused write
     - SLVERR, no state changes
   * - write order
     - writes take effect in the order accepted, and the write response is
       returned after the write has taken effect
   * - read and write in the same cycle
     - a read of a location written in the same cycle returns the old or the
       new value, order free

.. list-table:: Register map
   :header-rows: 1
   :widths: 16 20 8 14 42

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x0000
     - ``ID``
     - RO
     - 0x4D534D03
     - block identifier and major version
   * - 0x0004
     - ``CTRL``
     - RW
     - 0
     - enable, stop, scheduler override
   * - 0x0008
     - ``STATUS``
     - RO
     - 0x1
     - idle and halted
   * - 0x000C
     - ``RING_PROD``
     - RW
     - 0
     - job ring producer index
   * - 0x0010
     - ``RING_CONS``
     - RO
     - 0
     - job ring consumer index
   * - 0x0014
     - ``MERGE_WINDOW``
     - RW
     - see text
     - miss-merge window in landing lines
   * - 0x0018
     - ``SCHED_MARGIN``
     - RW
     - 64
     - scheduler margin in landing lines
   * - 0x0020
     - ``MAP_META``
     - RW
     - 0
     - staged ``D``, range count and exponent offset
   * - 0x0024
     - ``MAP_CMD``
     - RW
     - 0
     - map commit or read-back command
   * - 0x0100 + 4w
     - ``MAP_STAGE[w]``, w = 0 to 47
     - RW
     - unknown
     - staged map word
   * - 0x0200 + 4e
     - ``JOB_STATUS[e]``, e = 0 to 63
     - RO
     - unknown
     - status of the last job completed in entry ``e``
   * - 0x0400
     - ``IRQ_STATUS``
     - W1C
     - 0
     - interrupt status
   * - 0x0404
     - ``IRQ_ENABLE``
     - RW
     - 0
     - interrupt enable
   * - 0x0410
     - ``ERRLOG_COUNT``
     - RO
     - 0
     - entries in the error log, 0 to 32
   * - 0x0414
     - ``ERRLOG_OVERFLOW``
     - RO
     - 0
     - entries dropped because the log was full
   * - 0x0418
     - ``ERRLOG_HEAD0``
     - RO
     - 0
     - oldest entry, first word
   * - 0x041C
     - ``ERRLOG_HEAD1``
     - RO
     - 0
     - oldest entry, second word
   * - 0x0420
     - ``ERRLOG_POP``
     - WO
     - 0
     - any write removes the oldest entry
   * - 0x0424
     - ``ECC_ADDR``
     - RO
     - 0
     - tier line of the latest corrected read
   * - 0x0440 to 0x047C
     - counters
     - RO
     - 0
     - performance and event counters
   * - 0x0480
     - ``LAND_OCC``
     - RO
     - 0
     - landing lines in use, summed every cycle
   * - 0x0484
     - ``LAND_PEAK``
     - RW
     - 0
     - highest landing lines in use
   * - 0x0488 to 0x0494
     - counters
     - RO
     - 0
     - backward-job rows and table-port writes
   * - 0x04A0
     - ``XCHG_CTRL``
     - RW
     - 0
     - exchange enable, not in this release, so the address is unmapped
       (see Exchange between instances)
   * - 0x04A4
     - ``XCHG_PEERS``
     - RW
     - see text
     - instances that get syncs and markers, not in this release, so the
       address is unmapped
   * - 0x04A8
     - ``XCHG_TIMEOUT``
     - RW
     - 0x00100000
     - limit of a home bag's wait on a started member, in cycles, not in
       this release, so the address is unmapped
   * - 0x04AC
     - ``XCHG_STATUS``
     - RO
     - see text
     - instance number, home wait and synced sources, not in this release,
       so the address is unmapped
   * - 0x04C0 to 0x04E4
     - counters
     - RO
     - 0
     - exchange packets, waits, failures and drops, not in this release,
       so the addresses are unmapped
   * - 0x1000 + 64e + 4w
     - ``RING[e][w]``
     - RW
     - unknown
     - job ring, entry ``e``, word ``w``

Every other address in 0x0000 to 0xFFFF is unmapped.

ID
--

.. list-table::
   :header-rows: 1
   :widths: 18 10 14 58

   * - Field
     - Bits
     - Value
     - Meaning
   * - ``major``
     - 7:0
     - 0x03
     - major version of the release
   * - ``block``
     - 31:8
     - 0x4D534D
     - block identifier, "MSM" in ASCII

Release 1.0 read 0x4D534D01, and release 2.0, with the register map and
descriptors of backward jobs, 0x4D534D02. The map entry of the FP8 formats
(the three-bit range format and ``exp_offset``) makes this major version 3,
read as 0x4D534D03. A minor release that keeps the register map keeps the
value of ``major``.

CTRL
----

.. list-table::
   :header-rows: 1
   :widths: 18 10 10 62

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``enable``
     - 0
     - 0
     - jobs are taken from the ring only while 1
   * - ``stop``
     - 1
     - 0
     - while 1 no further job is taken; jobs already taken complete
   * - ``full_credit``
     - 2
     - 0
     - 1 replaces the scheduler's prediction with the full credit window;
       results are unchanged

Clearing ``enable`` or setting ``stop`` takes effect for every job not yet
taken when the write response is returned. A job taken before runs to
completion. From that response on, no table-list read is issued until intake
reopens.

STATUS
------

.. list-table::
   :header-rows: 1
   :widths: 18 10 10 62

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``idle``
     - 0
     - 1
     - every job taken has completed, no transaction is outstanding on the
       host, table or load ports (table-port writes included), no stream
       beat is pending, the landing buffer has freed every line, and the
       exchange unit (not in this release) holds no member item and no
       packet partly or wholly waiting to be sent
   * - ``halted``
     - 1
     - 0
     - ``CTRL.stop`` is 1 and ``idle`` is 1; the block may then be reset alone

Landing slots are freed in issue order, so a slot that a late merged row
held keeps the slots behind it, and ``idle`` can stay 0 for some cycles after
the last job completes, while those slots are freed. The growth of
``LAND_OCC`` between two reads shows the lines still held.

Jobs waiting in the ring but not taken do not clear ``idle``, except that
``idle`` reads 0 while intake is open and the table list of such a job is
being read or checked, and stays 0 until every table-list read issued for it
has completed. Because no table-list read is issued while ``CTRL.stop`` is
1, ``RING_PROD`` writes made after ``halted`` reads 1 leave ``idle`` and
``halted`` at 1, and the block may still be reset alone.

RING_PROD and RING_CONS
-----------------------

Both hold a 7-bit index in bits 6:0. ``RING_CONS`` advances only when a job
completes. A write to ``RING_PROD`` is accepted only when
``(new - RING_CONS) mod 128 <= 64`` and
``(new - RING_CONS) mod 128 >= (old - RING_CONS) mod 128``, that is when the
ring does not overflow and the index does not move back. Otherwise it is
refused with SLVERR. From the write response on, the new entries belong to the
engine.

A write to a ring word of an entry owned by the engine is refused with
SLVERR. Reads of ring entries are always allowed and return the stored
words.

MERGE_WINDOW and SCHED_MARGIN
-----------------------------

Both hold an 11-bit count of landing-buffer lines in bits 10:0, and neither
affects any result.

``MERGE_WINDOW`` bounds the miss merge. An off-chip row joins a read already
in flight for the same line only when that read's first landing line is at
most ``MERGE_WINDOW`` lines behind the next line to be allocated, the read
covers exactly as many lines as the row, and fewer than eight rows have
already joined it. The value 0 disables merging. The reset value is 3/16 of
the landing buffer's lines, 192 at full size (64 KB) and 48 at the reduced
size (16 KB).

``SCHED_MARGIN`` is added to the scheduler's prediction of the lines the
off-chip reducer consumes over one memory latency, and sets how far the issue
point may run ahead of the reducer. Its reset value is 64.

MAP_META and MAP_CMD
--------------------

.. list-table:: MAP_META
   :header-rows: 1
   :widths: 18 10 10 62

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``count``
     - 4:0
     - 0
     - range count, 0 to 16
   * - ``dim``
     - 13:5
     - 0
     - ``D``, 0 to 256 (a larger value is held but refuses a commit)
   * - ``exp_offset``
     - 18:14
     - 0
     - ``k`` of the table's FP8 ranges, two's complement, -16 to 15

.. list-table:: MAP_CMD
   :header-rows: 1
   :widths: 18 10 10 62

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``table``
     - 7:0
     - 0
     - table number
   * - ``copy``
     - 8
     - 0
     - map copy
   * - ``write``
     - 9
     - 0
     - 1 commits the staging registers, 0 reads the entry back into them
   * - ``busy``
     - 31
     - 0
     - 1 while a command is in progress; the value written is ignored

Every ``MAP_CMD`` write starts a command unless it is refused. Only commits
can be refused, and a read-back never is. The write response returns when the
command has completed, so a later access sees its effect. ``busy`` can read 1
only to a read issued while the write is in progress. ``table``, ``copy`` and
``write`` read back the last command started, so a refused commit leaves them
unchanged.

XCHG_CTRL, XCHG_PEERS and XCHG_TIMEOUT
--------------------------------------

These registers are not in this release, so their addresses are
unmapped (see Exchange between instances).

.. list-table::
   :header-rows: 1
   :widths: 24 10 16 50

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``XCHG_CTRL.enable``
     - 0
     - 0
     - 1 enables the exchange (see Exchange between instances, Sync)
   * - ``XCHG_PEERS.peers``
     - 7:0
     - all but this instance
     - bit ``i`` for instance ``i``
   * - ``XCHG_TIMEOUT.cycles``
     - 31:0
     - 0x00100000
     - limit of a home bag's wait on a member that has started the job, 0
       for no limit

A write of 1 to ``XCHG_CTRL.enable`` while it is 0 enables the exchange and
queues a sync to every instance of ``XCHG_PEERS``. A write of 0 while it is
1 is refused with SLVERR, so the exchange stays enabled until reset. Other
writes change nothing.

``XCHG_PEERS`` resets to 0xFF with the bit of ``i_instance_id`` clear, and
the bit of this instance is ignored. The mask is read when the exchange is
enabled and at every job marker, so a later write changes only the
instances that later markers go to.

``XCHG_TIMEOUT`` is compared with the running count in every cycle, so a
write that lowers it below a count fails that member at once.

XCHG_STATUS
-----------

This register is not in this release, so its address is unmapped (see
Exchange between instances).

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Bits
     - Meaning
   * - ``instance``
     - 2:0
     - ``i_instance_id``
   * - ``waiting``
     - 3
     - 1 while a combine waits on a member's packet
   * - ``source``
     - 6:4
     - the member waited on, valid while ``waiting`` is 1
   * - ``synced``
     - 15:8
     - bit ``s`` is 1 once a sync from instance ``s`` has arrived since
       reset, 0 while ``s`` is in the wait

Every field but ``instance`` reads 0 after reset.

JOB_STATUS
----------

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Bits
     - Meaning
   * - ``err``
     - 12:0
     - job error causes, 0 for success (bit layout as in the Errors table)
   * - ``tag``
     - 31:16
     - job tag

The job error causes are ``tlist_resp`` and ``table_bad`` for an aborted job,
``out_resp`` for a failed output write and ``wr_resp`` for a failed row or
state write of a backward job. The exchange causes (bits 13 to 15) never
appear in ``JOB_STATUS``. Skipped rows of a backward job do not set
bits in ``JOB_STATUS``. Poisoned bags do not set bits in
``JOB_STATUS``. They are reported by ``tuser``, the bitmap and the error log.

Interrupts
----------

.. list-table:: IRQ_STATUS and IRQ_ENABLE
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Bits
     - Set by
   * - ``job_done``
     - 0
     - completion of a job whose descriptor has ``irq_en`` = 1
   * - ``error``
     - 1
     - every error-log entry, including entries dropped because the log is
       full

``o_irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is nonzero, and follows
it one cycle later. A status bit
that is set and cleared in the same cycle stays set.

Error log
---------

The error log is a queue of 32 entries. ``ERRLOG_COUNT`` holds the number of
entries (0 to 32) in bits 5:0. ``ERRLOG_HEAD0`` and ``ERRLOG_HEAD1``
show the oldest entry and read 0 when the log is empty. A write to
``ERRLOG_POP`` removes the oldest entry and has no effect on an empty log.

.. list-table:: Error-log entry
   :header-rows: 1
   :widths: 18 14 68

   * - Word
     - Bits
     - Field
   * - ``ERRLOG_HEAD0``
     - 7:0
     - table number (0 where the entry concerns no table)
   * - ``ERRLOG_HEAD0``
     - 31:8
     - sample, or the unique row's position ``u`` for a row of a backward
       job (0 where the entry concerns neither)
   * - ``ERRLOG_HEAD1``
     - 15:0
     - causes (bit layout as in the Errors table)
   * - ``ERRLOG_HEAD1``
     - 31:16
     - job tag

The exchange unit, not in this release (see Exchange between instances),
writes entries of its own, with ``xchg_fail`` or ``xchg_drop`` as their only
cause, and no other entry carries either cause. Such an entry names the
member and the reason instead of a table, and the job's ``seq`` instead of
its tag.

.. list-table:: Exchange entry
   :header-rows: 1
   :widths: 18 14 68

   * - Word
     - Bits
     - Field
   * - ``ERRLOG_HEAD0``
     - 2:0
     - member instance (the packet's source for a drop)
   * - ``ERRLOG_HEAD0``
     - 5:3
     - reason: 0 timeout, 1 mismatch, 2 newer, 3 sync (``xchg_fail``); 4
       overflow, 5 cut (``xchg_drop``)
   * - ``ERRLOG_HEAD0``
     - 31:8
     - sample of the home bag for a timeout, mismatch or newer; of the
       dropped packet's header for an overflow or cut; 0 for a sync
   * - ``ERRLOG_HEAD1``
     - 15:0
     - causes, bit 13 or bit 15 alone
   * - ``ERRLOG_HEAD1``
     - 31:16
     - ``seq`` of the home bag's job; of the dropped packet's header; of the
       current job for a sync (0 before the home's first combine)

A failure (timeout, mismatch or newer) writes one entry per member and job.
Every sync that arrives outside the wait writes one entry, also when it
fails no job. Each overflow and cut writes one entry.

An entry that arrives while the log holds 32 entries is dropped and counts in
``ERRLOG_OVERFLOW`` (32 bits, wrapping). A pop in the same cycle does not
make room for it. Entries of poisoned bags appear in output order. The order between entries
from different sources (aborted jobs, poisoned bags, output write errors) is
free.

Counters
--------

Every counter is 32 bits, read-only, reset to 0 and wrapping.

.. list-table:: Counters
   :header-rows: 1
   :widths: 12 20 68

   * - Offset
     - Name
     - Counts
   * - 0x0440
     - ``CYCLES``
     - clock cycles since reset
   * - 0x0444
     - ``ON_BUSY``
     - cycles in which the on-chip reducer has a bag in progress
   * - 0x0448
     - ``ON_STALL``
     - ``ON_BUSY`` cycles in which no on-chip row data is offered to it
   * - 0x044C
     - ``OFF_BUSY``
     - cycles in which the off-chip reducer has a bag in progress
   * - 0x0450
     - ``OFF_STALL``
     - ``OFF_BUSY`` cycles in which no off-chip row data is offered to it
   * - 0x0454
     - ``OFF_WAIT``
     - cycles in which the next off-chip row to be reduced has been issued
       but has not fully landed
   * - 0x0458
     - ``ON_ROWS``
     - rows dispatched to the on-chip tier
   * - 0x045C
     - ``OFF_ROWS``
     - rows dispatched to the off-chip path
   * - 0x0460
     - ``BAGS``
     - vectors released, poisoned ones included, and member bags released
       (not in this release)
   * - 0x0464
     - ``MERGES``
     - off-chip rows that joined a read in flight instead of issuing one
   * - 0x0468
     - ``ECC_CORR``
     - tier line reads with at least one corrected word
   * - 0x046C
     - ``ECC_UNCORR``
     - tier line reads with at least one uncorrectable word
   * - 0x0470
     - ``TBL0_BEATS``
     - read data beats accepted on table port 0
   * - 0x0474
     - ``TBL1_BEATS``
     - read data beats accepted on table port 1
   * - 0x0478
     - ``OUT_STALL``
     - cycles with ``m_axis_out_tvalid`` high and ``tready`` low
   * - 0x047C
     - ``ERRORS``
     - error-log entries generated, dropped ones included
   * - 0x0488
     - ``ROWS_UPDATED``
     - rows of backward jobs whose row and state writes have all been issued
   * - 0x048C
     - ``ROWS_SKIPPED``
     - rows of backward jobs skipped because of an error
   * - 0x0490
     - ``TBL0_WRITES``
     - write bursts accepted on table port 0
   * - 0x0494
     - ``TBL1_WRITES``
     - write bursts accepted on table port 1
   * - 0x04C0
     - ``XCHG_PKT_SENT``
     - packets sent on ``m_axis_xchg``, every kind, not in this release
   * - 0x04C4
     - ``XCHG_LINES_SENT``
     - beats sent on ``m_axis_xchg``, headers included, not in this release
   * - 0x04C8
     - ``XCHG_PKT_RECV``
     - headers received from sources not in the wait, and syncs that end
       a wait, not in this release
   * - 0x04CC
     - ``XCHG_LINES_RECV``
     - beats received from sources not in the wait, and syncs that end a
       wait, not in this release
   * - 0x04D0
     - ``XCHG_HOME_WAIT``
     - cycles in which a combine waits on a member's packet, not in this
       release
   * - 0x04D4
     - ``XCHG_CREDIT_WAIT``
     - cycles in which the partial at the head of the member stream waits
       for credit, not in this release
   * - 0x04D8
     - ``XCHG_TIMEOUTS``
     - failures by timeout, not in this release
   * - 0x04DC
     - ``XCHG_FAILURES``
     - failures of a member for a job, every reason, once per member and
       job, not in this release
   * - 0x04E0
     - ``XCHG_SYNCS``
     - syncs that arrived outside the wait, not in this release
   * - 0x04E4
     - ``XCHG_DROPS``
     - partials dropped: of an older job, of a failed job, mismatched,
       overflowing or cut, not in this release

Row counts exclude rows with an address error and rows in remote ranges (not
in this release). They include the target rows, state lines and gradient rows
of backward jobs, each on its tier. ``BAGS`` counts the bags of backward jobs
as well. The busy, stall and wait counters count backward jobs as forward
ones. ``ECC_ADDR`` holds the tier line of the most recent read with a
corrected word in bits 31:0, and 0 until the first. A read whose errors are
all uncorrectable does not change it.

Two registers follow the occupancy of the landing buffer. A line is in use
from the cycle a fresh row is issued with it until the cycle its slot is
freed after the last reader. ``LAND_OCC`` adds the number of lines in use to
itself every cycle, 32 bits and wrapping, so the mean occupancy over a window
is the difference of two reads divided by the difference of ``CYCLES``.
``LAND_PEAK`` (bits 10:0) holds the highest number of lines in use seen since
reset or since it was last written. A write of any value sets it to the lines
in use in that cycle.

Errors
======

Every error other than a corrected ECC error writes one error-log entry and
sets ``IRQ_STATUS.error``. A poisoned bag leaves as an all-zero vector marked
as poisoned, in its normal place in the output order, and its log entry is
written when it is released, with the union of its causes. Poisoning never
changes the number or order of vectors.

.. list-table:: Error causes
   :header-rows: 1
   :widths: 6 13 41 40

   * - Bit
     - Cause
     - Detected when
     - Effect
   * - 0
     - ``row_resp``
     - any beat of an off-chip row read has SLVERR or DECERR
     - every bag that consumes the read's data is poisoned, including bags
       whose row joined the read in flight
   * - 1
     - ``ecc_uncorr``
     - a line of an on-chip row has an uncorrectable word
     - the row's bag is poisoned
   * - 2
     - ``row_addr``
     - an index is outside the table's ranges, an off-chip row crosses a
       4 KB page, an on-chip row runs past the tier, or an index lies in a
       remote range of a table that the job does not mark as sharded (not
       in this release)
     - the row is not read; its bag is poisoned
   * - 3
     - ``bag_bad``
     - ``offsets[s+1] < offsets[s]`` or ``n`` above 1,024
     - bag poisoned, its indices and weights not read
   * - 4
     - ``csr_resp``
     - a beat carrying ``offsets[s]``, ``offsets[s+1]``, or an index or
       weight of the bag has a response other than OKAY
     - bag poisoned; an offsets error reads none of its indices and is the
       bag's only cause, and an index or weight error leaves out only the
       rows whose index or weight came in that beat, so the bag's other rows
       are read as usual and their own causes join the bag's
   * - 5
     - ``tlist_resp``
     - a table-list beat has a response other than OKAY
     - job aborted, one log entry (sample 0, table 0)
   * - 6
     - ``table_bad``
     - ``T`` outside 1 to 256, pooling mode 3, a table with ``D`` = 0 in
       the job's copy, or a sharded descriptor whose member mask lacks its
       home or this instance (not in this release)
     - job aborted, one log entry (sample 0, table number of the first bad
       descriptor, 0 when ``T`` is invalid)
   * - 7
     - ``out_resp``
     - a memory-mode write response is SLVERR or DECERR
     - job completes with the error, one log entry per job (sample 0, table
       0)
   * - 8
     - ``ref_bad``
     - a reference of a backward job's unique row is ``G`` or above
     - the row is not updated (see Skipped rows)
   * - 9
     - ``row_order``
     - a unique row is not above the previous entry of its array
     - the row is not updated
   * - 10
     - ``target_fmt``
     - a backward job's target row has a format that cannot be trained
     - the row is not updated
   * - 11
     - ``stride_short``
     - a backward job's target row's range has a stride below the row's lines
     - the row is not updated
   * - 12
     - ``wr_resp``
     - a table-port write response is SLVERR or DECERR
     - job completes with the error, one log entry per failing write, the
       row's contents unknown
   * - 13
     - ``xchg_fail``
     - at a home, a member fails for a job (timeout, mismatch or newer), or
       a sync arrives outside the wait, not in this release (see Exchange
       between instances)
     - one exchange entry; the home bags that need the member for the rest
       of the job are poisoned with ``remote_poison``
   * - 14
     - ``remote_poison``
     - a home bag takes a poisoned partial, or a member it needs has failed
       for its job, not in this release (see Exchange between instances)
     - bag poisoned; the member logs its own causes when it releases its
       bag
   * - 15
     - ``xchg_drop``
     - a partial arrives beyond its source's free lines (overflow), or a
       header cuts short a partial of the same source (cut), not in this
       release (see Exchange between instances)
     - packet dropped, one exchange entry

A poisoned member bag (not in this release) writes its entry on the member
when it is released, although it emits no vector there.

In a backward job, ``bag_bad``, ``csr_resp``, ``row_addr``, ``row_resp``
and ``ecc_uncorr`` keep their meaning for the row's own reads and skip the
row instead of poisoning a vector (see Skipped rows).

Corrected ECC errors, refused register writes and load-port errors are not
logged. Load-port errors are reported in the load port's responses.

Because merges are invisible in results, a testbench that injects row errors
by address (every read of a chosen line answers with an error) obtains the
same poisoned bags whether or not rows merged. An injection that depends on
the transaction can poison a bag whose row merged into the failing read.

Concurrent requests
===================

.. list-table:: Requests meeting on one address or resource
   :header-rows: 1
   :widths: 32 68

   * - Case
     - Outcome
   * - ring-entry write and engine ownership
     - a write to an entry that belongs to the engine is refused with
       SLVERR; ownership starts with the response of the ``RING_PROD`` write
       and ends when ``RING_CONS`` passes the entry. In the cycle in which
       ``RING_CONS`` passes the entry, a write that takes effect in that very
       cycle is either accepted or refused, order free
   * - ``RING_PROD`` update and job intake
     - new entries may be taken from the cycle after the write takes effect;
       a write that would move the index back or overflow is refused
   * - map commit and a queued or draining job
     - refused with SLVERR when any owned ring entry names the copy; a commit
       followed by a ``RING_PROD`` write is seen by the new jobs because
       writes take effect in order. In the cycle in which the last job naming
       the copy completes, a commit that takes effect in that very cycle is
       either accepted or refused, order free
   * - map read-back and a register read of the staging registers
     - order free; the staging registers hold the entry once the read-back
       command has completed
   * - ``CTRL.stop`` and a job being taken
     - a job taken before the write response completes normally; no job is
       taken after it; a job whose table list is being read is not taken,
       stays in the ring and has its list read again when intake reopens
   * - two jobs back to back
     - job ``j + 1`` may be read and processed while ``j`` drains; vectors and
       completions keep job order
   * - load write, scrub and row read of the same line
     - no scrub puts back data older than the write (see ECC);
       row reads and load reads in flight during a load write to the same
       line see old or new data per line, order free; software must not
       overwrite rows that a queued or running job reads
   * - load write and load read of the same line
     - order free unless the read is issued after the write response
   * - reads of a line with a correctable error and its scrub
     - the first read is corrected and counted. A later read counts again
       if it comes before the scrub is written or after a dropped scrub, so
       ``ECC_CORR`` grows by one up to the number of reads, order free
   * - reads of several lines with correctable errors close together
     - ``ECC_ADDR`` ends with one of those lines, order free
   * - a row duplicated within a bag or across bags in flight
     - result identical to separate reads; merges are invisible
   * - error log full
     - entry dropped, ``ERRLOG_OVERFLOW`` and ``ERRORS`` count it,
       ``IRQ_STATUS.error`` is set
   * - several log entries in one cycle
     - all are counted; order between sources is free
   * - interrupt set and W1C clear in one cycle
     - the bit stays set
   * - a backward job and the jobs before and after it
     - the backward job reads no row before every earlier job has completed,
       and the next job reads no row before it has completed; table lists
       and arrays may be read meanwhile
   * - the state line read for one unique row and the state write of
       another row to the same line
     - order free; the two touch different bytes, so both rows see the
       state before the job
   * - a unique row listed twice in one table's array
     - the second entry fails ``row_order`` and is skipped
   * - two tables of one backward job sharing storage, or gradient or state
       arrays overlapping a table
     - not allowed; the outcome for the rows concerned is undefined
   * - load-port write to the tier during a backward job
     - not allowed; the outcome for the job's on-chip rows is undefined
   * - load-port read or forward row read of a row that a backward job
       updates
     - a forward job cannot overlap it; a load read sees old or new data per
       line, order free
   * - a sync from a member while a combine waits on that member (not in
       this release)
     - the sync fails the member for the combine's job, so the bag takes
       nothing from it and is poisoned with ``remote_poison``; one entry
       (sync). When the combine has already begun to read a packet of that
       member, the bag either uses the packet or is poisoned, order free
   * - a credit return from an instance and the start of a partial to it
       in one cycle (not in this release)
     - both take effect; the partial is checked against the credit before
       the return, and the returned lines can be spent from the next cycle
   * - a credit return owed to an instance and a partial to it, both ready
       when the send port chooses its next packet (not in this release)
     - the credit return is sent first
   * - a marker of job ``q + 1`` and a partial of job ``q`` from one member
       (not in this release)
     - the marker follows the partial on the network and is absorbed on
       arrival, while the partial waits in the partition and is used for
       job ``q``; the newer rule applies only once the partition holds
       nothing of job ``q``. A marker that arrives in the cycle in which a
       combine finds the partition empty moves the start of the timeout
       count, or the failure, by at most one cycle
   * - a sync and a partly received partial of the same source (not in this
       release)
     - the partial is dropped as cut, with an entry and a count in
       ``XCHG_DROPS``, and the sync clears the partition and fails the source
       with an entry of its own; the two entries appear in either order
   * - an overflow check and a background drain of the same partition in
       one cycle (not in this release)
     - the header is checked against the free lines at the start of the
       cycle, so lines that the drain frees in that cycle do not count for
       it
   * - a member's failure for job ``q`` and an arriving partial of job
       ``q`` from it (not in this release)
     - the partial is dropped, on arrival when its header comes after the
       failure and at the head when it came before, either way for a header
       in the failure's cycle; its lines are returned, it counts once in
       ``XCHG_DROPS`` and it is not logged
   * - a sync answer owed to an instance and the enable's sync to it (not
       in this release)
     - one sync is sent
