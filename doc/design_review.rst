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
       returning, and a job's first sample.
   * - 3
     - A row shared by two tables of every sample, 400 lines apart in the
       stream, joins the older read as a waiter. Slots free in issue order,
       so the old slot holds back every later free and the lines in flight
       fall to 624 of the 800 the memory latency needs, about 5% of wait per
       such pair against a 10% budget.
     - medium
     - A merge is made only within ``MERGE_WINDOW`` lines of the allocation
       point; the register resets to 3/16 of the landing lines.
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
       count).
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
     - ``onchip-test``: single-bit error, load read and load write of the
       same line 0 to 7 cycles apart, then a read that returns the written
       data.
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
       ``load_port`` and ``load_bursts``.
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
       writes next to and into an uncorrectable word.
   * - 12
     - Two tables share storage with different row lengths (BF16, ``D`` 64
       and 128, same base). The merge directory matches on address only, so
       the longer row joins the shorter row's slot and reads lines that were
       never fetched.
     - high
     - The slot keeps its line count, and a row joins it only when it needs
       no more lines than the slot holds.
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
     - A long job is followed by a short one and another long one. Output
       backpressure holds the long job's last bags in the walk queue while
       the short job is taken and the list and first offsets rounds of the
       third are read. If the third job's list and offsets went into the
       first job's half at that point, its last bags would read the wrong
       descriptors and offsets.
     - high
     - None needed. A half is released only when the walk reads the offsets
       of its job's last bag, and the next list read waits at intake until
       then. The offsets of the third job go out only after it reaches the
       walk, which is later. Job front end in the architecture now says
       when a half is released, and an assertion checks that no list is
       written into a half in use.
     - Top-level ``review_half_reuse``.
   * - 16
     - Offsets arrays start at different words of their first line (0, 1, 8,
       15 and others). Offsets are described as fetched in rounds of 16
       samples, so a bag whose two offsets lie in two lines would be walked
       once the first line has landed, and a round released after 16
       samples would overwrite a line still needed.
     - high
     - None needed. Rounds are lines of each table's array, and a bag waits
       for the line of its end offset and reads both lines in one cycle. A
       round is released from the table's own starting word. Job front end
       in the architecture now says so. The round count overflowed for
       ``B`` above 16,777,200 and is now rounded up without the carry.
     - Top-level ``review_unaligned_offsets``.
   * - 17
     - A long job is followed by a job aborted at its check (unconfigured
       table, table-list error, ``T`` = 0) or by jobs of ``B`` = 0, then by
       two good jobs. If halves and job numbers advanced for every ring
       entry, the first good job would take the half of the long job still
       being walked, and the walk would wait on the wrong job number.
     - high
     - None needed. Halves and job numbers advance only for jobs that are
       walked. An aborted job reads its list into the half of the next
       walked job. Job front end in the architecture now says so.
     - Top-level ``review_abort_between``.
   * - 18
     - Three jobs of ``T`` = 256 with different lists, each list read while
       the job before is walked. A half must hold 256 descriptors, and the
       256 list writes and table lookups meet the running job's descriptor
       reads and bag lookups.
     - medium
     - None needed. Each half holds 256 descriptors. Descriptor reads wait
       one cycle per list write, and a check lookup holds the bag lookups
       back one cycle, so the running job is delayed but never reads another
       job's entry. Job front end in the architecture now says so.
     - Top-level ``review_max_tables_overlap``.
   * - 19
     - ``CTRL.stop`` is 1 and ``STATUS.halted`` reads 1. Software queues a
       job and resets the block alone. Job ring in the interface let the
       engine read the table list of a job not taken, so a read could be
       outstanding at the reset and its response land after it.
     - high
     - None needed for the case. No table-list read starts while intake is
       closed, so ``halted`` stays 1. A list request could still go out in
       the cycle in which the stop took effect and is now held back with the
       offer. Job ring and STATUS in the interface now state the rule.
     - Top-level ``review_stopped_prod``, with an access on the register
       and load ports in the first cycle after the reset.
   * - 20
     - ``CTRL.stop`` is set while the table list of job K is read, and K's
       first descriptor names a table with ``D`` = 0. Once halted, software
       rewrites the descriptor and clears the stop. Nothing said whether K
       runs with the list checked before the stop or with the new one, nor
       when software may change a table list.
     - medium
     - None needed. A job not taken has its whole list read and checked
       again when intake reopens, so K runs with the new list. Job ring in
       the interface now states this, and that a job's table list and CSR
       arrays must not change from its ``RING_PROD`` write until it
       completes unless it is not taken while the block is halted.
     - Top-level ``review_list_rewrite``.
