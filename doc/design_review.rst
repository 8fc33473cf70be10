============================
Misima-EGR design review
============================

The architecture was reviewed before design work by working concrete cases
through it: requests meeting on the same state, full queues, errors and
resets in mid-operation, and the budgets recomputed. Later changes to the
architecture were reviewed the same way. Every fault that could be shown with
a failing case is listed below with its fix and the test or run that covers
it. Top-level tests are named as ``make dv-test`` lists them, unit tests by
their make target. Runs marked planned do not exist yet.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - A placement update is requested while one job is looking up rows and
       the next is queued. Which of the two jobs sees the new map depends on
       memory latency, so the second job's rows split between the tiers
       differently from run to run and its results are not bit-exact. The
       host also cannot tell when the old map is no longer in use.
     - high
     - Every job descriptor names its map copy. A commit to a copy named by
       any ring entry between ``RING_CONS`` and ``RING_PROD`` is refused with
       SLVERR, and ``RING_CONS`` tells the host when a copy is free.
     - Top-level tests ``copy_per_job`` and ``map_swap`` (jobs alternating
       copies while the previous job drains, table order changing inside a
       job, bit-exact against the model) and ``ring_ownership`` (a commit to
       a copy in use returns SLVERR and changes nothing).
   * - 2
     - In the all-off-chip run a sample holds about 845 off-chip rows, so a
       256-entry history ring has lost a table's entries before its next bag,
       the next interval across samples is never formed, a degree counted in
       rows (at most 8) under-predicts a 32-row bag, and a table missing from
       one sample resets the whole history. The predicting scheduler then
       misses the bus and wait targets.
     - high
     - The cross-sample history (bag lines, next interval, degree in bags,
       pointer) lives in the index-table entry. History entries carry a
       generation tag. A table absent from one sample keeps its entry. The
       walk wraps into the following samples, is clamped to the credits and
       uses the latency measured by the read engine.
     - ``perf_offchip``, ``perf_mixed`` and their ``_full_credit`` twins;
       the reference model's four-stream walk-through (``dv-model-test``);
       ``sched-test``, with the walk-through, tables dropping out and
       returning, and a job's first sample. Top-level ``sched_tag_wrap``
       returns three tables more than 65,536 rows after their last row,
       where the sequence tags have wrapped.
   * - 3
     - A row shared by two tables of every sample, 400 lines apart in the
       stream, joins the older read as a waiter. Slots free in issue order,
       so the old slot holds back every later free and the lines in flight
       fall to 624 of the 800 the memory latency needs, about 5% of wait per
       such pair against a 10% budget.
     - medium
     - A merge is made only within ``MERGE_WINDOW`` lines behind the next
       line to be allocated; the register resets to 3/16 of the landing
       lines.
     - ``test-landing`` with the merge window at zero and at the whole
       ring; top-level ``merge_disabled``. The performance run with a row
       shared 100 rows apart in every sample is planned.
   * - 4
     - A memory-mode job with a wrong range base gets DECERR on every row of
       one table. The error log overflows and memory mode has no ``tuser``,
       so the host cannot tell which vectors are poisoned. A flood of
       corrected ECC entries could even push a poison record out of the log.
     - high
     - Memory mode writes a poison bitmap, one bit per vector, before the
       job completes. Corrected ECC errors are counted with their address
       kept and are not logged.
     - Top-level ``memory_mode`` (row error responses, bitmap checked
       against the model) and ``error_log_drain`` (a full log, overflow
       count); ``ecc_uncorrectable`` (bitmap and ``tuser`` of bags reading a
       double-bit error) and ``ecc_corrected`` (corrected reads counted in
       ``ECC_CORR`` and ``ECC_ADDR``, nothing logged).
   * - 5
     - A table-list read fails on one descriptor, or a job names a table
       never written to the map. The vector length is unknown, so every
       later vector of a memory-mode job lands at a shifted address; after
       reset the length is even undefined.
     - high
     - The table list is read and checked before the first bag, and a job
       that fails the check is aborted with no vectors and an error status.
       ``D`` and the range count are flops reset to zero.
     - Top-level ``tlist_error``, ``unconfigured_table`` and
       ``reset_mid_traffic``, each followed by a clean job.
   * - 6
     - The block is reset in mid-traffic while the host fabric, which also
       serves other instances, still holds reads, a half-written burst and a
       register write. Late responses land in new transactions.
     - high
     - No drain logic. The reset is shared with the AXI peers of every port,
       as the AXI reset rule requires, and the specification says so. A
       reset of the block alone follows ``CTRL.stop`` and ``STATUS.idle``.
     - Top-level ``reset_mid_traffic``, ``random_reset`` and
       ``stop_idle_reset``, with an access on every port in the first cycle
       after each reset.
   * - 7
     - A load-port read of a line finds a single-bit error while a load
       write to the same line, pipelined behind it, lands first. The scrub
       queued after the write restores the old data.
     - medium
     - A load write cancels every scrub of its line, queued or between its
       read and the queue.
     - ``onchip-test``: a row over lines with single-bit errors fills the
       scrub queue while a load read takes maintenance turns, and a
       full-line or partial write of one of the lines is released 0 to 15
       cycles after the row reaches it. The bench watches the bank commands
       and scrub handshakes, counts writes that landed with the line's scrub
       in flight, in a candidate register and in the queue (each must
       occur), and checks that no bank write of the line after the load
       write carries older data. Assertion ``a_no_stale_scrub`` in
       ``msm_onchip``. Also a load read and load write of the same line 0
       to 7 cycles apart. Top-level ``ecc_scrub_write``: the same race 0 to
       15 cycles apart with full and partial strobes, the stored line
       checked through the macro backdoor, then rows over the written
       lines, none poisoned.
       Top-level ``ecc_scrub_write_lines``: eight lines read and written
       with full, partial and zero strobes, the two streams crossing, so
       that some writes land before the scrub of their line is written.
   * - 8
     - Queues that push and pop every cycle, the history ring and the merge
       directory are mapped onto single-port macros. The directory lookup,
       insert and remove then share one port, which caps the off-chip path
       at 67% of the buses.
     - high
     - One-read one-write wrapper on register-file macros or flops.
       Directory entries are validated against the slot ring so a free
       needs no write, and an insert is bypassed in flops to the next row.
     - The macro list of ``make synth``; the performance runs.
   * - 9
     - A tier bank built from 2048 x 39 macros splits each (72,64) code word
       across macros without a write mask, so a write of whole 64-bit words
       that is not a whole line corrupts a neighbouring word beyond
       correction.
     - high
     - A whole-line write goes straight to the bank. Every other strobe
       pattern is a read-modify-write of the whole line.
     - ``onchip-test`` with full, word, byte and zero strobes; top-level
       ``load_port`` and ``load_bursts``; top-level ``ecc_mixed_line``,
       whose partial writes are checked code word by code word through the
       macro backdoor, and ``ecc_write_strobes``, with zero and partial
       strobes over damaged lines, alone and in bursts.
   * - 10
     - With every row off-chip, the off-chip reducer's peak equals the
       buses' peak, so its wait fraction is one minus bus utilization. The
       10% wait target therefore needs at least 90% utilization in that run,
       not the 85% of the bus target.
     - medium
     - Recorded in the budgets. The scheduler margin is sized for 90%.
     - ``perf_offchip`` reports bus use and wait together.
   * - 11
     - A line holds a single-bit error in one word and a double-bit error in
       another. Its scrub, or a partial write to it, re-encodes the whole
       line, so the bad word gets fresh check bits and later reads return
       wrong data as valid.
     - high
     - Scrubs and read-modify-writes write back every uncorrectable word
       that is not fully overwritten with its raw data and check bits.
     - ``onchip-test``: single-bit error in word 0 and double-bit error in
       word 3, scrub, then a re-read that is still uncorrectable; partial
       writes next to and into an uncorrectable word; load reads of lines
       with a correctable and an uncorrectable word (response, data,
       counters and scrub); zero-strobe and partial-strobe beats over lines
       with a correctable word, an uncorrectable word or both. Top-level
       ``ecc_mixed_line``: the same line read by two bags with a scrub
       between, both poisoned, and partial load writes that keep or repair
       word 3. Top-level ``ecc_mixed_load_read``: load reads of such lines
       and their scrubs; ``ecc_write_strobes``: partial beats with none,
       some or all of the bad word's bytes strobed.
   * - 12
     - Two tables share storage with different row lengths (BF16, ``D`` 64
       and 128, same base). The merge directory matches on address only, so
       the longer row joins the shorter row's slot and reads lines that were
       never fetched.
     - high
     - The slot keeps its line count, and a row joins it only when it needs
       no more lines than the slot holds. Row 21 narrows this to exactly
       the slot's line count.
     - Top-level ``shared_storage``; ``test-landing`` with one address at
       different line counts.
   * - 13
     - No credit covers the reader queue. Merged rows take no lines or
       slots, so a bag of 1,024 copies of one row fills the reader queue past
       its end.
     - high
     - Reader-queue entries are a scheduler credit, taken by every issued
       row and returned when the reducer has read it.
     - Top-level ``same_row_1024``; ``test-landing`` with runs of copies.
   * - 14
     - A job with ``B`` = 0 produces no vector, so it never completes and
       blocks the ring.
     - high
     - A job with ``B`` = 0 completes successfully, in order, with no output.
       A job with ``T`` outside 1 to 256 is aborted with ``table_bad``.
     - Top-level ``batch_zero`` and ``tables_zero``.
   * - 15
     - Jobs A (``T`` = 4, ``B`` = 512), B (``B`` = 8) and C (``B`` = 512)
       are queued together, and the stream sink holds ``tready`` low while
       A's last samples are walked. If the walk freed A's descriptor half
       when it read A's last descriptor and took B, C's list and its offsets
       rounds 0 and 1 would be written over A's half while A's last walk
       entries still wait for their offsets, and those bags would read C's
       offsets with no error flagged.
     - high
     - None needed. A half is freed only when the walk reads the offsets of
       the last bag of the job that holds it, and C's list read waits at
       intake until then. C reaches the offsets fetch only after that, so its
       rounds 0 and 1 wait too. Misima-EGR architecture, Job front end,
       now gives the rule. Assertions check that no list is written into a
       half in use and that the offsets fetch takes a job only once the
       walked job two back has ended.
     - Top-level ``review_half_reuse``.
   * - 16
     - Offsets arrays start at different words of their lines, for example
       table 0 at word 0 and table 1 at word 15 with ``B`` = 64. Table 1
       leaves its line 0 after bag (0, 1) and table 0 only after bag (15, 0).
       If round 2 of table 1 were asked for and landed before round 2 of
       table 0, the landed position compared as round and table position
       would pass bag (31, 0), which would read table 0's old round-0 line as
       ``offsets[32]``.
     - high
     - None needed. Lines are asked for and land strictly in round and
       table-list order, and a line waiting for its walk holds back every
       later line, so the compare is exact. Misima-EGR architecture, Job
       front end, now says so and defines a round as a line of each
       array. The round count overflowed for ``B`` above 16,777,200 and is
       now rounded up without the carry.
     - Top-level ``review_unaligned_offsets``.
   * - 17
     - A long job A, then a job X aborted at its check (``table_bad`` or
       ``tlist_resp``, its list read into a half), then good jobs C and D.
       Read literally, D's list goes into the half that the job two back
       left, which is X, and only the walk frees a half, so D is never taken.
       The documents also left open whether jobs with ``T`` invalid or
       ``B`` = 0 hold a half or a job number, and had every job read its
       table list.
     - medium
     - None needed. Halves and job numbers go only to walked jobs. An
       aborted job reads its list into the half that the next walked job
       will use and holds nothing, and a job with ``T`` invalid or ``B`` = 0
       reads no list. Misima-EGR architecture, Job front end, now says so.
     - Top-level ``review_abort_between``, with X as ``table_bad``,
       ``tlist_resp``, ``T`` = 0 and three jobs of ``B`` = 0.
   * - 18
     - Two jobs of ``T`` = 256, the second list read while the first job is
       walked. The RAM table once gave the table descriptors as 256 x 512,
       which split in two halves holds only 128 descriptors per half.
     - low
     - None needed. The descriptor and offsets-address arrays have two
       halves of 256 entries each (512 x 106 and 512 x 46), as Misima-EGR
       architecture, RAMs, lists them.
     - Top-level ``review_max_tables_overlap``.
   * - 19
     - ``CTRL.stop`` is 1 and ``STATUS.halted`` reads 1. Software advances
       ``RING_PROD`` and resets the block alone. The interface forbade only
       taking a job while stopped, so an engine could start the new job's
       table-list read and leave it outstanding across the reset.
     - low
     - No table-list read starts while intake is closed. A list request
       could still be accepted in the cycle in which a stop took effect and
       is now held back with the offer. Misima-EGR interface, CTRL and
       STATUS, now state the rule from the write response on.
     - Top-level ``review_stopped_prod``: no host read for 2,000 cycles, then
       the reset and an access in the first cycle after it.
   * - 20
     - Stop is set while job K's table list is read. Software cannot tell
       before ``halted`` whether K was taken, and if it rewrites K's list
       (for example to fix a bad descriptor) the job may run with either
       list. Neither document said when a table list or CSR array may
       change.
     - low
     - None needed in the RTL. A job not taken has its whole list read and
       checked again when intake reopens. Misima-EGR interface, Job ring, now
       says that a job's table list and CSR arrays must not change from its
       ``RING_PROD`` write until it completes, except for a job not taken
       while the block is halted, which runs with the rewritten list.
     - Top-level ``review_list_rewrite``: K's first descriptor names a table
       with ``D`` = 0, is rewritten once halted, and K runs with the new
       list and no error-log entry.
   * - 21
     - Two tables share storage with different row lengths, and the longer
       row's read has an error response on a line beyond the shorter row.
       The shorter row joined that read in flight, so its bag is poisoned
       for a line it never reads, and the poisoned bags depend on whether
       rows merged.
     - medium
     - A row joins only a read of exactly its own line count, so every
       waiter reads every line of the read and a read's error poisons
       exactly the rows that consume it.
     - Top-level ``shared_storage_row_error`` (found by the seed sweep of
       ``make soak``).
   * - 22
     - The block is laid out unit by unit, each port with its own share of
       the period. Five units had a ready or pulse output that depended
       combinationally on an input (the landing buffer's beat ready on the
       beat's bank, the read engine's request ready on the request's port,
       the placement map's lookup ready on a map command, the merger's slot
       credit on the output stage's ready, the front end's log valid on the
       job record's ready), the reducer's stall event did too, and the top
       formed the counted events and the idle flag with gates of its own.
       Such a path crosses a third unit or the top with no budget left, so
       the unit layouts say nothing about it.
     - high
     - The unit constraints split every unit-to-unit path at the border,
       half the period on each side. Each of those outputs now comes from a
       register or a skid buffer, the status unit forms the events from
       their terms and the register unit the idle flag, so the top holds
       only wiring.
     - ``make pnr``: every unit laid out at 450 MHz with its port budgets;
       the top-level tests, unchanged, for the behaviour.
   * - 23
     - The reducer's INT8 dequantize started from the format register,
       which fans out to 64 lanes before the element select, so the
       multiply, normalize and slot rotate of one stage missed the period
       once the unpack was kept whole for the equivalence check.
     - medium
     - INT8 elements reach the unpack on their own input, and the format
       only selects the result.
     - ``make pnr`` (reducer row); top-level ``int8_rows`` and
       ``cover_int8_scales``.

Training backward path
----------------------

The training backward path was reviewed in the same way before its design,
against the requirements and the architecture's section on it, with the cases
worked through its meeting points with the forward units.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 24
     - Bags 0 to 15 have on-chip targets and one off-chip reference each, and
       bag 16 an off-chip target. The on-chip reducer waits with target 8 for
       staging entry 0 while the off-chip reducer reaches target 16, which
       maps to the same entry. If entry 0 goes to bag 16 when bag 0 retires,
       bag 8 is never staged and the optimizer, working in bag order, waits
       forever; if bag 8 may overwrite it, bag 16's row is lost.
     - high
     - The target of bag ``j`` enters the staging only when ``j`` is below the
       oldest unretired bag plus the staging size. The optimizer retires bags
       in order, every bag delivers exactly one target and one gradient, and
       a reducer waiting on the staging still hands over earlier partials.
     - Top-level ``backward_staging`` (groups of 16 on-chip targets ahead of
       an off-chip one), ``backward_staging_long_onchip`` and
       ``backward_staging_long_offchip`` (the staging full with a target
       waiting from each reducer); ``optim-test`` with on-chip targets far ahead;
       ``reducer-test`` with the staging closed for long stretches; the
       proofs ``optim.admit``, ``optim.pair_stage`` and ``optim.pair``.
   * - 25
     - Gradients laid out as a memory-mode output: a table with 8-line FP32
       gradients beside one with 1-line gradients gives a 576-byte sample
       stride, so about one sample in nine crosses 4 KB and every row it
       references is skipped.
     - high
     - Each backward table has its own gradient array with a power-of-two
       pitch of at least the vector's lines, aligned to it, so no gradient
       row crosses 4 KB. A bad pitch or alignment fails the table-list check.
     - Top-level ``backward_pitches``: every pitch, each array starting in
       the last pitch of a 4 KB page, and jobs with a bad pitch or alignment
       aborted between good jobs.
   * - 26
     - A default index present in every sample of a 2,048-sample batch has
       2,048 references, over the forward limit of 1,024 per bag, so it is
       skipped on every step, and splitting it gives a different Adagrad
       update.
     - medium
     - A backward bag holds up to 16,777,215 references, fetched in chunks,
       and the close record's row counts are 24 bits wide.
     - Top-level ``backward_every_sample``, on each tier, and
       ``backward_long_bags`` (rows of 1,023 to 2,049 references).
   * - 27
     - A reset shared with the peers arrives while an off-chip row has two of
       its five write beats sent and an on-chip row three of five lines
       written. Those rows mix new and old data, the counters and log are
       cleared, and a rerun would update finished rows twice.
     - medium
     - The interface specification states that such a reset leaves every
       target row of the job undefined and that the host restores the job's
       tables before a rerun. A stop takes effect after the backward job.
     - Top-level ``backward_reset`` (idle after the reset, everything outside
       the job intact, a rerun on restored tables equal to the model) and
       ``backward_stop``.
   * - 28
     - A forward job lists table 5 at positions 0 and 1, and row X appears in
       bags of both. References that are sample numbers reach only one
       position's gradients, and two descriptors for table 5 would both read
       the old X, so one update is lost.
     - medium
     - A reference names a row of the table's gradient array, which the host
       fills with the gradients of every position that lists the table, so
       one descriptor updates X once.
     - Top-level ``backward_table_twice``: the forward job, its backward job
       and the forward job again.
   * - 29
     - With the Adagrad state stored after the row's elements, a
       128-element BF16 row takes 5 lines and a 5-line stride puts one row in
       13 across 4 KB; a 256-element FP32 row with its state needs 17 lines,
       past the 16-line row limit of every unit.
     - high
     - The state lives in a state array of the table in off-chip memory, read
       as one line per unique row and written as one beat with a 4-byte
       strobe.
     - Top-level ``backward_adagrad_wide`` (256-element FP32 rows on both
       tiers), ``backward_one_beat_rows``, ``backward_duplicate_refs`` and
       ``backward_state_lines`` (consecutive rows sharing state lines, also
       across a table boundary).

FP8 row formats
---------------

The FP8 row formats were reviewed in the same way before their design,
against the requirements and the architecture's section on them, with the
cases worked through the placement map, the reducer's unpack and the
backward path's target checks. No fault was found. The review confirmed that
every E4M3 and E5M2 encoding at every exponent offset from -16 to 15 is a
normal or zero FP32 value, so the unpack needs no rounding, and that 8-bit
rows run at half the bytes per cycle of 16-bit rows, 0.5 rows per cycle per
path for 128-element rows, for which no rate is specified. The tests that
cover the formats are listed in the verification document, under FP8 row
formats.

Exchange between instances
--------------------------

The exchange between instances was reviewed in the same review as the FP8
formats, against the requirements and the architecture's section on it, with
the cases worked through its meeting points with the merger, front end,
output stage, stop and reset. The tests named below come with the top-level
integration of the exchange unit and are all planned.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 30
     - Homes alternate by table between two instances. If a member's partial
       could leave only through the in-order release, and a home bag is
       released only after its remote partial has been added, A's bag
       ``k - 1`` goes to B, B combines and releases it, and only then sends
       its own partial of bag ``k`` back to A. That takes about 140 cycles a
       bag against 32 cycles of reads, so the buses carry beats in about 23%
       of cycles and every slot is full.
     - high
     - Member bags go to the exchange unit in bag order as soon as their
       local partial is complete, passing home bags that still wait. The
       in-order release only frees their slots.
     - Planned top-level ``perf_xchg`` (two instances at the target
       workload) and ``xchg_mixed_homes`` (sharded and local tables with
       homes alternating, member bags passing waiting home bags).
   * - 31
     - Jobs X, Y and Z carry tags 1, 2 and 1, and one member runs Y before
       X. The home fails the member for X but keeps its Y packets. X's
       packets arrive later while the home runs Z, match Z's first bag
       exactly, and are added into Z's vectors unpoisoned. With Z tagged 3,
       X's packets block the partition for good.
     - high
     - A 16-bit job sequence number, drawn from one counter for every
       instance that exchanges, in the job descriptor and every header,
       compared by serial arithmetic. A head packet of an older job is
       dropped and its lines returned, a packet of the current job that
       does not match fails the member and is dropped, and a member that
       has started a newer job with nothing of this one buffered fails at
       once.
     - Planned top-level ``xchg_job_order`` (members given different job
       orders), ``xchg_seq_repeat`` (a sequence number repeating an old
       one) and ``xchg_header_mismatch``: stale packets dropped and counted,
       failures logged, the following jobs bit-exact.
   * - 32
     - Both members queue a long backward job and then a forward job with
       sharded tables. One member finishes the backward job 1.4 million
       cycles later, so the home's first bag times out after 2^20 cycles and
       every home vector of the job is poisoned, with no error anywhere else.
       A job without sharded tables queued on one member does the same.
     - high
     - A member sends a job marker, which needs no credit, when it starts a
       job with sharded tables. The home's wait on a member is limited only
       once that member has started the home's current job.
     - Planned top-level ``xchg_long_backward`` (no timeout, bit-exact) and
       ``xchg_member_stop`` (a member that stops in mid-job times out).
   * - 33
     - The group is reset with a partial and a credit return still in the
       network. After the reset the stale partial mismatches the rerun's
       first bag, and the stale credit return gives a sender 137 lines for a
       partition of 128, so a later packet overflows it. A lone reset never
       returns the lines held in the wiped partition, and repeated resets
       starve the sender.
     - high
     - After reset an instance discards everything from a source until that
       source's sync, and on enable it sends a sync to each peer. A sync
       that arrives outside that wait clears the partition, restores 128
       lines of credit, fails the source for the current job and is
       answered. Header beats are marked in ``tuser``, so a packet cut
       short by a reset is dropped. Misima-EGR interface, Clock and reset,
       allows a reset only once the instance and its peers show each other
       synced, so that no sync crosses a reset.
     - Planned top-level ``xchg_group_reset`` (packets and credit returns in
       flight), ``xchg_lone_reset``, and the proof ``xchg.credit`` (lines
       conserved between each sender's credit and its partition at each
       receiver across syncs).
   * - 34
     - Software writes stop to two members while one has already started
       the next job. One member halts, the other keeps sending into a
       partition that is never freed, neither reaches idle, and a reset of
       one instance alone cannot be reached safely.
     - medium
     - Stop and idle keep their meaning for the AXI ports and the exchange
       send side. A lone reset needs no stop across the group, because the
       sync restores credits and partitions and the peers fail the reset
       instance for their current jobs.
     - Planned top-level ``xchg_lone_reset``: stop, idle and reset of one
       instance while its peers run jobs that include it; the peers' jobs
       complete with the failure logged and the next jobs are bit-exact.

Invariants
----------

The requirements rest the design on four invariants. Bags leaving in
admission order and no AXI ID reused while outstanding are proved at small
sizes by ``make prove`` (merger and read engine ID pool). No slot read before
its last beat lands or freed while a waiter remains is proved unbounded for
the landing buffer at 32 lines and 8 slots by ``make prove``, and simulated
by the landing buffer's own testbench with the same checker. That every
credit comes back once the inputs go quiet is proved only with the scheduler
held to 8 lines, 2 slots and 2 readers (``make prove-landing-drain``). Every index reduced
exactly once per bag is proved only in the part that lies in the merger (the
partials counted per bag equal the paths with rows, each partial beat written
once and added at most once). The rest, the front end's per-tier row counts
and each reducer crediting every row once, is checked by simulation through
the bit-exact comparison of every vector with the reference model.
