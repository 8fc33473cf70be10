===========================
Misima-EGR architecture
===========================

Misima-EGR splits every bag into its on-chip and off-chip rows and reduces
the two parts on separate paths. The front end fetches the CSR arrays, looks
up each row in the placement map and dispatches it to its tier. On-chip rows
are read from 16 SECDED-protected SRAM banks. Off-chip rows pass through the
lookahead scheduler, which paces their reads, and the read engine, which
spreads them over two table ports; their data lands in the landing buffer,
where a row already in flight can be shared. Each path has its own reducer.
The bag merger adds the two path partials of a bag, applies the pooling mode
and output format, and releases bags in order to the output stage.

The behaviour at the ports and registers is specified in the interface
specification. This document describes how the units produce it.

.. code-block:: text

   s_axil ----> msm_regs ----> msm_frontend ----------------- close records ----------.
                  |  ^          |  CSR reads (m_axi_host)                             |
                  v  |          |  lookup, bag split, tier tags                       v
             msm_placement <----+                                                msm_merger --> msm_output --> m_axis_out
                                |                                                  ^    ^           |
                                +-- on-chip rows --> msm_onchip --> msm_reducer ---'    |           '--> m_axi_host (writes)
   s_axi_load ------------------------------------> (banks, ECC)    (on)                |
                                |                                                       |
                                '-- off-chip rows -> msm_sched --> msm_landing --> msm_reducer
                                                     (lookahead)   (merge dir)      (off)
                                                                     |   ^
                                                                     v   |
                                                                    msm_rde <--> m_axi_tbl0, m_axi_tbl1

   msm_status (counters, error log, interrupts) is read through msm_regs and drives o_irq.

Units
=====

The unit boundaries and their ports are fixed by the top level (``msm_top``)
and the shared types by ``msm_pkg``.

Registers (``msm_regs``)
------------------------

The register unit decodes the AXI4-Lite port, holds the control registers,
the ring indices, the map staging registers and the job ring, and forwards
the status window (0x0400 to 0x07FF) to ``msm_status`` over a simple request
bus whose read data returns one cycle later. Writes are executed one at a
time in the order accepted.

The job ring is 64 entries of 512 bits in a single-port RAM. A ring-word
write is a read-modify-write of its entry. Each entry's copy bit is also kept
in a flop when word 0 is written, so the set of copies named by the
engine-owned entries (from ``RING_CONS`` to ``RING_PROD``) is a 64-bit OR
reduction, evaluated for every ``MAP_CMD`` commit. A third pointer, the
intake pointer, marks the next entry to offer to the front end; the entry is
read from the RAM, decoded with ``job_decode()`` and offered while it lies
before ``RING_PROD`` and ``CTRL.enable`` is 1 and ``CTRL.stop`` is 0. On each
``i_done_valid`` pulse the unit writes ``JOB_STATUS`` and advances
``RING_CONS`` at the same edge as the status unit sets the job-done
interrupt.

``STATUS.idle`` and ``STATUS.halted`` are flops. Each cycle ``idle`` loads 1
when the intake pointer equals ``RING_CONS`` and every bit of
``i_units_idle`` is 1, and ``halted`` loads the same with ``CTRL.stop`` at 1.
The top level passes the idle outputs of the front end, scheduler, landing
buffer, read engine, on-chip tier, both reducers, merger and output stage as
``i_units_idle``, one bit each, and the register unit forms their AND.

A ``MAP_CMD`` write sends one ``map_cmd_t`` to the placement map and holds
its write response until ``o_rsp_valid`` returns. A read-back loads the
response meta and word into the staging registers.

The commit check of the staged entry (``D`` above 256, count above 16, or a
range below the count with format 6 or 7) is registered every cycle from the
staging flops. It reads the count and the top two format bits of each range,
not the whole 1,536-bit word. The flop lags the staging registers by one
cycle, which is safe because the write state machine executes a ``MAP_CMD``
write no earlier than the third cycle after any staging write or read-back.
The copy-in-use reduction stays combinational in the execute cycle, since
the ring can change in any cycle.

``msm_regs`` only connects three modules. The access module decodes each
write into a strobe for its target and selects each read from the words that
the other two present.

.. list-table:: Register unit modules
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``msm_regs_access``
     - AXI4-Lite write and read state machines, address decode, control and
       status registers, status window requests
   * - ``msm_regs_ring``
     - job ring RAM, ring indices and entry ownership, job intake,
       ``JOB_STATUS`` RAM
   * - ``msm_regs_map``
     - map staging registers, the ``MAP_CMD`` register and its refusal check

Placement map (``msm_placement``)
---------------------------------

Each copy holds, per table, the meta (``D``, range count and FP8 exponent
offset, the fields of ``map_meta_t``) in flops reset to zero and the
1,536-bit range word in a single-port RAM of 512 words (both copies), built
from twelve 256 x 256 macros. A lookup returns meta and word exactly two
cycles after the request handshake with no backpressure. The front end takes
the exponent offset from the returned meta (``o_lkp_meta.exp_offset``). A map
command takes the RAM in the cycle after it is first offered, and lookups
are refused in that cycle only, so neither ready depends on a valid of the
other side. Commands complete within a few cycles.

Job front end (``msm_frontend``)
--------------------------------

The front end takes one job at a time from the register unit and may take
the next while the previous one drains. For the job on offer it checks ``T``
and ``B``. Unless ``T`` is outside 1 to 256 or ``B`` is 0, it then reads the
whole table list into one half of the table-descriptor RAM and looks up the
meta of every listed table in the job's copy. The meta of each lookup is
registered where it enters the front end, and the checks of ``D`` and the
gradient pitch start from that register, three cycles after the lookup
request. Only then does it take the job and send the job record to the
output stage, either with
``vectors = B * T`` or with the abort cause. The product is kept in
carry-save form from a tree of 3:2 compressors (``msm_csa_tree``), and its
final add is made in a later cycle. If the offer is withdrawn first
(stop or enable low), the front end waits for the list beats it has asked
for and for their lookups, discards them and leaves the job in the ring. No
list read starts while the offer is withdrawn. When the offer returns, the
list is read and checked again from its first descriptor, so the job runs
with the list as it is in memory at that time.

The table-descriptor RAM and the offsets-address RAM each have two halves of
256 entries, so a half holds the list of the largest ``T``. Halves are handed
out in turn to walked jobs only, that is jobs that pass the check with ``B``
of at least 1. A job that is aborted, or has ``B`` = 0, gets no half. Its list
(if it is read) goes into the half that the next walked job will use, and the
halves and the job number below do not advance for it. The list of the next
job therefore goes into the half of the walked job before the current one,
and is read while the bags of the current job are walked. A half is released
when the bag walk reads the offsets of the last bag of its job, because every
earlier bag has read its descriptor and offsets by then. The offsets fetch
may still be passing over unneeded lines of that job, but it has finished
before the job in between is handed on, which comes before the next list is
read. Until the half is released, the next job waits at intake with no read
of its list issued, however long the walk of the job two back is held up by
a full bag queue or output backpressure. While a
list is read, its writes take the RAM port and the descriptor reads of the
walk wait one cycle for each. Its table lookups take the placement lookup
port ahead of the bag lookups, so a list of 256 tables holds the bag lookups
back for at most one cycle per list beat.

The host manager keeps five in-order read streams, one ID each (table list,
offsets, indices, weights, and the unique rows of backward jobs). A stream issues a read only when its buffer has
room for the whole response, so ``rready`` stays high and one stream can
never block another. The port's inputs are registered before they reach
logic: AR leaves through a skid buffer, so ``arready`` goes no further than
its flops, and each R beat is held one cycle before it is written into its
stream buffer. That stage needs no flow control, because the space was
reserved when the read was granted. Each bag's indices, and its weights in
weighted-sum mode, come as one or two bursts (two when the bag crosses a
4 KB page).

Offsets are fetched one 64-byte line per table at a time, round by round.
Round ``r`` of a table is line ``r`` of its offsets array, counted from the
line that holds ``offsets[0]``. An array may start at any word ``w0`` of its
first line (0 to 15), so a round covers 16 offsets words but not, in general,
16 samples. Bag ``(s, t)`` reads words ``w0 + s`` and ``w0 + s + 1`` of the
array of table ``t``. The two lie in one line or in consecutive rounds, and
both are read in one cycle, one from each of the two banks into which lines
are written by round parity. Table ``t`` needs lines 0 to ``(w0 + B) / 16``
(rounded down). The fetch walks ``ceil(B / 16) + 1`` rounds over every table
and passes over each line that its table does not need.

Each bank has a half per job, so the offsets fetch runs up to one job ahead
of the bag walk and the next job's first offsets are in place when the walk
reaches it. The fetch takes a job once it has asked for every line of the
previous one. Rounds 0 and 1 go out at once, into the job's own half, which
the walked job two back has released. A later round ``r`` of table ``t`` goes
out only once the walk is on the same job and has left line ``r - 2`` of that
table, which the fetch tells from the table's own ``w0`` and the sample of
the latest bag walked. The bag walk takes the next job as soon as it has read
the last descriptor of the current one. Every walk entry carries its job's
tag, copy, output format, half and a three-bit job number, and a bag is
walked once the offsets fetch has landed the line of its end offset, which it
tells by comparing the job numbers and then the round and table position.
Lines are asked for and land strictly in job, round and table-list order. A
line that waits for its walk holds back every later line, also those of
tables whose arrays start later in their lines and that the walk has already
left, so a landed position compared as round and table position is exact.
The line of a bag's start offset lies at or before that of its end offset,
so it has landed too.

For each bag the front end reads the table's map word once into one of four
map slots, so lookups for the next bags overlap the current one. It compares
up to two indices per cycle against the 16 range bounds and computes tier,
line, line count and format in a seven-stage pipeline (``msm_row_locate``):
the compares, the range select, the offset within the range, the 32 by 16
multiply and the base add reduced to carry-save form, the low half of the
line address, its high half and the address checks. The 16 partial products
and the base are reduced by the same compressor tree as the job's vector
count (``msm_csa_tree``). It tags each row with its bag slot, its ordinal on
its tier, a last-on-tier flag and the table's ``exp_offset`` from the map
meta, which the reducer applies to FP8 rows only. To know the flag, the
most recent row of each tier is held back one step. At most one row per tier
leaves per cycle, each tier in index order. Bag boundaries cost no cycle and
a zero-length bag costs one. After the bag's last index the close record goes
to the merger.

Bag slots are a ring of 64. The front end holds a credit count of free slots
(64 at reset), takes one per admitted bag and gets one back per
``o_slot_free`` pulse of the merger. A bag is admitted at its placement
lookup, so bags whose indices are still being read hold no slot. The slot number is the bag's sequence
number modulo 64.

``msm_frontend`` holds the job intake (``msm_fe_job``), the reset gate of
its ports and the job's log entry, and is split into four parts along the
paths above. ``msm_fe_streams`` contains the host manager (``msm_fe_fetch``),
the index and weight fetches (``msm_fe_elem``) and the steering of the
offsets, indices and weights streams between the forward and backward walks.
``msm_fe_fwd`` is the forward bag path: offsets fetch (``msm_fe_offs``), bag
walk (``msm_fe_bag``), classification (``msm_fe_classify``) and dispatch
(``msm_fe_dispatch``). ``msm_fe_pl_select`` shares the placement lookup port
between the table checks, the backward walk and the classification, in that
order of priority, and returns each answer to the requester it belongs to.
``msm_fe_bwd`` is the backward path (see Training backward path).

Lookahead scheduler (``msm_sched``)
-----------------------------------

The scheduler receives off-chip rows in consumption order through a request
queue of 256 rows and issues them in the same order, at most one per cycle,
to the landing buffer. A row issues only when every credit is available:
``lines`` landing lines, one landing slot, one reader-queue entry and one ID
on its table port (chosen by ``port_hash``). It also issues only while the
lines in use stay within the issue window described below.

Its prediction follows the structure of the reference document
Differentiating Prefetching for Irregular Data References (section 3). One
sample plays the hot loop, and its tables, identified by table-list position,
play the loop's load instructions.

Index table
  One entry per table position, kept in the order in which the tables appear
  in a sample's off-chip row stream. Because a sample holds hundreds of
  off-chip rows, the history that spans samples is held in the entry: the
  lines of the table's latest bag, its next interval (off-chip lines of other
  tables between its two latest bags), its degree (1 to 8) and a pointer to
  its newest history entry.

History ring
  The last 256 issued rows, each with table position, line address, line
  count, a generation tag and the paper's NextInterval field (rows issued
  between this row and the same table's next row). A 1r1w RAM. An entry whose
  generation tag no longer matches is ignored, so the ring never needs
  clearing.

At each sample boundary the scheduler compares the sample's off-chip table
order with the index table and applies the four update cases of section 3.1:

.. list-table:: Index-table updates at a sample boundary
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Action
   * - first sample of a job
     - index table rebuilt in the sample's order, degrees set to 1, history
       generation advanced
   * - same order as the previous sample
     - bag lines, next intervals and history pointers updated
   * - order changed, no new table
     - as above, and the index-table order and pointers rewritten; a table
       absent from this sample keeps its entry and its degree falls by one
   * - order changed with a new table
     - index table rebuilt in the new order, history generation advanced

Tables drop out of the off-chip stream when their bag is empty or entirely
on-chip, so the third case is the common one inside a job. A table present in
consecutive samples gains one degree per sample up to 8.

The walk of section 3.2 then runs as a small state machine, one index-table
entry per cycle, from the entry of the next row to issue, wrapping into the
following samples. Each entry carries a due distance (lines from the issue
point to its next bag) and a count. When the walk reaches an entry whose due
distance lies within the horizon and whose count is below its degree, the
entry contributes its bag lines, its due distance grows by its bag lines plus
its next interval, and its count rises by one. The horizon is the lines the
off-chip reducer consumes over one memory latency at two lines per cycle,
with the latency measured by the read engine (``i_latency``). The walk ends
at the horizon or after eight passes. Its sum ``P`` sets the issue window
``min(P + SCHED_MARGIN, landing lines)``. The walk runs beside issue and
never searches a RAM on the issue path. ``CTRL.full_credit`` replaces the
window with the full landing buffer.

The walk only sizes the issue window. Rows issue in stream order against
landing credits whatever the window, so a wrong annotation (for example a
history entry matched after its 16-bit sequence tag has wrapped, when a table
returns more than 65,536 rows after its last row) can change the pacing of
reads and never an order, a credit, a landing slot or a result.

Off-chip read engine (``msm_rde``)
----------------------------------

The read engine turns each fresh row into one AR burst of ``lines`` beats on
the row's port. Requests enter through a skid buffer and reach their port a
cycle after they are taken, so the request ready comes from a flop and not
from the port that the request names. Each port keeps a 128-entry ID free
list (``msm_rde_ids``), which a counter fills with every ID after reset. The
port takes no request until the list is full. An ID maps to the row's landing slot and first ring line and is freed
at RLAST, which also pulses ``o_id_ret`` for the scheduler. Responses are
accepted out of order across IDs. Each beat goes to the landing buffer with
its slot and ring line, and RREADY follows the landing buffer's ready through
a skid buffer. An error response on any beat marks the beat, and the burst
still completes. The unit measures the AR-to-RLAST latency and reports a
running average on ``o_latency``.

Landing buffer and miss merge (``msm_landing``)
-----------------------------------------------

The buffer holds ``LANDING_BYTES / 64`` lines in eight single-port banks,
line ``l`` in bank ``l mod 8``. Three rings are allocated in issue order: the
line ring, the slot ring (lines / 4 entries) and the reader queue (one entry
per slot). A fresh row takes consecutive lines (wrapping) and a slot, and
sends a read request. Every issued row, fresh or merged, takes a reader-queue
entry carrying its row metadata and the slot to read.

Each cycle the buffer accepts one beat per table port into small per-bank
write queues and reads two consecutive lines for the off-chip reducer. Both
ports are ready while every write queue has room for two more lines, so the
ready does not depend on the bank of the beat on offer, and ``rready`` falls
only when a write queue is nearly full. The reducer side walks the
reader queue in order, reads a slot only after its last beat has landed, and
frees a slot, in issue order, after its last reader.

The merge directory is set-associative, hashed on line address and held in
1r1w arrays. An entry is valid only while the slot ring still holds that
slot for that line address, so a free needs no directory write. An insert is
visible to the next cycle's row through a flop bypass. A row joins a slot in
flight only when the slot covers exactly the row's lines, the slot's first
line is within ``MERGE_WINDOW`` lines of the next line to be allocated and
the slot has fewer than eight waiters. The window keeps a waiter from
pinning in-flight lines, because frees are in issue order. A merged row hands back
its lines, slot and ID credits at once through ``o_cred``. A poisoned slot
poisons every reader.

On-chip tier (``msm_onchip``)
-----------------------------

The tier has ``NUM_BANKS`` banks of 2,048 words of 576 bits (512 data and 64
check bits), line ``l`` in bank ``l mod NUM_BANKS``, word ``l / NUM_BANKS``.
Each bank is fifteen 2048 x 39 macros without a write mask, so a code word
spans macros and any write narrower than a line is a read-modify-write of
the whole line. Row reads enter in order. An arbiter grants up to two line
reads per cycle to distinct banks from a small window of requests, and a
reorder buffer returns lines in request order, two per beat, to the on-chip
reducer. Load-port accesses go through the maintenance access below, whose
bank the arbiter leaves free, and are granted within a bounded number of
cycles.

Load writes, load reads and scrubs take turns for one maintenance access per
cycle (``msm_onchip_maint``). The turn is decided and registered a cycle
before the access reaches the banks, so the row arbiter starts each cycle
knowing which bank the maintenance access holds and never waits on the scrub
queue. The merged write of a read-modify-write bypasses the turns. It is
known a cycle ahead from the decoded read, and no other maintenance access is
granted in that cycle.

Each 64-bit word has a Hsiao (72,64) code. Data bit ``c`` has, as its column
of the parity-check matrix, the ``c``-th eight-bit value of weight three in
ascending order for ``c`` below 56, and the ``(c - 56)``-th value of weight
five otherwise. Check bit ``r`` has the unit column. Word ``w`` of a line
is stored as 72 bits from bit ``72w``, data in the low 64 bits and check
bits above. Macro ``m`` of a bank holds bits ``39m`` to ``39m + 38`` of the
576-bit word, and the top nine bits of the last macro are unused. A zero
syndrome is clean, a syndrome equal to a column is corrected, and any other
syndrome is uncorrectable.

A corrected line is written back through a small scrub queue. Each of the
three read slots (the two row-read slots and the maintenance slot) has a
candidate register in front of it, and the queue takes one candidate a cycle,
round robin. A scrub is dropped when its slot's candidate register is still
full, and the next read corrects the line again. A load write cancels every
scrub of its line, both in the queue and between the read and the queue.
Scrubs and read-modify-writes write back any uncorrectable word that is not
fully overwritten with its raw data and check bits.

Reducer (``msm_reducer``, one per path)
---------------------------------------

The reducer has 64 FP32 lanes. Its pipeline is format unpack, INT8 dequantize
(exact multiply, rounded add), weight multiply (two stages), and the
accumulate add (three stages) into partial ``ord mod 4`` of the bag. The
first stage of the multiply reduces the 24 partial products to carry-save
form in the front end's compressor tree (``msm_csa_tree``), and
the second does the carry-propagate add, normalization and rounding, so the
two stages have similar depth. The multiplier and the optimizer's divider
take each operand's exponent, significand and NaN, infinity and zero flags
from one shared module (``msm_fp32_operand``). Each
input beat carries two lines, so BF16 and FP16 rows fill 64 lanes a cycle and
FP32 rows 32. INT8 rows are staged until their last line, which holds the
scale and bias, has arrived. An E4M3 or E5M2 element is a byte, so one line
fills the 64 lanes. The unpack register takes an FP8 beat whole, sends its
first line to the lanes, and in the next cycle moves the second line down and
sends it while the input waits, unless the row ends in the first line. An FP8
row therefore takes ``ceil(D/64)`` lane cycles (two for a 128-element row).
The unpack adds the table's exponent offset to the element's exponent and
normalizes a subnormal encoding with a three-bit leading-zero count. No
multiply or rounding is needed, and the INT8 product keeps the last select
of the unpack stage to itself. Because the four partials of a bag are updated
in rotation and an add takes three cycles, consecutive rows of a bag never
wait on each other's result. When the bag's last row on the path is done,
the partials are combined as ``(p0 + p1) + (p2 + p3)`` and sent to the
merger at 16 FP32 per beat, overlapped with the next bag. The union of the
rows' error flags travels with the partial.

Bag merger (``msm_merger``)
---------------------------

The merger has 64 slots holding the close records and a 64 KB partial-sum
SRAM of 1,024 words of 512 bits, 16 words per slot, in single-port banks
interleaved by beat. The first partial of a slot is written, the second is
read, added to it and written back. A slot is complete when its close record
has arrived and every tier with rows has delivered. The release stage takes
the oldest slot once complete, reads its vector, multiplies by ``R[n]`` in
mean mode (a 1,024-entry constant table), rounds to the output format with 16
lanes per cycle and sends the vector to the output stage. It pulses
``o_slot_free`` in the cycle after the output stage takes the vector's last
beat, and writes the log entry of a poisoned bag.

Output stage (``msm_output``)
-----------------------------

The output stage takes the job records in order. In stream mode each vector
becomes one packet. In memory mode the vector beats are written from the
output address, and the poison bits of every 512 vectors are collected in
a one-beat buffer and written after the last of those vectors (or the job's
last vector), and the job completes when every write response has
returned. Completions are issued strictly in job order.

Status (``msm_status``)
-----------------------

The status unit holds the counters, the 32-entry error log and the interrupt
registers. It accepts up to four log entries per cycle (front end, merger,
output, optimizer) and appends them in that order while there is room.

Training backward path
======================

A backward job reuses the forward path to gather and sum the gradients of
every unique row, and the optimizer (``msm_optim``) turns each sum into a row
update and writes the row back. The front end makes each unique row one bag:
the target row is dispatched first on its tier, then, for Adagrad, the state
line off-chip, then one gradient row per reference, all off-chip. Gradient
rows are ordinary weighted or unweighted rows, so the off-chip reducer sums
them into partial ``i mod 4`` and the merger releases the path partial as the
aggregated gradient ``g``. Target rows and state lines are tagged in the row
metadata (``row_kind_e``). Each reducer unpacks them to FP32 and hands them to
the optimizer's target staging in place of its accumulator, so they make no
partial and are not counted in the close record.

.. code-block:: text

   msm_frontend --- update records (job, bag, end) ----------------------------------.
        |                                                                             v
        +-- target (on-chip) --> msm_onchip --> msm_reducer (on) -- targets -----> msm_optim --> msm_rde (AW, W, B)
        |                                                          partials        ^  ^  |
        '-- target, state, gradients --> msm_sched --> msm_landing --> msm_reducer (off) |
                                                                    |   targets, state   '--> msm_onchip (tier writes)
                                                                    '-> msm_merger -- g --'

Front end
---------

A backward job's table list is read and checked like a forward one, with the
pitch and alignment checks of the gradient arrays added, and its descriptors
go to a table RAM of their own (``msm_fe_bwd_tables``). The walk
(``msm_fe_bwd_walk``) takes the tables in list order and, per table, fetches
the unique-row array on host ID 4 and the offsets on the offsets stream, one
element per cycle from each. Each unique row passes the row checks beside a
placement lookup of its table's map word, which gives the target's tier, line,
line count and format. A target in an INT8, E4M3 or E5M2 range cannot be
trained and fails the ``target_fmt`` check. A row that fails a check is
logged at once and counted as skipped. A row that passes becomes a bag. The dispatcher
(``msm_fe_bwd_disp``) pushes the bag's update record to the optimizer, takes a
bag slot, and sends the target, the state line and the gradient rows. The
target carries its table's ``exp_offset`` as a forward row does, and the state
and gradient rows carry 0. The
references and factors of a bag are fetched on the indices and weights
streams in chunks of up to 1,024 (``msm_fe_chunk``). The walk runs up to 128
records ahead of dispatch, and while a stream is behind, the reference runs
of consecutive bags join into one fetch (``msm_fe_refs``), so that 400 cycles
of host latency stay hidden and short bags do not cost a request each. A bag
sends one row a cycle. A reference at or above ``G`` is not dispatched and
marks the bag ``ref_bad``.

Backward jobs are serialized at dispatch. The front end counts the jobs it has
handed to the output stage and the completions it has seen (``i_job_done``),
and holds a backward job's first row until every earlier job has completed,
and the next job's first row until the backward job has completed. The table
lists and arrays of later jobs are fetched meanwhile. An aborted backward job
is handed on as a job with no vectors, as a forward one is.

Reducer, merger and output stage
--------------------------------

A target or state beat is unpacked in the reducer's unpack stage and held in
one output register towards the staging. When the staging does not admit it,
it waits there and holds only the reducer's input; the beats already past the
unpack stage, and the partials of earlier bags, keep moving. The merger
completes a backward bag as a forward one and releases it on a port of its
own as FP32, with no mean and no rounding, and logs nothing for it. The output
stage completes a backward job, in job order, on the optimizer's done pulse,
which it queues in case the pulse comes before the job is the oldest.

Optimizer
---------

The optimizer takes the update records in bag order from a 64-entry queue. A
job record sets the tag, optimizer, learning rate and epsilon, and an end
record completes the job once every bag has left and every write has
completed.

The two target streams, the gradient stream and the records leave their
queue through register slices, so every ready that the optimizer drives to
another unit comes from a register, and the staging's lookup of a beat's bag
and its head stay inside the unit.

The target staging (``msm_optim_stage``) has eight entries indexed by bag
slot modulo 8, each holding a row of 256 FP32 values, the row's state word and
the poison flags. A target or state beat of bag ``j`` is admitted only when
``(j - oldest) mod 64 < 8``, where ``oldest`` is the bag slot of the oldest
bag record not yet retired. The records of a backward job carry consecutive
bag slots, so the staging keeps ``oldest`` and a count of staged bags in
registers. A record enters while fewer than eight bags are staged, which is
the same bound, and a beat is admitted only into the entry that holds its
bag's record. Admission by sequence number matters because the
two reducers run independently: a younger bag's target on one path could
otherwise take the entry that an older bag's target on the other path needs,
and the optimizer, working in bag order, would wait forever. The oldest bag
can always complete, because on either path every row ahead of its target and
gradient rows belongs to an older bag, already retired.

At most one target beat a cycle enters the staging array, and state words
go to registers beside it. When both reducers offer an admitted target beat
in the same cycle, the two take turns, the on-chip reducer first after reset,
so neither reducer's beat waits behind more than one beat of the other.

The first pass pairs the oldest staged bag with its gradient beats from the
merger, 16 FP32 a cycle, and sums the squares (``msm_optim_sumsq``: 16 lanes,
four partials per lane, the balanced lane tree). The gradient slice and the
target slice travel together into a buffer between the passes, so a staging
entry is free as soon as its bag has paired. The scalar step
(``msm_optim_step``) then computes ``a'`` and ``m`` in 38 stages, accepting a
bag every cycle, with a correctly rounded square root (``msm_fp32_sqrt``,
radix 4, 14 stages) and division (``msm_fp32_div``, radix 4, 15 stages). Only
the state and the bag travel along the stages. The optimizer, learning rate
and epsilon are read where they are used, because they are the job's own and
cannot change while a bag of the job is in flight: the end record waits for
every bag, and the next job record follows it. The
second pass (``msm_optim_update``) reads the slices back, computes
``w - m * g`` on 16 lanes, converts to the row's format (``msm_fp_pack``) and
assembles 512-bit lines with the row's strobes. The buffer between the passes
covers the sum tree and step latency at one beat a cycle, so one-beat rows run
back to back at the merger's rate.

The write-back (``msm_optim_write``) sends an off-chip row as one burst and
the state as one beat through the read engine, and an on-chip row as tier
lines. It counts writes until their responses or tier completions. A bag with
any cause is not written, and writes one log entry and a skip pulse. A failed
write response logs one entry per burst from a queue per port, which has a
place reserved for every burst in flight, because the log port has no ready.

Read engine, scheduler and tier
-------------------------------

Each table port of the read engine has a write side (``msm_rde_wr``): a
64-entry ID free list of the same module as the read side's, which takes
each ID back with its response, an AW queue, a W queue in AW order, and the burst's
log information stored per ID and returned with its response. The beats of
one burst follow each other on the engine's single write input, which is
steered to the port named by the burst's first beat. The scheduler issues
rows of backward jobs against the full credit window and keeps them out of the
lookahead history, because a backward job has no sample structure.

The on-chip tier takes optimizer line writes through its maintenance path
(``msm_onchip_update``), beside load-port writes and scrubs. A whole-line
write goes straight to the bank with fresh check bits and any other strobe is
a read-modify-write of the line (``msm_onchip_merge``). Optimizer writes win
over row reads, and the round robin of the maintenance requesters
(``msm_onchip_turns``) keeps the load port's grant bounded. While a line's
read-modify-write is between its read and its write, every other write of
that line waits, so two writes of one line never interleave.

Exchange between instances
==========================

A table too large for one instance is split by row ranges across a group of
instances. Each member reduces the rows it holds, and the exchange unit
(``msm_xchg``) carries the partial of each bag over the chip network to the
table's home, whose merger adds the partials in a fixed order. The exchange
unit is written and tested alone against its own testbench. The changes to
the front end, merger, output stage, status and registers that connect it are
planned and described below as such, and ``msm_top`` has no exchange ports
yet.

.. code-block:: text

   msm_merger ---- member items, bag order -----> send side -----------------------> m_axis_xchg
     |    ^        (partials, job markers)          ^     ^
     |    |                              owed lines |     | credit returns, sync answers
     |    '---- combine responses ----.             |     |
     '--------- combine requests ---> head logic ---'     |
                                      (drain, timer)      |
                                          ^               |
                                          |               |
                                   receive buffer <--- receive side <--------------- s_axis_xchg
                                    (1,024 x 512)

Exchange unit (``msm_xchg``)
----------------------------

The unit's types are in ``msm_xchg_pkg``: the header (``xhdr_t``), the
member item (``xmem_t``), the combine request and response (``xreq_t``,
``xrsp_t``), the configuration from the registers (``xcfg_t``), the counter
events (``xevt_t``) and the log record (``xlog_t``). The parameter
``PART_LINES`` (128) sets the lines of each of the eight partitions.

Send side
  The merger hands over member items in bag order. A marker item is one
  transfer with the job's ``seq``. A bag item is one transfer for an empty or
  poisoned bag, or one transfer per line of the partial, each carrying the
  header fields. The send side holds a credit counter toward each of the
  eight instances, 128 at reset and again when a sync goes to it, a pending
  sync flag per instance, and the count of freed lines owed to each source.
  It picks the next packet once the last beat of the packet before it has
  been offered, and while that beat waits for ``tready`` the new header
  waits in the spare register of the output skid buffer. It picks, in this
  order, a pending sync, a marker at the head of the item stream, a nonzero
  owed count as a credit return, and a partial at the head of the item
  stream. A packet that becomes due while the header waits goes after it. A
  pending sync to an instance waits while the head logic reads a packet of
  that instance (``i_hold_valid``), because the lines of that packet stay
  reserved until the read ends and the instance's new packets must find the
  partition empty. A partial starts only when the credit toward its home
  covers ``1 + lines`` and a sync has gone to the home, and the credit is
  spent at the header. A marker becomes one header
  for each instance of ``XCHG_PEERS`` that has had a sync. The unit pulses
  ``o_mem_sent`` when the last beat of a bag item's packet is accepted, so
  that the output stage can count the packets of a job. ``o_idle``
  is high when no item is queued and no packet is waiting or partly sent.

Receive side
  The receive side takes a beat in every cycle and keeps per source a synced
  flag, the state of the open partial (beats still expected, and whether it
  is being dropped) and a write pointer into the source's partition. Beats of
  a source in the wait are discarded until its sync. A sync outside the wait
  clears the partition, fails the source for the current job and raises an
  answer. A marker sets ``started[s]``, and a credit return goes to the send
  side's counter. A partial header is checked against the partition's free
  lines (overflow) and the source's failed job before its first beat is
  written, and a header that arrives while a partial of its source is open
  drops that partial (cut). A stored packet becomes visible to the head logic
  when its last beat has been written.

Receive buffer
  1,024 lines of 512 bits in a ``msm_ram_1r1w`` array. Partition ``s`` holds
  lines ``128s`` to ``128s + 127`` as a ring, and a packet's header takes the
  first of its lines. The receive side takes the write port every cycle it
  stores a beat, and the head logic and the background drain share the read
  port. By the wrapper's rule the array is 16 rows by 8 columns of
  fakeregfile_64x64 macros.

Head logic
  Combine requests arrive in bag order, each with the bag's ``seq``,
  ``sample``, ``tpos``, line count and source mask. For each source in the
  mask, in ascending instance number, the head logic takes the header of the
  partition's head packet and decides as the interface specification's table
  of head cases gives: it sends the packet's lines as responses at one
  line per cycle, or one empty, poison or fail beat, or drops the packet and
  reads the next head, or waits. It keeps ``started[s]``, the failed job of
  each source and the current job (the ``seq`` of the latest request
  accepted). A packet's lines return to the free count of its partition and
  to the owed count of its source after its last line has been read or when
  it is dropped.

Background drain
  When no request uses the read port, the drain takes the partitions in turn
  and drops a head packet of a job older than the current job or of the job
  its source has failed for. Stale packets therefore leave
  a partition even when no combine needs that source, and their lines go
  back to the sender.

Timer
  One 32-bit counter follows the source that the head logic waits on. It
  restarts for each bag and source, counts while the partition is empty and
  ``started[s]`` equals the request's ``seq``, and fails the source once it
  reaches a nonzero ``XCHG_TIMEOUT``. A wait before the source's marker does
  not count, because the source may be running a long job without sharded
  tables.

Failures, logged drops and syncs leave on ``o_log``, at most one a cycle, and
every packet, beat, wait, timeout, failure and drop raises a flag of
``o_evt`` for the counters. ``o_status`` gives the home wait, the source
waited on and the synced mask for ``XCHG_STATUS``.

Planned changes to the other units
----------------------------------

Front end
  The table-list check reads ``sharded``, ``home`` and ``members`` and fails
  a mask that lacks the home or this instance. A row in a remote range drops
  out at classification and counts on neither tier, and the bag length still
  counts it. The close record marks a bag as local, member or home, with the
  home or the source mask, and the job record carries the vector count ``B``
  per table not sharded or homed here, and the job's ``seq``.

Merger
  A member bag's slot is complete when its local partial is. A member walk,
  separate from the release pointer, hands complete member bags to the
  exchange unit in bag order as FP32 lines with no mean or rounding, passing
  home bags that still wait, and puts a marker item ahead of the first bag of
  each job with sharded tables. The release later frees the slot without a
  vector. A home bag sends a combine request once its local partial is
  complete and adds each response into its slot with the merger's adder and
  partial-sum banks, local partial first and then the members in ascending
  instance number. A fail or poison response poisons the slot
  (``remote_poison``). The release then applies the mean and rounding as
  for any bag.

Output stage
  A job's vector count comes from the job record. A job with member bags
  completes, in ring order, once its vectors are out and ``o_mem_sent`` has
  pulsed for each of them.

Status and registers
  ``XCHG_CTRL``, ``XCHG_PEERS``, ``XCHG_TIMEOUT``, ``XCHG_STATUS`` and the ten
  counters sit in the status window (0x04A0 to 0x04E4). ``err_t`` grows to
  16 bits with ``xchg_fail``, ``remote_poison`` and ``xchg_drop``, and the
  status unit writes the exchange unit's log records as exchange entries.
  ``STATUS.idle`` takes ``o_idle`` as one more unit idle bit.

Budgets
-------

The target workload is two instances at full size, each of the 26 tables of
128-element BF16 rows sharded across both with ranges alternating between
them, homes alternating by table, all rows off-chip, pooling lengths 1 to
64, 400 cycles of memory latency and 100 cycles of network latency each way.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Quantity
     - Figure
   * - rows read per instance per bag
     - about 16, 32 bus cycles
   * - packets per instance per bag
     - half a packet sent and half received, 9 lines each, plus credit
       returns, about 16% of each direction of the link
   * - home adds
     - one add of 8 beats per home bag on the merger's adder and banks,
       which all-off-chip rows leave free of path merges
   * - credit per destination
     - 128 lines, 14 packets, about 900 cycles of lead against a round trip
       of about 250
   * - merger slots held by a home bag
     - about 150 cycles of skew and network latency, 5 slots of 64

A table split across all eight instances with short bags makes the home do up
to seven adds per bag, so such a group is merger-bound, and no rate is set
for it.

Ordering and flow control
=========================

Reset is synchronous, so the flops behind a port's handshake outputs only
clear at the first clock edge of reset. Each unit that drives a top-level
port therefore gates every valid and ready output, and ``o_irq``, with
``i_rst_n``, so that no transfer is offered or accepted in the first cycle of
reset.

.. list-table:: Credits and ordered resources
   :header-rows: 1
   :widths: 24 22 30 24

   * - Resource
     - Taken
     - Returned
     - Credit held by
   * - bag slot (64)
     - front end, per admitted bag
     - merger release, bag order
     - front end
   * - landing lines (``LANDING_BYTES / 64``)
     - scheduler issue, ``lines`` per fresh row
     - after the slot's last reader, issue order; at once for a merged row
     - scheduler
   * - landing slot (lines / 4)
     - scheduler issue
     - as landing lines
     - scheduler
   * - reader-queue entry (one per slot)
     - scheduler issue, every row, fresh or merged
     - when the off-chip reducer has read the row
     - scheduler
   * - table-port ID (128 per port)
     - scheduler issue
     - RLAST (``o_id_ret``); at once for a merged row
     - scheduler counts, read engine allocates
   * - host read-stream buffer space
     - front end before AR
     - as the data is consumed
     - front end
   * - staging entry (8)
     - a target or state beat of bag ``j`` while ``(j - oldest) mod 64 < 8``
     - when bag ``j`` has paired with its gradient
     - optimizer
   * - update-record queue entry (64)
     - front end, per job, bag and end record
     - optimizer, in record order
     - optimizer (ready)
   * - table-port write ID (64 per port)
     - read engine at AW
     - write response
     - read engine allocates, optimizer counts
   * - exchange credit (128 lines toward each instance)
     - exchange unit, ``1 + lines`` per partial it sends
     - credit return once the home has read or dropped the packet; all
       128 lines when a sync is sent
     - exchange unit of the sender

Merged rows need reader-queue entries without taking lines or slots, so the
reader queue is a credit of its own; a bag of 1,024 copies of one row stops
at the reader credit instead of overfilling the queue.

Each path writes its partial into a slot reserved when the bag was admitted,
so neither path can block the other. The off-chip path is issued, landed,
read and freed in one order, so the off-chip reducer never waits on a row
that cannot be issued. Output backpressure holds merger slots, which stops
admission and then the front end, and every queue drains once the output
moves. The front end dispatches rows in index order, so a full off-chip
request queue also pauses on-chip dispatch; the 256-row request queue keeps
this from limiting the target workloads.

RAMs
====

Every array sits behind ``msm_ram_sp`` (single port) or ``msm_ram_1r1w`` (one
read and one write port). Arrays of 4,096 bits or less are kept in flops.
Queues that push and pop in the same cycle, the history ring and the merge
directory use 1r1w arrays.

.. list-table:: Arrays at full size
   :header-rows: 1
   :widths: 26 18 30 26

   * - Array
     - Size
     - Organization
     - Macros
   * - on-chip tier
     - 2 MB + ECC
     - 16 banks of 2,048 x 576
     - 15 x fakeram7_2048x39 per bank
   * - landing buffer
     - 64 KB
     - 8 banks of 128 x 512
     - fakeram7_256x256 pairs
   * - partial-sum SRAM
     - 64 KB
     - 1,024 x 512 in banks
     - fakeram7_256x256
   * - placement map
     - 96 KB
     - 512 x 1,536 (two copies)
     - 12 x fakeram7_256x256
   * - job ring
     - 4 KB
     - 64 x 512
     - 2 x fakeram7_64x256
   * - table descriptors
     - 6.6 KB
     - 512 x 106 (two job halves of 256)
     - 2 x fakeram7_256x256
   * - offsets addresses
     - 2.9 KB
     - 512 x 46 (two job halves of 256)
     - 2 x fakeram7_256x256
   * - offsets lines
     - 64 KB
     - 2 banks of 512 x 512 (two job halves), error bits in flops
     - 8 x fakeram7_256x256
   * - history ring
     - 256 entries
     - 1r1w
     - fakeregfile_64x64
   * - merge directory
     - set-associative
     - 1r1w
     - fakeregfile_64x64

The register-file wrapper stacks 64 x 64 macros for arrays deeper than 64
entries. The 128 x 64 macro is not used, because its power rails run 48 nm
from its signal pins and detailed route left spacing violations at every one
placed.

Budgets
=======

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Quantity
     - Figure
   * - off-chip peak
     - two ports of 64 B, 128 B per cycle, one 256-byte row every two cycles
   * - on-chip peak
     - two lines, 128 B per cycle
   * - combined peak, 128-element BF16 rows
     - 1.0 row per cycle; the 0.9 target needs each path at 90%
   * - bandwidth-delay product at 400 cycles
     - 800 lines (51.2 KB) of the 1,024-line landing buffer
   * - merge window
     - 3/16 of the line ring (192 lines), within the 224 lines left beside the
       bandwidth-delay product
   * - IDs in flight, 256-byte rows
     - about 100 of 128 per port
   * - reducer
     - 64 BF16 elements per cycle, one path's 128 B per cycle
   * - reducer, 8-bit rows (INT8, E4M3, E5M2)
     - 64 elements, 64 B per cycle, so 128-element rows run at 0.5 rows per
       cycle per path (no rate is specified)
   * - merger per bag, ``D`` = 128
     - 8 partial beats per path, 8 output beats in FP32
   * - off-chip reducer wait, all rows off-chip
     - one minus bus utilization, so the 10% wait target needs at least 90%
       bus utilization in that run
   * - bag slots in use, 50/50 mix
     - about 12 typical, about 40 at worst, of 64
   * - FP32 add, multiply
     - three and two pipeline stages

Configuration
=============

``NUM_BANKS`` (16) and ``LANDING_BYTES`` (65,536) are parameters of
``msm_top``. Every other size is fixed by ``msm_pkg``. ``make synth``
synthesizes the full size. ``make pnr`` places and routes two banks and a
16 KB landing buffer from the same configuration and constraints, because the
full-size design is beyond the layout flow's practical cell count. At the
reduced size the tier holds 4,096 lines and the landing buffer 256 lines
(64 slots), and ``MERGE_WINDOW`` resets to 48.
