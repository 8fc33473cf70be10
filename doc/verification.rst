============================
Misima-EGR verification
============================

The block is verified against one transaction-level reference model in C++
(``dv/model``), written from the interface specification. The top-level
testbench (``dv/tb``) is a C++ harness around the Verilator model of
``msm_top``. It builds every job from explicit or random bags, runs the
reference model on the same memories, and compares every pooled vector, its
poison flag, the error log and the counters with the model. Its AXI memory
models add random latency, reordering across IDs, backpressure and injected
error responses. For a backward job the model also gives every row update
and the write that carries it, the table memories take the block's write
bursts, and each burst and the memory after the job are compared with the
model. The hardest units also have testbenches of their own (``dv/unit``),
and the FP32 lanes and the optimizer's step units are checked against
SoftFloat vectors (``dv/tests/fpu``).

Test plan
=========

Most top-level tests follow one feature or corner case of the requirements.
The cases below are those where two requests meet on one tier line, or where
the scheduler's sequence tags wrap, and where the outcome is visible only
through later reads. Each test checks every consequence that the interface
specification gives at the ports and registers, with expected values from the
reference model. They run at both build sizes.

.. list-table::
   :header-rows: 1
   :widths: 28 22 50

   * - Case
     - Test
     - Checked
   * - load write to a line whose scrub is queued
     - ``ecc_scrub_write``, ``ecc_scrub_write_lines``
     - The stored code words through the macro backdoor 300 cycles after the
       write, a load read of the line (data and OKAY), bags over its row
       (exact and not poisoned), ``ECC_CORR`` within the reads that could
       find the error in the order the reads saw, ``ECC_ADDR`` among those
       lines, and no log entry. The backdoor also shows which writes landed
       before any scrub of their line was written.
   * - load read of a line with one correctable and one uncorrectable word
     - ``ecc_mixed_load_read``
     - SLVERR with the correctable word corrected and the other as stored,
       one count in each of ``ECC_CORR`` and ``ECC_UNCORR``, ``ECC_ADDR`` set
       to the line and no log entry. After the scrub the stored line has only
       the correctable word repaired. A bag over the row is poisoned with
       ``ecc_uncorr`` and logged.
   * - zero-strobe write beat over a damaged line
     - ``ecc_write_strobes``
     - OKAY, the stored line unchanged with its errors 300 cycles later and
       nothing counted. Behind a corrected load read of the line, the read's
       scrub still lands.
   * - partial write beat over a damaged line
     - ``ecc_write_strobes``, ``ecc_mixed_line``
     - SLVERR only when strobed bytes of an uncorrectable word were dropped,
       one count for the read, no scrub, and the stored line merged under a
       fresh code with an uncorrectable word kept unless all eight of its
       bytes were written. Single beats and bursts, then load reads and bags
       over the rows.
   * - table absent for more than 65,536 off-chip rows
     - ``sched_tag_wrap``
     - Three tables return 65,537, 65,664 and 65,790 rows after their last
       row, across the 256 rows in which the history slot of that row holds
       the same 16-bit tag again. Every vector is bit-exact and in order,
       ``STATUS.idle`` rises within its bound, and ``LAND_OCC`` holds still
       and ``LAND_PEAK`` reads 0 after a write. The reference model's
       ``history_tag_wrap`` keeps the table's entry over the gap and lets the
       returning row annotate no other row.

Training backward path
======================

The backward path is checked by the reference model's own tests, by
top-level tests that run backward jobs through the table ports' write
channels, and by unit testbenches of the units that the path added or
changed. Its proofs are described under Proofs.

Reference model
---------------

``ReferenceModel::run_backward`` (``dv/model/msm_backward.cpp``) runs a
backward job as the interface specification (Backward jobs) states it. It
checks the table list, with the pitch and alignment of each gradient array,
applies the row checks to every unique row and logs the rows that fail them,
and sums the references of each remaining row into partial ``i mod 4``. For
Adagrad it forms the sum of squares in the fixed lane and partial order. It
then takes the scalar step, packs the new row into its format with round to
nearest even, and lists the writes. An off-chip row is one burst with the
row's strobes, a state word is one beat with a 4-byte strobe, and an on-chip
row is a set of tier lines with their strobes. Subtraction, division and
square root run on the host float unit, which rounds them correctly. FP16
packing has its own routine, which the model tests compare with the
compiler's ``_Float16`` conversion on a stride through the FP32 encodings
where the compiler has that type.

The off-chip lines that backward jobs write are kept in an overlay
(``LineOverlay``) over the memory image that the testbench serves, so later
jobs read the updated rows. A byte whose write failed becomes unknown, and a
model read of it is reported as a test-construction fault.

.. list-table:: Backward tests of ``msm_model_test``
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Checked
   * - ``backward_arithmetic``
     - square root, division and subtraction at zeros, infinities, NaNs and
       subnormals, FP16 rounding of hand-worked values (overflow, ties,
       subnormals), three cases where another order of the sum of squares
       gives a different result, SGD and Adagrad steps worked by hand, a
       negative state giving the canonical NaN in BF16 and FP16, and the
       order of the gradient sum
   * - ``backward_encoding``
     - job and backward table descriptor fields at their bit positions, both
       ways, and ``wr_resp`` in ``JOB_STATUS`` and in a log entry
   * - ``backward_table_check``
     - a pitch below the gradient's lines, not a power of two, 0 or above 16,
       a misaligned array, ignored address bits, a table-list read error,
       zero tables, and a job whose unique rows have no references
   * - ``backward_sgd_writes``
     - for FP16 rows on both tiers, the burst's address, port, strobes and
       data, tier lines with a partial last line, and a forward job reading
       the updated row through the overlay
   * - ``backward_adagrad_state``
     - for BF16 rows and gradients with factors, the state word's line,
       strobe and value, and the row computed from the new state
   * - ``backward_skip_causes``
     - every skip cause with its log entry (row order, INT8 target, short
       stride, a row past the tier, beyond the table or across a 4 KB page,
       ``ref_bad``, a failed gradient read, CSR errors on references and
       unique rows), and a failed write counted as updated and logged

``make dv-model-test`` passed all 24 model tests on commit ``ea31766``.

Write channels of the table memories
------------------------------------

Each table-port memory model takes write bursts with random ``awready`` and
``wready``, accepts W beats ahead of their address, stores a complete burst
under its strobes unless an injected write error is its response, and
returns responses after a random latency and in random order across IDs, or
after a fixed latency in the full-rate mode. The port checkers cover the
write channels as they cover the read channels, and ``awvalid``, ``wvalid``
and ``bready`` join the outputs that must be low in reset.

Each burst is compared under its strobes with the model's write of the
oldest job that has writes left to make. A backward job must not complete
before its writes have been answered, and ``STATUS.idle`` must not rise with
a write outstanding. After the jobs, the off-chip lines and tier lines
written are compared with the model, and ``ROWS_UPDATED``, ``ROWS_SKIPPED``,
``TBL0_WRITES`` and ``TBL1_WRITES`` are checked with the other counters. The
testbench notes (Table-port writes) give the settings and the rules in full.

Top-level tests
---------------

The tests of ``dv/tb/tb_tests_backward.cpp`` lay out the table list, unique
rows, offsets, references, factors, gradient arrays and state arrays in the
memories and run backward jobs alone or among forward jobs. Each test checks
every write burst as above, the job statuses, the error log, the counters
and ``STATUS.idle`` against the model, and then the off-chip lines written
and the tier lines it placed. The last column gives what a test checks
beyond that.

.. list-table:: Top-level backward tests
   :header-rows: 1
   :widths: 24 42 34

   * - Test
     - Drives
     - Checked
   * - ``backward_formats``
     - four backward jobs back to back (SGD and Adagrad, FP32 and BF16
       gradients, with and without factors) over FP32, BF16 and FP16 rows on
       both tiers, D of 100, 128 and 40, state arrays starting at random
       words
     - as above
   * - ``backward_every_sample``
     - one row referenced by all 2,048 samples of a batch on each tier, BF16
       gradients with factors
     - as above (row 26 of the design review)
   * - ``backward_duplicate_refs``
     - the same gradient row several times in a bag and in consecutive bags,
       consecutive rows sharing state lines
     - as above
   * - ``backward_table_twice``
     - a forward job listing table 5 twice (weighted sum and mean) and
       table 9 once, its backward job with one gradient array per table, and
       the forward job again
     - the second forward job's vectors from the updated rows (row 28 of
       the design review)
   * - ``backward_last_beat_error``
     - error responses on the last beat of the last reference of the last
       row, and of a middle row's last reference
     - both bags logged with ``row_resp`` and not written
   * - ``backward_row_checks``
     - unique rows equal, descending and after a row without references, an
       INT8 target, a short stride, a row across a 4 KB page, a tier row
       past the tier's end, a row beyond the table, decreasing offsets, and
       references at and above ``G``
     - each skip cause, and the tier's last lines unchanged
   * - ``backward_read_errors``
     - error responses on the unique-row, offsets, reference and factor
       reads, on an off-chip target, a state line and a gradient row, and an
       uncorrectable word in an on-chip target
     - the causes of each failed bag, and no write for it
   * - ``backward_write_errors``
     - error responses on three row writes and one state write, then a second
       job on other rows
     - ``wr_resp`` in the job status, one log entry per failed burst, the
       rows counted as updated, the second job unaffected
   * - ``backward_forward_sequence``
     - forward, backward, forward, backward and forward jobs on the same rows,
       all queued at once
     - each forward job reads the rows as the jobs before it left them
   * - ``backward_map_swap``
     - a table placed differently in the two map copies, with jobs alternating
       copies around backward jobs
     - each job reads and writes its own copy's storage
   * - ``backward_staging``
     - groups of 16 on-chip targets with one off-chip reference each, ahead
       of an off-chip target, at 300 to 500 cycles of table latency
     - as above (row 24 of the design review)
   * - ``backward_adagrad_wide``
     - 256-element FP32 rows on both tiers with Adagrad and factors, 16-line
       rows and gradients
     - as above (row 29 of the design review)
   * - ``backward_one_beat_rows``
     - one-line rows and gradients over 320 and 200 consecutive rows, with
       every table and host port at full rate
     - as above
   * - ``backward_reset``
     - a reset of the block and its peers while writes are outstanding, at
       200 to 400 cycles of write-response latency
     - idle after the reset, every off-chip byte outside the job's strobes
       and every tier line the job does not write unchanged, and a rerun on
       restored tables equal to the model (row 27 of the design review)
   * - ``backward_stop``
     - ``CTRL.stop`` after the first write of a backward job with a forward
       job queued behind it
     - the backward job completes, nothing is outstanding at
       ``STATUS.halted``, and the forward job is either completed or not
       taken until the stop is cleared
   * - ``backward_pitches``
     - gradient arrays at pitches 1, 2, 4, 8 and 16, each starting in the
       last pitch of a 4 KB page, then five jobs with a bad pitch (3, 0, 24,
       below the gradient's lines) or a misaligned array in the second
       descriptor, then a good job
     - the five jobs aborted with ``table_bad`` between good ones
   * - ``backward_staging_long_onchip``
     - 40 on-chip targets in FP16 and FP32 with 12 to 16 references of their
       own each (4 to 6 at the reduced size), at 400 to 600 cycles of table
       latency
     - as above, and the first gradient read of some bag at least 150 cycles
       before the state write of the bag eight places earlier, so that a
       target of the on-chip reducer met a full staging
   * - ``backward_staging_long_offchip``
     - 48 off-chip targets with 10 to 16 references of their own each and
       factors, both write channels held until the read buses have been
       quiet for 1,500 cycles
     - as above, no write burst taken while held, and reads resuming after
       the release, so that a target of the off-chip reducer met a full
       staging
   * - ``backward_long_bags``
     - unique rows of 1,023, 1,024, 1,025 and 2,049 references on both
       tiers, 1,024 and 1,025 copies of one gradient row, and short rows
       between them
     - as above
   * - ``backward_state_lines``
     - two Adagrad jobs over runs of adjacent rows whose state words share
       lines, with the state arrays of three tables back to back, so that a
       line is shared across a table boundary and across the row of a fourth
       table
     - as above, the second job reading the states the first one wrote
   * - ``backward_write_id_pool``
     - SGD over 384 one-line off-chip rows with one one-line gradient each,
       write responses after 2,000 to 2,500 cycles
     - as above, and all 64 write IDs of each port in flight, never more
   * - ``backward_skip_causes``
     - 19 short jobs in turn, each with one skip cause alone: ``ref_bad``,
       ``row_order``, ``target_fmt``, ``stride_short``, ``row_addr`` (page,
       tier end, beyond the table), ``bag_bad`` (decreasing offsets, more
       than 16,777,215 references), ``csr_resp`` (each of the four arrays),
       ``row_resp`` (target, state line, gradient), ``ecc_uncorr`` and
       ``wr_resp`` (row and state write)
     - after each job its status, log entries and counters, the lines of
       every row it left unwritten, and no table-port read of a line of a
       row that failed a row check or of a gradient row whose reference is
       at or above ``G`` or came in a failed beat
   * - ``random_backward_stream``
     - ten forward and backward jobs over three shared tables of random D,
       format (INT8 included) and tier, queued a few at a time, with random
       latency, backpressure and response order on every port
     - as above
   * - ``random_backward_errors``
     - as ``random_backward_stream``, with read errors on rows, state lines,
       gradient rows and references, uncorrectable tier words, and write
       errors in the last job only
     - as above
   * - ``perf_backward``
     - 26 off-chip tables of 128-element BF16 rows, Adagrad, FP32 gradients,
       64 unique rows a table with 1 to 8 references each, every port at a
       fixed 400 cycles and full rate
     - read-bus use of at least 0.85 on each table port over 20,000 cycles
       from 3,000 cycles after the first row read, with the job still
       running, and the off-chip lines afterwards. Write bursts per cycle and
       the peak of write IDs outstanding are printed without a target.

Write errors are placed only where no later job reads the row, because a
failed write leaves the row undefined. ``make dv-test`` runs every backward
test, the two random ones on further seeds, and ``perf_backward`` is one of
the runs of ``make dv-perf``. ``backward_host_ids`` checks that a backward
job's arrays are read on their own host IDs, each in job order, between two
forward jobs, and ``backward_job_queue`` queues three short backward jobs
with one ``RING_PROD`` write, again and again. On the integrated block every
backward test passed in a clean ``.ci/run``, the two random ones on seeds 1
to 13, and ``perf_backward`` met its target on seeds 1 to 3 (91.1% and
87.7% read-bus use at worst). ``backward_job_queue`` and seeds of
``random_backward_stream`` and ``backward_formats`` first stopped on the
front end's assertion ``a_own_bound``: its backward ownership counters had
two bits and wrapped with three backward jobs queued, which without
assertions hung a job. The counters now hold every taken job of the ring,
and those runs pass.

Gradient check
--------------

The block's aggregated gradient ``g`` is not visible at its ports, so it is
checked through the updated rows, which must equal the model's bit for bit.
The model's own ``g`` is checked against float64 sums in the same way as the
pooled vectors. With ``+graddump=FILE`` the testbench writes, for every
updated unique row, its references, factors and raw gradient rows together
with the model's ``g``. ``dv/py/grad_check.py`` checks each element against
the float64 sum of its terms within ``(n - 1) * 2^-24`` of the sum of
absolute values, which holds for any addition order. ``make dv-grad-check``
runs the tests of ``DV_GRAD_TESTS`` (``backward_formats``,
``backward_every_sample``, ``backward_duplicate_refs``,
``random_backward_stream`` and ``backward_long_bags``) with dumps and checks
each one.

``make grad-check-selftest`` runs the checker on records whose ``g`` is
emulated with SoftFloat in the specification's order, on 60 records spoiled
by leaving out a reference, ignoring a factor or moving an element past the
bound, and on a truncated and an empty dump. Both targets are part of
``make test``.

Unit tests
----------

.. list-table:: Unit tests of the backward path
   :header-rows: 1
   :widths: 16 44 40

   * - Target
     - Drives
     - Checked
   * - ``fe-test``
     - ten jobs, forward and backward mixed (SGD and Adagrad, FP32 and BF16
       gradients, tables on both tiers with every target fault, row order
       faults, decreasing offsets, error responses on array lines, a bad
       gradient layout), and a backward table of 20,000 unique rows of which
       seven have references, on seeds 1 to 4, then two rate runs at 400
       cycles of host latency, one with one reference a row
     - every row, close record, update record, job record and log entry
       against expectations built from the memory and map contents, the
       skip pulses and idle. In the rate runs the rows must leave in at most
       0.85 of the cycles that the read bus needs for them.
   * - ``reducer-test``
     - forward and backward bags (target, state line, gradient rows) with
       the staging refusing targets for long stretches and random
       backpressure on partials, then back-to-back targets with the staging
       open, seeds 1 to 3
     - partials against a binary32 reference in the specification's order,
       staged beats in the staging layout, no partial held back by a refused
       staged beat (at least 20 long stalls), one target beat a cycle, idle
   * - ``optim-test``
     - update records, targets from both reducers, gradient beats with gaps,
       backpressure on both write streams and write responses out of order
       with errors, for SGD and Adagrad, FP32, BF16 and FP16 rows and D from
       1 to 256, with runs for on-chip targets far ahead, an error storm,
       responses held past 64 bursts a port, a reset with writes
       outstanding, one-beat rows and 128-element Adagrad rows, seeds 1 to 3
     - rows and state words bit-exact against an independent binary32
       model, the burst rules, at most 64 writes outstanding a port, the log,
       counts and job status, idle after each run and after the reset, the
       staging's choice on every conflict between the reducers against the
       alternation from reset (at least one conflict in every run with
       targets on both tiers), and at least 0.95 gradient beats a cycle in
       the last two runs
   * - ``fpu-opt-test``
     - a million square roots, a million quotients, a million FP32 values
       packed to BF16 and FP16, and 200,000 optimizer steps, from SoftFloat
       (``softfloatpy``) and ``ml_dtypes`` with NumPy as a second reference,
       once streaming and once with stalls, gaps and two resets of the step
     - every result bit-exact, and the step's latency and sideband
   * - ``rde-test``
     - write bursts through the whole read engine on both ports with AW and
       W backpressure and out-of-order responses with errors, held
       responses until port 0 has all 64 IDs out, then a rate run
     - AW and W fields, data and strobes, no ID reused, each burst completed
       once with its error flag and information, no burst taken with every
       ID out, every ID used, and the rate run's beats one a cycle
   * - ``onchip-test``
     - optimizer writes of whole and partial lines, over damaged lines,
       against pending scrubs, among row reads, load traffic and scrubs,
       beside a full-rate row stream and beside load writes of the same line,
       and a reset with writes in flight
     - stored code words, one whole-line write a cycle, a partial line in
       two accesses, no ECC event on written lines, optimizer writes never
       waiting on row reads while the rows keep moving, and load and
       optimizer writes of one line never mixed
   * - ``regs-test``
     - the status unit alone (``tb_status.sv``) with random terms from all
       four log sources, and the register block with the optimizer's idle
     - ``ROWS_UPDATED``, ``ROWS_SKIPPED``, ``TBL0_WRITES``, ``TBL1_WRITES``,
       log order and overflow, causes in ``ERRLOG_HEAD1[12:0]`` and
       ``JOB_STATUS[12:0]``, ``STATUS.idle``
   * - ``sched-test``
     - target, state and gradient rows of a backward job after a forward
       job, then a forward job
     - backward rows issue up to the line credits past the forward window,
       leave the history and walk untouched, and the next forward job enters
       the history again

All of these are targets of ``make test``. Each passed on commit
``ea31766``, run one after the other with ``DV_JOBS=2``, with the figures
below.

.. list-table:: Unit test figures on commit ``ea31766``
   :header-rows: 1
   :widths: 20 80

   * - Target
     - Figures
   * - ``fe-test``
     - rate runs with rows dispatched in 0.38 and 0.80 of the read bus's
       cycles (8,045 of 21,004, and 5,401 of 6,760 with one reference a row)
   * - ``reducer-test``
     - 113 to 128 long staging stalls checked a seed
   * - ``optim-test``
     - 1.000 gradient beats a cycle in both rate runs on every seed, 64
       writes outstanding on a port with responses held, and 13 to 55 staging
       conflicts in every run with targets on both tiers
   * - ``fpu-opt-test``
     - 1,000,080 square roots, 1,001,117 quotients, 1,000,055 values packed
       to each of BF16 and FP16 and 200,000 steps, none failed in either run
   * - ``rde-test``
     - 1,400 write bursts a seed, 289 and 305 of them answered with errors,
       50 held on an empty ID pool, and the rate run at one beat a cycle
   * - ``onchip-test``
     - 1,024 whole lines in 1,028 cycles, 64 partial lines in 134 cycles,
       and 256 optimizer lines in 260 cycles beside 256 row beats in 268
       cycles at 4 banks and 394 at 2
   * - ``sched-test``
     - every landing line in flight for backward rows (256 at 16 KB and
       1,024 at 64 KB), past a forward window of 144 lines
   * - ``regs-test``
     - 241 to 343 cycles a seed with two skip terms, and the log overflowed
       on every seed

FP8 row formats
===============

Two unit-level checks take the FP8 decode alone. ``fp8-unpack-test`` runs
every byte of both formats at every exponent offset from -16 to 15 (16,384
values) through one unpack lane, against a table that ``dv/py/fp8_table.py``
writes from ``ml_dtypes`` (``float8_e4m3fn``, ``float8_e5m2``) scaled by
``2^k`` in float64 and checked exact in float32. ``reducer-test`` adds FP8
rows of both formats at random offsets and row lengths of 1 to 256 elements
to its random forward mix, in sum and weighted sum, with element values from
the same table, and times one bag of each length class, which must take
``ceil(D/64)`` lane cycles a row.

The tests of ``dv/tb/tb_tests_fp8.cpp`` write the bytes of every FP8 row
themselves and fill the rest of each row's lines at random, so that bytes
past ``D`` must be ignored. The expected vectors, log entries and counters
come from the reference model, and the pooled vectors of the data tests are
also checked against float64 sums (``DV_POOL_TESTS``). The register tests
compare every read with the model and with the values committed.

.. list-table:: Top-level FP8 tests
   :header-rows: 1
   :widths: 24 42 34

   * - Test
     - Drives
     - Checked
   * - ``fp8_encodings``
     - one 256-element table of each format at offsets -16, 0 and 15, four
       rows on each tier: all 256 codes in element order, the same with the
       sign flipped, random finite codes, and all codes in reverse order.
       Single-row bags, bags across both tiers, cancelling pairs, empty bags
       and bags of 6 and 11 rows, in sum, mean and weighted sum, one job
       with FP32 and one with BF16 output
     - every vector bit for bit, so every zero, subnormal, normal, largest
       finite value, NaN and E5M2 infinity is seen alone in its lane
   * - ``fp8_row_lengths``
     - D of 1, 63, 64, 65, 128, 129, 192 and 256 (one to four lines), E4M3
       and E5M2 ranges on both tiers, random offsets, FP32 and BF16 output
     - as above
   * - ``fp8_mixed_formats``
     - all six formats in one table on both tiers, at offsets 15, -16 and
       -7, single rows of each range and bags across the formats
     - the FP32, BF16, FP16 and INT8 rows unscaled by the offset
   * - ``fp8_duplicate_rows``
     - 40 bags over 13 FP8 rows, one row in a third of all references, a
       row repeated within a bag, offsets -16 and 15
     - as above, with rows merged in flight
   * - ``fp8_memory_mode``
     - mean and weighted sum of both formats with BF16 output, written to
       memory
     - vectors and poison bitmap in memory
   * - ``fp8_format_refused``
     - commits with ``fmt`` 6 or 7 in the first or last valid range, with
       ``count`` 3 and 16, then ``fmt`` 6 and 7 in every range at or beyond
       ``count``
     - SLVERR, ``MAP_CMD`` and the entry read back unchanged and a job on
       the table unchanged. Beyond ``count`` the commit is accepted and the
       word reads back as written.
   * - ``fp8_exp_offset``
     - ``MAP_META`` writes, commits with ``exp_offset`` -16, -1, 0, 15 and a
       random value in both copies
     - ``ID`` 0x4D534D03, ``exp_offset`` 0 after reset and read back
       through ``MAP_CMD``, meta 0 for an entry never committed
   * - ``fp8_backward_skip``
     - an SGD and an Adagrad job over a table with BF16, FP32, E4M3 and
       E5M2 ranges on both tiers
     - every FP8 target skipped with ``target_fmt`` (log entry,
       ``ROWS_SKIPPED``, row unwritten) and the other targets updated

``fp8_encodings``, ``fp8_row_lengths``, ``fp8_format_refused``,
``fp8_exp_offset`` and ``fp8_backward_skip`` also run at the reduced size. On
the block with the FP8 formats every FP8 test passed on seeds 1 to 7 at full
size, the five above passed on seed 1 at the reduced size, and the four data
tests passed the pooled-result check on seed 1.

Coverage
========

``make coverage`` rebuilds the top-level testbench and the unit testbenches
with Verilator's line coverage (``--coverage-line``) and cover properties
(``--coverage-user``), runs them, merges their counts and checks the merged
counts with ``dv/coverage/cov_report.py``. Toggle coverage is not built,
because it makes the instrumented top-level model several times larger.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Testbench
     - Runs
   * - top level, reduced size
     - every test of ``make dv-test`` except the five performance runs, on
       seed 1 (the directed, cover, ECC, job-overlap, review, feature and
       backward tests), and the ten random tests also on seeds 2 to 4
   * - landing buffer
     - 16 KB and 64 KB, seeds 1 to 3
   * - on-chip tier
     - 4 and 2 banks, seed 1
   * - lookahead scheduler
     - 16 KB and 64 KB landing buffer, seeds 1 to 3
   * - read engine
     - read port at the 64 KB landing buffer and the write channels of both
       ports, seeds 1 and 2
   * - register block, status unit
     - register port alone and status window alone, seeds 1 to 3
   * - front end
     - seeds 1 to 4 and the two rate runs of ``make fe-test``
   * - reducer
     - seeds 1 to 3
   * - optimizer
     - seeds 1 to 3
   * - FP32 lanes
     - SoftFloat vectors, with and without stalls
   * - square root, divider, pack and optimizer step
     - SoftFloat vectors, 100,000 random ones of each unit after its
       directed ones and 20,000 steps (``COV_OPT_RANDOM``,
       ``COV_OPT_STEPS``), with and without stalls

The top-level model is built at the reduced size (``NUM_BANKS`` 2,
``LANDING_BYTES`` 16,384, with the testbench told the same sizes), because
the instrumented full-size model takes too long to compile. Its C++ is split
into small files and functions (``--output-split``,
``--output-split-cfuncs``) and compiled with ``COV_JOBS`` jobs (3 by
default). The reduced size has the same logic with fewer tier banks and a
smaller landing buffer. Some runs need more tier lines than the reduced tier
has (``sched_settings`` on seed 1 and ``random_bf16_sum`` on seeds 1 and 3
in the last run). Each stops placing rows with a test construction error
(tier full), and the load writes beyond the tier that follow are refused, so
the run fails, but its counts still go into the merge. The read engine's ID
pool of 128 cannot run dry at the reduced size, since the landing buffer has
only 64 slots, so the read engine port has a unit testbench at the full
landing size.

The instrumented top-level build takes its RTL from ``rtl/msm_top.f`` and its
C++ sources and flags from ``dv/tb/tests.mk``, so it includes the units of the
backward path, the backward tests and the table ports' write channels as they
stand. The run list is read from the built testbench, so every backward test
but ``perf_backward`` runs in it (20 of the 21, the two random streams also
on seeds 2 to 4), and so does every test added to the testbench later. The
unit testbenches are built from the file lists and flags of their own make
targets with the coverage options added, and the optimizer and step-vector
benches write their counts when they end, as the FP32 lane bench does.

Every source line and decision arm under ``rtl/`` counts, folded over
instances. A line is covered when a statement block on it ran. Verilator
gives continuous assignments no line points, so the lines counted are those
of ``always`` blocks and functions. A branch is one arm of an ``if``,
``case`` or conditional operator, and an ``if`` without an ``else`` has two
arms. The behavioural macro models under ``rtl/macros``, the assertion
sections inside ```ifndef SYNTHESIS`` and the entries of
``dv/coverage/exclusions.txt`` are left out. The report fails when lines or
branches fall below 90%, when a cover property is not reached and is not
listed as waiting on a named test, or when an exclusion no longer matches
anything. It writes the uncovered lines and branches to
``build/cov/uncovered.txt``. The FP32 lane vectors are drawn with
softfloatpy, so the Python packages that ``.ci/run`` installs into
``build/venv`` must be on the path.

Results
-------

The figures below are from ``make coverage COV_JOBS=4`` on the final RTL,
top-level runs at the reduced size (the FP8 tests among them) and every unit
testbench, the reducer's with its FP8 rows. Every unit testbench run and
every top-level run passed except the three tier-full runs named above. On
the machine, shared with layout and soak runs, the run took 14 minutes
(852 s) from an empty build folder. The exchange unit, which the block
does not yet contain, is not in the run.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Figure
     - Target
     - Result
     - Make target
   * - lines of the block's RTL, top level at reduced size and unit testbenches
     - 90%
     - 100.0% (4,468 of 4,468)
     - ``make coverage``
   * - branches of the block's RTL, same runs
     - 90%
     - 100.0% (1,823 of 1,823)
     - ``make coverage``
   * - cover properties reached
     - all
     - 79 of 79
     - ``make coverage``

Every file is at 100.0% of its lines and branches. Ten files have no line
or branch point, because they hold only declarations, continuous
assignments and instances: the three packages (the exchange unit's among
them), ``msm_fe_bwd``, ``msm_fe_fwd``, ``msm_regs``, ``msm_landing_span``,
``msm_onchip_enc``, ``msm_onchip_dec`` and ``msm_fp32_operand``.

Exclusions
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Code left out
     - Reason
   * - ``msm_recip_rom.sv``, whole file
     - Generated constant table of 1,024 reciprocals, one case item per bag
       length. The tests reach the lengths they use, and every mean-pool
       result checks the entries it reads against the model.
   * - function ``tree_levels`` of ``msm_csa_tree.sv``, ``msm_fe_fetch.sv``
       function ``stream_depth``
     - Constant functions evaluated at elaboration. Verilator folds them, so
       their counters never run.
   * - ``default`` arms of the state machines in ``msm_fe_job``,
       ``msm_fe_offs``, ``msm_fe_bwd_tables`` (backward table list),
       ``msm_fe_bwd_walk`` (backward walk), ``msm_output`` (memory-mode
       assembly), ``msm_regs_access`` (register reads) and
       ``msm_sched_hist`` (walk)
     - The state register is reset and only ever takes named states. The
       four states of ``msm_fe_bwd_tables`` fill its two-bit register.
   * - ``msm_sched_hist``, saturation of the 18-bit prediction
     - The walk adds at most eight bags of each table inside a horizon of at
       most 2,046 lines, and then one last bag of at most 32,767 lines, far
       below 262,143.
   * - ``msm_onchip_rows``, the tail write when the two-entry output buffer is
       full with a read in flight
     - A read is issued only when the buffer has room for it after the pop,
       so that state never occurs.
   * - ``msm_fe_chunk``, the unaligned chunk room (``ALIGN`` = 0)
     - Both instances, the unique-row and offsets chunkers of
       ``msm_fe_bwd_tables``, keep ``ALIGN`` at 1, so the unaligned arm is
       not part of the design. The excluded line also holds the aligned
       arm, which the tests reach.
   * - ``msm_fp32_sqrt``, first root digit 1
     - A nonzero operand is normalized, so the leading pair of radicand bits
       is 4 to 15 and the first digit is 2 or 3. Zero takes the special path
       with a pair of 0.

Uncovered code
--------------

Every line and branch outside the exclusions is covered. Three corners are
reached only by directed tests written for them:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Code
     - Reached by
   * - ``msm_fe_job``, a job offer withdrawn while the job waits for a free
       table-descriptor half, or after its table list was checked
     - ``cover_stop_intake``, which stops intake while a third job waits
       behind a stalled job and a queued one, and then at every cycle of a
       single job's intake
   * - ``msm_regs_access``, a register read that waits for a job-ring
       write or a status write of the same cycle
     - ``cover_register_overlap``, whose register port sends a read zero to
       three cycles after a write of the same register
   * - ``msm_fe_chunk``, a unique-row or offsets request held because the
       element queue behind it is full
     - the last job of ``make fe-test`` on every seed, one table of 20,000
       unique rows of which seven have references. The walk passes over a
       row a cycle, so the 1,024-element chunks run more than 16 ahead of it.

Cover properties
----------------

The cover properties sit in the assertion sections at the end of the RTL
modules. Each marks a corner case of the requirements or a state of the
machinery behind one, and ``make coverage`` fails when one of them is not
reached. The last column names the testbenches that reach it in the run
of the Results above.

.. list-table::
   :header-rows: 1
   :widths: 32 48 20

   * - Cover property
     - Reached when
     - Reached in
   * - ``msm_merger.c_zero_length``
     - a clean bag with no index closes
     - top level
   * - ``msm_merger.c_onchip_only``
     - a clean bag closes with rows on the on-chip tier only
     - top level
   * - ``msm_merger.c_offchip_only``
     - a clean bag closes with rows on the off-chip tier only
     - top level
   * - ``msm_merger.c_slots_full``
     - all 64 bag slots hold a closed bag that has not been released
     - top level
   * - ``msm_merger.c_backward``
     - the last gradient beat of a clean backward bag leaves the merger
     - top level
   * - ``msm_landing_issue.c_eighth_waiter``
     - a row joins an in-flight landing slot as its eighth waiter
     - top level, landing buffer
   * - ``msm_rde_port.c_err_last_beat``
     - an error response arrives on the last beat of a row of two or more
       lines
     - top level, read engine port
   * - ``msm_landing_read.c_poison_mid_bag``
     - a poisoned off-chip row that is not the last of its bag on that path
       goes to the reducer
     - top level, landing buffer
   * - ``msm_top.c_swap_draining``
     - a placement lookup names the other map copy while bags of the previous
       job are still in the merger
     - top level
   * - ``msm_sched_hist.c_case_first``
     - a sample boundary takes update case one (first sample of a job)
     - top level, scheduler
   * - ``msm_sched_hist.c_case_same``
     - a sample boundary takes update case two (same table order)
     - top level, scheduler
   * - ``msm_sched_hist.c_case_changed``
     - a sample boundary takes update case three (order changed, no new
       table)
     - top level, scheduler
   * - ``msm_sched_hist.c_case_new``
     - a sample boundary takes update case four (order changed with a new
       table)
     - top level, scheduler
   * - ``msm_sched_hist.c_degree_max``
     - the lookahead walk uses a table at degree 8
     - top level, scheduler
   * - ``msm_sched.c_lines_exhausted``
     - the next row waits for landing lines
     - top level, scheduler
   * - ``msm_sched.c_slots_exhausted``
     - the next row waits with no landing slot left
     - top level, scheduler
   * - ``msm_sched.c_readers_exhausted``
     - the next row waits with no reader entry left
     - top level, scheduler
   * - ``msm_sched.c_ids_exhausted``
     - the next row waits with no ID credit left on its port
     - scheduler
   * - ``msm_rde_port.c_id_pool_empty``
     - the ID free list of a port is empty
     - read engine port
   * - ``msm_output.c_stream_backpressure``
     - the stream is stalled and the stall has reached the merger
     - top level
   * - ``msm_onchip.c_ecc_corrected``
     - a tier read corrects a single-bit error
     - top level, on-chip tier
   * - ``msm_onchip.c_ecc_uncorrectable``
     - a tier read finds an uncorrectable error
     - top level, on-chip tier
   * - ``msm_onchip_scrub.c_cancel_queued``
     - a queued scrub is dropped because a load write hit its line
     - top level, on-chip tier
   * - ``msm_onchip_scrub.c_cancel_candidate``
     - a scrub candidate, between its read and the queue, is dropped because
       a load write hit its line
     - top level, on-chip tier
   * - ``msm_onchip_turns.c_held``
     - a write of a line waits because a read-modify-write of that line is
       open
     - on-chip tier
   * - ``msm_onchip_update.c_rmw_lost``
     - an optimizer read-modify-write drops strobed bytes of an
       uncorrectable word
     - on-chip tier
   * - ``msm_rde_wr.c_id_pool_empty``
     - the write-ID free list of a table port is empty
     - read engine
   * - ``msm_rde_wr.c_b_error``
     - a write response with an error is passed on
     - top level, read engine
   * - ``msm_rde_wr.c_w_before_aw``
     - a W beat is taken before the address of its burst
     - top level, read engine
   * - ``msm_fe_bwd_walk.c_refs_1024``
     - a backward row of 1,024 or more references goes to dispatch
     - top level, front end
   * - ``msm_fe_bwd_disp.c_state_line_shared``
     - an Adagrad row reads the same state line as the row before it in its
       table
     - top level, front end
   * - ``msm_optim_stage.c_full_on_held``
     - the staging holds eight bags while a beat of a later bag waits on
       the on-chip reducer
     - top level, optimizer
   * - ``msm_optim_stage.c_full_off_held``
     - the same on the off-chip reducer
     - top level, optimizer

Each skip cause of a backward row has a cover property where the cause is
set. The row checks are covered in ``msm_fe_bwd_walk`` for a row with
references, the reference causes in ``msm_fe_bwd_disp`` as a reference is
taken, the read causes in ``msm_optim`` with the bag's last gradient beat,
and ``wr_resp`` in ``msm_optim_write`` as a failed response is queued for
the log.

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Cover property
     - Cause
     - Reached in
   * - ``msm_fe_bwd_walk.c_skip_csr_resp``
     - ``csr_resp`` of the row's own entries
     - top level, front end
   * - ``msm_fe_bwd_walk.c_skip_bag_bad``
     - ``bag_bad``
     - top level, front end
   * - ``msm_fe_bwd_walk.c_skip_row_order``
     - ``row_order``
     - top level, front end
   * - ``msm_fe_bwd_walk.c_skip_row_addr``
     - ``row_addr``
     - top level, front end
   * - ``msm_fe_bwd_walk.c_skip_target_fmt``
     - ``target_fmt``
     - top level, front end
   * - ``msm_fe_bwd_walk.c_skip_stride_short``
     - ``stride_short``
     - top level, front end
   * - ``msm_fe_bwd_disp.c_skip_ref_bad``
     - ``ref_bad``
     - top level, front end
   * - ``msm_fe_bwd_disp.c_skip_ref_csr_resp``
     - ``csr_resp`` of a reference or factor
     - top level, front end
   * - ``msm_optim.c_skip_row_resp``
     - ``row_resp`` of the target, state line or a gradient row
     - top level, optimizer
   * - ``msm_optim.c_skip_ecc_uncorr``
     - ``ecc_uncorr`` of an on-chip target
     - top level, optimizer
   * - ``msm_optim_write.c_wr_resp``
     - ``wr_resp``
     - top level, optimizer
   * - ``msm_regs_map.c_refuse_fmt``
     - a commit refused only for ``fmt`` 6 or 7 in a valid range
     - top level, registers
   * - ``msm_regs_map.c_commit_exp_offset``
     - a commit with a non-zero ``exp_offset``
     - top level, registers
   * - ``msm_reducer.c_e4m3_*``, ``c_e5m2_*`` (11)
     - an unpack cycle whose lanes hold an E4M3 or E5M2 zero, subnormal,
       normal, largest finite value or NaN, or an E5M2 infinity
     - top level, reducer
   * - ``msm_top.c_on_*``, ``c_off_*`` (22)
     - the on-chip or off-chip reducer takes a forward beat of an E4M3 or
       E5M2 row with an element of each of those classes within the row's
       ``D`` elements, one property per path, format and class
     - top level

A cover property that a planned test will reach can be listed in the
exclusion file as ``cover:NAME`` with the test named in its reason. The report
then shows it as waiting instead of failing.

Proofs
======

``make prove`` runs the proof tasks of ``dv/formal`` in parallel with
SymbiYosys and fails on any task that ends with a counterexample, undecided
or past its time limit. Each unit is built at a small size in which its whole
state space is reachable. Input protocols are assumptions, and rules over
time are written with small auxiliary registers in the formal wrappers, never
in the product RTL. Yosys takes only immediate assertions and a clocked
assertion of one expression, so each wrapper states its invariants in that
form. The same properties are concurrent assertions in the RTL or in a
checker bound into the unit testbench, so simulation checks them too.

.. list-table::
   :header-rows: 1
   :widths: 22 16 42 20

   * - Task
     - Engine
     - Proves
     - Kind
   * - ``rde.pool``
     - k-induction, Bitwuzla
     - ID pool of one table port at eight IDs
     - unbounded
   * - ``rde.wpool``
     - k-induction, Bitwuzla
     - write-ID pool and W framing of one table port at four IDs
     - unbounded
   * - ``rde.wpair``
     - k-induction, Bitwuzla
     - write-ID pools of both table ports inside the read engine, with the
       engine's steering of write beats, at four IDs per port
     - unbounded
   * - ``rde.wlive``
     - k-induction (depth 22), Bitwuzla
     - every write ID back within 13 cycles and each port idle with its
       whole pool free 9 cycles after its last beat, with both ports at four
       IDs, bursts of up to four beats and a memory that answers within
       bounds
     - unbounded
   * - ``merger.slots``
     - k-induction, Bitwuzla
     - merger slots, partial beats and credits at four slots
     - unbounded
   * - ``merger.order``
     - k-induction, Bitwuzla
     - merger output in admission order
     - unbounded
   * - ``merger.accept``
     - PDR
     - either path accepted within 12 cycles
     - unbounded
   * - ``landing.slot``, ``landing.order``, ``landing.credit``
     - k-induction, Bitwuzla
     - landing slots, reader order and credits at 32 lines
     - unbounded
   * - ``landing.chain`` to ``landing.land`` (21 tasks), ``landing.bound``
     - k-induction, Bitwuzla
     - line ring, line separation, each line written once, no slot read
       before it has landed, at 32 lines
     - unbounded
   * - ``landing.bmc``
     - abc bmc3
     - every landing property, without the helper invariants
     - bounded, 10 cycles from reset
   * - ``landing.pool``, ``landing.quiet1`` to ``landing.quiet4``
     - k-induction, then BMC, Bitwuzla
     - every credit back within 24 quiet cycles, with the scheduler held to
       8 lines, 2 slots and 2 readers (outside CI)
     - unbounded, in four bounded phases
   * - ``landing.reach``, ``landing.longest``
     - cover, Bitwuzla
     - credits still held in quiet cycle 23 of the last drain phase, and in
       cycle 19 of a drain from reset (outside CI)
     - reachability
   * - ``optim.admit``
     - k-induction, Bitwuzla
     - target staging admits no record, target or state word at or beyond
       the oldest unretired bag plus its eight entries
     - unbounded
   * - ``optim.pair_stage``
     - PDR
     - one tracked bag: the staging's head carries its own record, target
       slices and state word, and only once all of them are in
     - unbounded
   * - ``optim.pair``
     - k-induction, Bitwuzla
     - whole optimizer: gradient beats pair in bag order with the bag's own
       record, once its target and state lines have been taken
     - unbounded
   * - ``optim.pair_bmc``
     - abc bmc3
     - the same with the assertions of ``msm_optim``, the staging and the
       input slices
     - bounded, 14 cycles from reset
   * - ``optim.admit_cover``, ``optim.pair_stage_cover``, ``optim.pair_cover``
     - cover
     - a full window with both reducers waiting on younger bags, a target
       admitted into the last entry before the window wraps, a tracked
       off-chip FP32 Adagrad bag read at its fourth slice, and the third bag
       of an Adagrad job paired
     - reachability
   * - ``rde.cover``, ``rde.wcover``, ``rde.wpcover``, ``rde.wlcover``,
       ``merger.cover``, ``landing.cover``
     - cover
     - the wrappers reach full pools, full slots and waiters, every write ID
       out, a response out of order, an ID reused at once, both write pools
       empty together and one ID number out on both ports
     - reachability

Read engine ID pool
-------------------

The proof builds one table port (``msm_rde_port``) with ``IDS`` = 8. The
memory answers open bursts in any order across IDs and may hold a beat, and
the landing buffer may stall at any time. It is proved that an ID leaves the
free list only while no request holds it, that each allocation gets exactly
one AR burst of the request's length, and that an ID returns to the free list
exactly once, after its RLAST and after its last beat has gone to the landing
buffer. The free count always equals the pool size less the IDs handed out,
an ID returns within four ready cycles of the landing buffer after its RLAST,
and every beat carries its row's landing slot and line.

Read engine write IDs
---------------------

The write-ID proofs share one checker (``msm_rde_wr_check``), which is bound
to a write side (``msm_rde_wr``) and holds the shadow state of its IDs, its
properties and the helper invariants of the induction. The memory answers a
burst only once its address and all its data are in, in any order across
IDs, and holds a response until it is taken. AW and W are ready at will.

``rde.wpool`` builds one write side with ``IDS`` = 4. The optimizer sends
bursts of 1 to 16 beats inside a 4 KB page, framed by first and last flags
and held until taken. It is proved that an ID leaves the free list only
while no burst holds it, that each allocation gets exactly one AW with the
burst's length, that W beats follow allocation order with ``wlast`` on each
burst's final beat, that every response puts its own ID back on the free
list in the same cycle, that the free count equals the pool size less the
IDs handed out, that an idle port has no ID out and, once filled, its whole
pool free, and that ``bready`` stays high once out of reset. Helper
invariants on the free list, the address and data skids and the beats
still to come make the 1-induction hold. ``rde.wcover`` reaches all four IDs
out with their addresses sent, a response for ID 3 while ID 0 is
outstanding, and ID 0 handed out again in the cycle after its response.

``rde.wpool`` covers one write side alone, with its input assumed. It does
not cover the engine's input skid and the steering of a burst's later beats
to the port of its first beat, the wiring of the two write sides to their
ports, or whether an ID ever comes back. ``rde.wpair`` therefore builds the
read engine itself (``msm_rde``) with its read side idle, which shares
nothing with the write side but the idle flag, and sets ``IDS`` = 4 on both
write sides. The engine instances both with the same module and the same
default parameter, so the proof has the arrangement of the design at a
smaller pool. The optimizer's framing and holding are now assumed at the
engine's input, and the checker proves them at the input of each write
side, together with every property of ``rde.wpool`` on each port and that
every beat goes to the port of its burst and to that port only. Helper
invariants tie the engine's input skid to the input stream and the burst
under way. ``rde.wpcover`` reaches both pools empty at once, ID 1 handed out
on port 0 while port 1 holds its own ID 1, and a burst to port 1 right
after the last beat of a burst to port 0.

``rde.wlive`` proves that every ID comes back, on the same build, with
bounds on the environment: a waiting AW or W is taken within one stalled
cycle, the memory answers a burst within four cycles of its address and
data being in, the optimizer leaves gaps of at most one cycle inside a
burst, and bursts have up to four beats. Under these bounds every ID taken
from either pool is back within 13 cycles, and 9 cycles after the last beat
offered to a port, that port is idle with its pool full. The properties
that ``rde.wpair`` proves are assumptions here, and k-induction of depth 22
proves the two bounds. Data, strobes and burst info reach no control state
of the write side, so this task leaves them free, which keeps the model
small. The task also proves that no ID is held for more than the burst
limit plus 8 cycles of the port's own, that is cycles in which no channel
is stalled by the memory, no beat of the burst under way is missing at the
input and the ID still waits for its address or data to go out. The
assertion in the RTL uses the same bound with ``MAX_ROW_LINES`` as the
burst limit. ``rde.wlcover`` reaches, under the same bounds, an ID held for
13 cycles, a port still busy in quiet cycle 8 and both pools empty at once,
so both bounds are tight and the bounds on the environment leave the pools
reachable in full.

Each property is also a concurrent assertion in ``msm_rde_wr`` or in its ID
free list (``msm_rde_ids``), which the read engine's unit test and every
top-level test run:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Property
     - Proof
     - Simulation
   * - an ID leaves the free list only while no burst holds it
     - ``f_alloc_free``
     - ``a_id_free``
   * - one AW per allocation, with the burst's length
     - ``f_aw_once``
     - ``a_aw_once``
   * - W in allocation order, ``wlast`` on the final beat
     - ``f_w_last``
     - ``a_w_beats``
   * - a response returns its own ID at once
     - ``f_return``
     - ``a_id_return``, ``a_b_known_id``
   * - free count plus IDs out equals the pool
     - ``f_free_count``
     - ``a_free_count``
   * - ``bready`` high once out of reset
     - ``f_bready``
     - ``a_bready``
   * - an idle port has its pool home
     - ``f_idle``
     - ``a_idle_home``
   * - framing and holding at each write side's input
     - ``f_wr_framing``, ``f_wr_stable``
     - ``a_first_flag``, ``a_last_flag``, ``a_burst_lines``, ``a_wr_stable``
   * - an ID is held at most the burst limit plus 8 cycles of the port's own
     - ``f_own``
     - ``a_id_back``

The bounded return of ``f_age`` and ``f_drain`` rests on the bounds of the
environment, which a random test does not keep, so simulation checks it in
the form of ``a_id_back``, which holds in any environment. The steering
property ``f_steer`` has no assertion of its own, because the unit test
checks the data of every W beat against the bursts sent to its port.

On commit ``07cad5b``, at one job, ``make prove`` proved ``rde.wpool`` in
3 s, ``rde.wpair`` in 13 s and ``rde.wlive`` in 70 s, and reached every
cover of ``rde.wcover`` in 3 s, of ``rde.wpcover`` in 15 s and of
``rde.wlcover`` in 24 s.

Bag merger
----------

The proof builds the merger (``msm_merger``) with ``SLOTS`` = 4. The FP32
adders and multipliers, the reciprocal table and the partial-sum RAM contents
are cut, so only control is kept. Bags are admitted in order on free slot
credits, close records come in bag order and mark each bag backward or forward
at will, and each path sends the beats of its bags with rows in order. The
vector and gradient ports are stalled at will. It is proved that bags leave in
admission order, a backward bag on the gradient port and any other on the
vector port, that a bag is read out only after its close record is in and
every path with rows has delivered and written back its whole partial, that a
path without rows delivers nothing, that each partial beat is written once and
added at most once, that a reused slot holds no state of its previous bag,
that a credit returns only after its bag was released and sent, and that
either path's input is accepted within 12 cycles. The slots and order tasks
rely on each other's proved invariants, and the acceptance bound relies on the
read spacing proved by the slots task. The bound of 12 is proved but not shown
to be tight. With bags of either kind, ``make prove-merger`` proved the three
tasks and reached every cover of ``merger.cover`` on commit ``ea31766``, in
2 min 31 s at one job, of which ``merger.order`` took 1 min 50 s.

Landing buffer and miss merge
-----------------------------

The landing buffer is built at ``LANDING_BYTES`` = 2048 (32 lines in eight
banks, eight slots, two directory sets), with rows of 1 to 16 lines on four
line addresses, and with the bank data and directory contents as cut points.
The harness issues only against the credits the unit holds and answers each
read with its beats in order on its port. The properties are those of the
checker that the unit testbench also runs: slots allocated and freed in issue
order and never freed under a reader, a fresh row's lines apart from every
live slot, a merged row reading the slot, base and lines of the row it
joined, at most eight waiters per slot, no slot read before all its lines
have landed, each line written once per allocation, rows reaching the reducer
in issue order, and credits taken equal to those returned or held. Once the
inputs are quiet, every credit must be back within 604 cycles.

Every landing property but the drain bound is proved by 1-induction. Helper
invariants in the formal wrapper make the induction hold: the live slots lie
back to back on the line ring from the oldest, no two live slots share a
line, each line of a live slot is requested, arrives, waits in its bank's
write queue and lands in that order, and the first reader of a slot carries
its full line count. A task assumes the properties of the other tasks in all
earlier cycles. Some tasks also assume helpers of the same cycle, which are
proved by tasks of a lower rank that never rest on them, so the argument over
time stays sound. The ranks head the task file. Each task cuts the inputs
that its properties do not rest on and drops the assumptions it does not
need, which only widens what is proved. The two slowest invariants, that
each line has arrived exactly when the read engine has delivered it and that
an arrived line is queued or written, are proved a quarter of the ring at a
time (``landing.arrival0`` to ``landing.arrival3`` and ``landing.beats0`` to
``landing.beats3``). Those tasks and ``landing.taken`` also assume, in the
same cycle, that no line lies in two live slots, stated line by line and
proved on its own by ``landing.single``.

The drain bound (every credit back within 604 cycles of quiet inputs) rests
on a count of the work left that must fall by at least one in every quiet
cycle. The inputs are quiet when no row is issued, the read engine and the
reducer are always ready, and every port with an open burst offers a beat in
every cycle. The induction step of that count (``landing.step``) did not
finish in 20 minutes with Bitwuzla, nor in 15 minutes with Boolector, so
``landing.step`` and ``landing.drain`` are left out of ``make prove`` and run
alone with ``make prove PROVE_TASKS="landing.step landing.drain"``. With the
full credit pool the bound is therefore checked only by ``landing.bmc``,
which cannot reach it. The unit testbench holds the checker's quiet input
low, so simulation does not check it either.

With the scheduler held to a pool of 8 lines, 2 slots and 2 readers of
credit, a bound of 24 cycles is proved on the same build by ``make
prove-landing-drain``, outside CI. The unit cannot be built smaller, because
its eight banks need 16 lines and its four-way merge directory needs eight
slots for two sets, so the pool is narrowed instead. Rows are then at most
8 lines long. The build differs from the full-pool one only in the
scheduler's credit assumption and in the bound that the drain properties
read, so every state reachable with this pool is reachable with the full
one. The tasks therefore rest on all the invariants proved above except the
work count of ``landing.bound``, and ``landing.pool`` proves by 1-induction
that the credits held stay within the pool.

Cycles are counted from the first quiet cycle (cycle 0). The drain is split
at three points, each checked by the phase that ends there and again in
every later cycle of the later phases:

- from cycle 3 on, the issue stages and the request queue are empty and the
  reader's head holds the oldest row left to read (``landing.quiet1``, cycles
  0 to 3)
- from cycle 11 on, every line has been delivered (``landing.quiet2``, cycles
  3 to 11)
- from cycle 12 on, every line is written (``landing.quiet3``, cycles 11 and
  12)

``landing.quiet4`` runs from cycle 12 to 24 and checks that the three counts
read zero in cycle 24. The points follow from the pool. The last row
accepted reaches the decision stage in cycle 1 and its read request is taken
in cycle 2. The 8 lines lie in eight different banks, so no write queue
refuses a beat, and at one beat a cycle they are delivered by cycle 11 and
written by cycle 12. The two readers then read at most four beats each, in
cycles 13 to 20, the last beat reaches the reducer in cycle 22, and its
reader credit and the slot's free are registered in cycle 23.

Each phase is a bounded run from every state that the proved invariants, the
pool and the earlier phases allow in its first cycle. The invariants are
assumed of that state only, and the pool in every cycle. Every state that a
fill of any length reaches at the start of a phase is among those starts, so
the four runs together cover every fill at this size and the whole drain.
After cycle 24 the counts stay at zero, because nothing is issued while the
inputs are quiet and no credit comes back that is not held (``p_credits``).

``landing.reach`` starts where ``landing.quiet4`` starts. It reaches credits
still held in cycle 23, so the bound cannot be lowered for those starts, and
it runs on through cycle 24 with every assumption met, so the check in that
cycle is not vacuous. ``landing.longest`` is a cover from reset that assumes
no invariant. It reaches credits still held in quiet cycle 19, after one row
of 8 lines issued in the last cycle before the inputs went quiet, so the
bound lies at most four cycles above a drain that a real fill takes. That
drain lasts past cycle 12, so the starts of ``landing.quiet1`` to
``landing.quiet3`` can be met as well. The two covers keep their traces as
witness files only, because a VCD of this model takes minutes to write.

The times below are from one run of ``make prove-landing-drain`` at two jobs
(7 min 9 s in all), while other jobs shared the machine. CPU time is that of
the processes that each task starts.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 20

   * - Task
     - Result
     - Wall time
     - CPU time
   * - ``landing.pool``
     - proved
     - 54 s
     - 35 s
   * - ``landing.quiet1``
     - passed, 4 steps
     - 1 min 28 s
     - 56 s
   * - ``landing.quiet2``
     - passed, 9 steps
     - 5 min 30 s
     - 3 min 29 s
   * - ``landing.quiet3``
     - passed, 2 steps
     - 1 min 11 s
     - 43 s
   * - ``landing.quiet4``
     - passed, 13 steps
     - 2 min 25 s
     - 1 min 40 s
   * - ``landing.reach``
     - both covers reached
     - 2 min 0 s
     - 1 min 31 s
   * - ``landing.longest``
     - reached
     - 36 s
     - 27 s

Optimizer target staging
------------------------

The proofs build the target staging (``msm_optim_stage``) at its own eight
entries. Records come in bag order with consecutive bag numbers from any
start, so the 64 bag numbers and the eight entries wrap. Each reducer offers
beats of any bag at any time, and a beat and a record are held until taken.
The optimizer reads and retires only a complete head, and the job holds the
optimizer. The oldest unretired bag is counted in the wrapper from the records
and retirements, apart from the staging's own window.

``optim.admit`` proves, with the staging RAM cut, that no record, target beat
or state word of a bag at or beyond the oldest unretired bag plus eight is
taken, and that at most eight bags are staged. Two helper invariants make the
1-induction hold: the staging's count and oldest bag equal the wrapper's, and
entry ``e`` is valid exactly for the bag ``(e - oldest) mod 8`` places past the
oldest, and holds that bag.

``optim.pair_stage`` keeps the RAM and tracks one bag, chosen among the
records as it enters. The low byte of the first element of each 16-element
slice and of each state word of the tracked bag carries its place with the top
bit set, its target beats come in order on its tier's stream and its state
line once on the off-chip stream, and the data of every other bag is free. It
is proved that the head is the tracked bag only with the tracked record's
tier, format, length and state word, that it is complete only once the whole
target and, for Adagrad, the state word are in, that it then gives the
tracked bag's state word, and that every slice read while it is the head
gives the tracked bag's own elements. Because any record can be the tracked
one, this holds for every bag. PDR proves it with helper invariants on the
tracked entry's flags, record and state word and on the RAM words its beats
have written.

The covers reach a full window with both reducers offering younger bags, a
target admitted into entry 7 as the window is about to wrap, and a tracked
off-chip FP32 Adagrad bag read at its fourth slice.

``optim.pair`` builds the whole optimizer (``msm_optim``) with its record
queue, the staging RAM, the sum of squares, the step, the second pass and the
write-back cut, so records come at the queue's output and the cut second pass
frees buffer places and bags at will. Bags carry any tier, FP32 or BF16 and
16 to 64 elements, the reducers and the merger stall at will, and the
off-chip reducer sends a bag's state line before or after its target. It is
proved that the pair stage takes the bags in bag order, each once, with its
beats in order and the last one flagged, each with the bag's own record, and
only after the bag's target and state line have been taken from their
reducers.

The inputs follow the optimizer's interfaces: a job record comes first, the
bag records follow in bag order, the reducers and the merger send each bag's
beats in bag order, and every record and beat is held until taken. Every job
has the optimizer of the run. Jobs never share the staging, because a job's
end record leaves only once its last bag has, and ``a_job_between_jobs``
checks in simulation that a job record is taken only with no bag live. The
freed buffer places and bags of the cut second pass are left free, because
they only hold gradient beats back.

The 1-induction holds with helper invariants in the wrapper. The staging's
window holds the bags from the oldest unretired one on, each entry with its
bag's record, and the record slice holds the next records. An entry's target
and state flags are set exactly when the reducers have sent that part of its
bag and no beat of it waits in an input slice, and no bag still in the
record slice has either part complete. Each input slice holds consecutive
beats just behind its stream's position, the gradient slice from the oldest
bag's next beat, and the pair stage agrees with the retired bags and the
gradient beats taken. The assertions of the RTL are left out of the
induction. ``optim.pair_bmc`` checks them with the same properties, without
the helper invariants and with the second pass freeing no more than was put
in, for 14 cycles from reset, which reaches the third bag.
``optim.pair_cover`` reaches the third bag of an Adagrad job paired in step 11
and a full window with both reducers offering in step 12.

The SVA in ``msm_optim`` checks the same properties in every simulation
against a shadow of the staged bags kept apart from the staging: each
gradient beat pairs with the oldest unretired bag, beats in order, once its
whole target and any state word are staged (``a_pair_oldest``,
``a_pair_beat_order``, ``a_pair_staged``), each target beat and state word
enters once and in order (``a_target_once``, ``a_off_target_once``,
``a_state_once``, ``a_record_fresh``), and nothing enters at or beyond the
oldest unretired bag plus eight (``a_admit_record``, ``a_admit_on``,
``a_admit_off``).

One run of ``make prove-optim``, one task after another, gave these results.

.. list-table::
   :header-rows: 1
   :widths: 30 30 20

   * - Task
     - Result
     - Wall time
   * - ``optim.admit``
     - proved
     - 1 s
   * - ``optim.pair_stage``
     - proved
     - 1 min 19 s
   * - ``optim.pair``
     - proved
     - 2 min 30 s
   * - ``optim.pair_bmc``
     - passed, 14 cycles
     - 1 min 48 s
   * - ``optim.admit_cover``, ``optim.pair_stage_cover``, ``optim.pair_cover``
     - every cover reached, by step 12
     - 1 s to 6 s each

Every index reduced once per bag
--------------------------------

The merger proof covers the part of this invariant that lies in the merger:
the partials counted per bag equal the paths with rows, and each partial beat
is written once and added at most once. The front end's per-tier row counts
and each reducer crediting every row once are checked by simulation only,
through the bit-exact comparison of every vector with the reference model.

Planted faults
--------------

Each unit's proofs have a fault planted in a copy of the design that makes
them fail (rows ``p01`` to ``p06`` of the mutant table): an ID returned on
every beat, a release waiting on the wrong path, a slot keeping the
first-partial flags of its last bag, a landing slot freed under its
readers, a staging head that waits on its target flag in place of its state
word, and a target beat taken into any valid entry at its bag's index
whatever bag the entry holds. ``prove-rde``, ``prove-merger``,
``prove-landing`` and ``prove-optim`` run one unit's proofs, and
``prove-rde-fault``, ``prove-merger-fault``, ``prove-landing-fault`` and
``prove-optim-fault`` plant the faults and show the failing traces of the
bounded tasks. In ``prove-optim-fault`` the bounded tasks ``optim.pair_stage_bmc``
(16 cycles from reset) and ``optim.admit_bmc`` (20 cycles) failed
``f_pair_complete`` in step 4 and ``f_admit_on`` in step 3.

The write IDs have three planted faults. ``make prove-rde-wr-fault`` plants
each in its own copy and shows the failing trace of a bounded task, which is
not part of ``make prove``:

.. list-table::
   :header-rows: 1
   :widths: 12 48 20 20

   * - Row
     - Fault
     - Bounded task
     - Fails
   * - none
     - a write response puts back the ID at the head of the free list
       instead of its own (``o_free_id`` for ``i_ret_id`` in
       ``free_push_id`` of ``msm_rde_ids``), so that ID is handed out twice
       while the other is lost
     - ``rde.wbmc``, 24 cycles
     - ``f_return``, step 8
   * - ``p07``
     - port 1's write side takes its response IDs from port 0
       (``m_axi0_bid`` for ``m_axi1_bid`` in ``msm_rde``), so it frees IDs
       that are still out
     - ``rde.wpbmc``, 24 cycles
     - ``u_check1.f_return``, step 8
   * - ``p08``
     - a burst under way waits for a free ID before its later beats
       (``&& free_valid`` added to the ready of a later beat)
     - ``rde.wlbmc``, 32 cycles
     - ``u_check0.f_age``, step 24

The single-port tasks cannot see ``p07``, which lies in the engine's
wiring, and every safety property holds under ``p08``: ``rde.wpair`` still
proves with it, and only the bounded return fails. ``p07`` and ``p08`` were
run alone by the mutant runner (``scripts/mutants.py run --only p07 p08
--record`` on ``07cad5b``), which killed ``p07`` in ``prove-rde-wpair`` in
46 s and ``p08`` in ``prove-rde-wlive`` in 171 s. On the same commit,
``make prove-rde-wr-fault`` showed the three failing traces of the table in
48 s.

The drain phases at the reduced pool have a fault of their own, which is not
a row of the mutant table. ``make prove-landing-drain-fault`` plants it in a
copy of ``rtl`` and ``dv/formal``: a row whose last beat leaves poisoned keeps
its reader credit (``&& !o_rb.err.row_resp`` added to ``o_reader_credit``).
``landing.quiet4`` fails on it in cycle 24 with one reader credit still held
(3 min 35 s wall time, 3 min 43 s CPU time).

Copies of the synthesized netlist carry planted faults as well. Two sit on
datapath registers and must fail the directed test on the netlist. Three
remove the reset of a register and must fail the gate-level reset check,
which starts from unknown values and runs once with an 8-cycle reset and once
with the one-cycle minimum of the interface specification. Two of them (the
interrupt register and table port 0's ``rready`` register) are seen only
after the one-cycle reset. The testbench notes list the faults under Planted
netlist faults.

Mutants
=======

The mutant table ``dv/mutants/mutants.tsv`` holds one-line faults, each
planted in a copy of the design by ``scripts/mutants.py`` and run against
the target that should catch it. These are deliberate test bugs and never
switches in the product. The lines are drawn with ``shuf`` on a fixed seed
from the statement lines of ``rtl/``, and each line takes the first operator
of a fixed list that changes it. The first set (``m01`` to ``m30``) is drawn
in proportion to each unit's lines. The second set (``m31`` to ``m60``, and
``m61`` for a row whose line left with a refactoring) gives fixed shares to
the units the first set left thin. Rows ``m62`` to ``m64`` are restored rows,
not draws, and ``p01`` to ``p08`` are the planted proof faults.

Each row also holds a context, a hash of the two nearest lines of code above
and below its line, with comments and spacing left out. The runner plants a
row only where its old text and its context both match, exactly once in the
file, and otherwise reports the row as not applicable, which leaves it open.
The line number is only reported. The draw records the context at the drawn
revision, and ``scripts/mutants.py context --only <id>`` records it again for
a row moved by hand onto the line that now does its job. ``make mutants-dry``
plants every row in this way without building anything.

``make mutants`` runs every row, in CI as well, and ends with the number of
rows killed, proved equivalent, waived and open. A row of the top-level tests
runs them in the event-driven simulator, the test that killed it last time
first, and stops at its first failing test, which the table records. A row
of a unit test runs the test's build sizes in turn, the size that killed it
last time first, builds each size just before it runs, and stops at its
first failure. A row of a proof target (``prove-rde``, ``prove-merger``,
``prove-landing``, ``prove-optim``) runs the unit's proof tasks in the same way. A row with a
proof in ``dv/mutants/eqy`` runs that proof in place of its target, because
an equivalent copy cannot fail a test. A waived row survives and so runs
every test. It starts first, with half the jobs, so that it does not run on
alone at the end, and the proofs and proof targets start next. A survivor
needs a killing test, a proof, or a waiver with its reason
(``dv/mutants/waivers.tsv``, two at most). ``make mutants-eqy`` runs the
proofs alone.

Before any row runs, each target must pass unmutated in the tree itself,
which ``make ci`` takes from its own ``make test`` and ``make prove``. Each
copy is deleted when its row ends, and its log is kept in
``build/mut/logs``. A row is open when it survives without a waiver, does
not build, passes the time-out, has a proof that does not pass, or is held
out of CI (``ci`` set to ``no``), and an open row fails the run.

.. list-table:: Mutant results
   :header-rows: 1
   :widths: 22 12 12 12 12 30

   * - Rows
     - Killed
     - Equivalent
     - Waived
     - Open
     - Open rows
   * - ``m01`` to ``m30`` (29 rows)
     - 24
     - 5
     - 0
     - 0
     -
   * - ``m31`` to ``m61`` (29 rows)
     - 26
     - 1
     - 2
     - 0
     -
   * - ``m62`` to ``m64``
     - 2
     - 1
     - 0
     - 0
     -
   * - ``m65`` to ``m80``
     - 14
     - 2
     - 0
     - 0
     -
   * - ``p01`` to ``p08``
     - 8
     - 0
     - 0
     - 0
     -
   * - ``m81`` to ``m92``
     - 12
     - 0
     - 0
     - 0
     -
   * - All 97 rows
     - 86
     - 9
     - 2
     - 0
     -

The counts are those of the clean ``.ci/run`` of the final tree, which ran
every row (``make mutants`` inside ``make ci``).

Restored rows
-------------

``m22``, ``m36`` and ``m57`` once left the table because refactorings moved
their lines, although their logic stayed in the design. They are back as new
rows, each with its original fault on the line that now does its job. No row
was redrawn and no fault was rewritten.

.. list-table:: Restored rows
   :header-rows: 1
   :widths: 10 10 32 32 16

   * - Row
     - Was
     - Original fault
     - Line it now sits on
     - Result
   * - ``m62``
     - ``m22``
     - ``rows = '0`` to ``rows = '1``, the fill of the Hsiao matrix before
       its generator loop in ``msm_secded_enc.sv``
     - ``columns = '0`` to ``columns = '1``, the same fill of the package's
       column table in ``msm_pkg.sv``
     - equivalent
   * - ``m63``
     - ``m36``
     - ``found = 1'b1`` to ``found = 1'b0`` in the adder's leading-zero
       count
     - the same flag in ``rtl/common/msm_lead_zeros.sv``, which the adder,
       the multiplier and the unpack share
     - killed by ``fpu-test``
   * - ``m64``
     - ``m57``
     - ``ready_r && !i_cmd_valid`` to ``ready_r || !i_cmd_valid``, the
       placement map's lookup ready
     - ``ready_r && !cmd_turn_r`` to ``ready_r || !cmd_turn_r``, the same
       ready behind the registered command turn
     - killed by ``registers``

The draw leaves out ``msm_pkg.sv`` and ``rtl/common``, but the runner applies
a row in any file.

Rows moved by the backward path
-------------------------------

The training backward path changed the lines of seven rows, and each keeps
its fault on the line that now does its job. ``m02`` swaps the placement
lookup's check and classify requesters, which became two arms of a case of
three requesters, so its fault now puts the classify valid on the check arm.
``m08`` inverts the host stream grant's condition, which now also compares
the round-robin turn. ``m38``'s line was realigned. ``m17``, ``m20`` and
``m35`` keep their text, which now occurs more than once in its file, at
their new line numbers. ``m30``'s text also stands on the reset line of the
same register, where the runner found it first after the lines moved. Placed
there, it survived the first CI run of the whole table on the integrated
RTL, so its line number now names the job start's copy, on which it was
drawn, and there ``memory_mode`` kills it. The runner then trusted a row's
line number whenever the old text stood on that line, so a row whose text
occurs more than once could land on the wrong copy when lines moved. A check
of every row's surrounding lines against the release 1.0 RTL found no other
such row. The runner now checks each row's context instead.

Rows moved by the shared modules
--------------------------------

The compressor tree, the FP32 operand fields and the read engine's ID free
list became shared modules (``msm_csa_tree``, ``msm_fp32_operand`` and
``msm_rde_ids``). Eight rows follow their lines with the same fault.

- ``m61`` drops the remainder term of the level count, which now lies in
  ``rtl/common/msm_csa_tree.sv``, so the fault reaches the job intake and
  the row locate as well as the multiplier.
- ``m31`` inverts the compare that finds every ID home, now in
  ``msm_rde_ids``, so the fault reaches the write sides as well as the read
  ports.
- ``p01`` returns an ID on every beat through the read port's
  ``id_return``, which the shared free list takes.
- ``p08`` adds ``&& free_valid`` to the same ready, whose init flag is now
  the free list's output (``init_done``).
- ``m29``, ``m37``, ``m48`` and ``m66`` keep their text at new line numbers.

On the moved lines, ``scripts/mutants.py run --only m37 m61 m66 p01 p08``
killed every row with the test its row names, and ``m31``, planted by the
runner into a copy built by the Verilator testbench, fails ``registers`` at
seed 1. ``m29`` and ``m48`` did not run again, because only their line
numbers changed. The proofs of ``m58`` and ``m77`` read the new modules and
still pass (``scripts/mutants.py eqy --only m58 m77``).

When the context column was filled, 39 rows whose lines had moved in earlier
changes took the line number of their text's only copy in the file.

The split of ``msm_frontend`` and the FP8 fields moved eight front-end rows
again, each with its fault. ``m02`` and ``m07`` now stand in
``msm_fe_pl_select``, where the requester select drives the lookup ports
directly, so ``m02`` puts ``i_cls_valid`` on the check arm and ``m07`` turns
``o_pl_req_valid && i_pl_req_ready`` into ``||``. ``m75``'s text took the
realigned spacing of the log select. ``m09``, ``m19``, ``m70``, ``m77`` and
``m79`` keep their text at new line numbers.

Equivalent rows
---------------

Seven rows are proved equivalent. The times are from one run of
``make mutants-eqy`` at three jobs on the RTL and proof files of
``ee58c1d``, which took 2 minutes 7 seconds. A black box in an eqy proof
stands for a module that is the same source in both copies. Its inputs are
compared like any other signal, and its outputs, equal for equal inputs, are
matched. A planted change of one black-box input of the on-chip tier failed
the ``m26`` proof.

- ``m04`` changes the sign bit of a sequence compare in the front end's
  dispatch to the bit below it. The two differ only when a bag's rows lag by
  16,384 or more, and the result queue (8 bags) and the specification's
  bag length (1,024 rows) keep the gap between -8 and 8,206. The proof
  (``dv/mutants/eqy/m04.sby``, a SymbiYosys induction on the planted copy,
  7 s) shows the planted compare equal to the design's in every reachable
  state, under the bag framing and the bag length limit. It names the
  specification's bag length limit (``MAX_BAG_LEN``, 1,024 rows), the
  dispatch's sequence width (16) and its queue depth (8), so it needs
  revising if any of them changes.
- ``m12`` changes the reset value of the register port's read data, seen only
  while ``rvalid`` is low. Its proof (``m12.eqy``, 86 s) compares the
  read data while ``rvalid`` is high.
- ``m13`` sets the initial fill of the front end's walk record to ones.
  Every field of the record is assigned after the fill, so the fill is dead.
  Its proof (``m13.eqy``, 27 s) reads the FIFOs and RAMs below the unit as
  black boxes and keeps every signal's bits in one partition, which leaves
  87 partitions of the 5,432 that took 13 minutes before.
- ``m14`` lets the landing buffer's bypass merge candidate, the slot
  allocated on the cycle before, take a row at eight waiters instead of
  stopping at seven. The allocation cleared the slot's waiter count, so the
  candidate's count is zero whenever it is used. The proof
  (``dv/mutants/eqy/m14.sby``, a SymbiYosys induction on the planted copy,
  11 s) reads the issue stage and the slot table with every other input
  free and shows the planted merge decision equal to the design's in every
  reachable state, at both build sizes.
- ``m26`` sets the id, last and response fields of the on-chip tier's
  high row slot read tag to ones instead of zeros. Only the maintenance
  slot's tag carries those fields to the load port, so the high slot's
  copies are read by nothing. Its proof (``m26.eqy``) leaves the tag
  itself unmatched, so that it is compared only through what reads it, and
  keeps every signal's bits in one partition. It reads the row path, load
  port, scrub, maintenance access, encoders, decoders, banks and FIFOs below
  the tier as black boxes, which leaves 174 partitions of the 2,686 that
  took 26 minutes before. The SAT solver gets 10 s a partition, and the
  three 16-way bank read multiplexers that need longer go on to SymbiYosys
  with Bitwuzla. A run of this proof alone took 83 s.
- ``m58`` narrows the cast of the read engine's latency probe count to
  ``LAT_W`` bits. The count has no bit above them, so both copies elaborate
  to the same logic. Its proof (``m58.eqy``, 55 s) keeps every
  signal's bits in one partition.
- ``m62`` fills the package's Hsiao column table with ones before the
  generator loop, which then writes all 64 columns, so the table keeps its
  value. Only the SECDED encoder and decoder read it, and the proof
  (``m62.eqy``, 2 s) compares one of each under a wrapper.

Waived rows
-----------

``m51`` and ``m59`` are waived with the reasons in
``dv/mutants/waivers.tsv``, and a waived survivor passes the run:

- ``m51`` starts the merger's path priority on the off-chip side, so at the
  first cycle after reset in which both reducers offer a partial, the
  off-chip one is written first. Both partials still reach the bag's slot,
  ``on + off`` is the same in either order, and only the cycles in which
  partials are written move, at that conflict and at later ones. The
  specification fixes no cycle timing or counter value that such a shift
  could change.
- ``m59`` never marks the read engine's latency estimate as known. At a fixed
  table-port latency it gives the same figures as the design, ``LAND_PEAK``
  in ``sched_window`` included. With a varying latency its estimate, and
  with it the issue window, differs from the design's, and the occupancy
  and waits move in either direction. The
  specification bounds the estimate only by the latencies seen, which
  ``sched_window`` checks, and states no averaging that a test could hold
  it to.

Neither row can change anything the specification states, which is what
their waivers say. ``sched_window`` bounds
``LAND_PEAK`` from ``SCHED_MARGIN`` and the longest AR-to-RLAST time that
the table memories saw, at a fixed latency with merging off, and checks that
the same job in full-credit mode exceeds the bound. The latency is 64 cycles
at full size and 16 at the reduced size, whose 64 landing slots would
otherwise hold the one-line rows below the bound.

Results
-------

The results and killing tests in the table are those of one run of every
row (``scripts/mutants.py run --jobs 3 --record``, the command of
``make mutants`` with the results written back) on ``ee58c1d``. It took
42 minutes 41 seconds at three jobs on a machine shared with other work,
13 minutes of which went into each waived row. The unmutated targets ``fpu-test``, ``onchip-test``,
``test-sim-all`` and the three proof targets had passed on the same RTL
just before and were not run again. ``m51`` and ``m59`` were also run
through the performance runs, and ``m59`` through ``sched_window``, before
they were waived.

Draw over the backward path
---------------------------

Rows ``m65`` to ``m80`` are drawn over the lines that the training backward
path added or changed since release 1.0 (``d565b47``). With ``--since``,
``scripts/mutants.py draw`` keeps only the candidate lines that
``git diff -U0`` from that revision reports as added or changed in
``rtl/`` and ``rtl/common``, and the table header records the command. The
optimizer (``msm_optim*``) is a unit of its own, run against ``optim-test``,
and the square root, divider, pack and radix-4 digit select are the unit
``fpu-opt``, run against ``fpu-opt-test``. Both run in CI. The draw took 16
rows on seed ``msm-mutants-4`` from the 1,722 candidate lines of
``a6ce5b5``, each unit's share set by its count of lines, and the table was
committed with the draw alone before any row ran. Half the rows are control
faults.

The optimizer's timing changes and the first front-end changes moved four
rows, which keep their faults on the lines that now do their jobs (``m68``,
``m70``, ``m74`` and ``m78``), and the final front-end changes moved
``m70``, ``m74`` and ``m79`` again. ``m74``'s text now also opens the
update record's select above the record ready on which it was drawn, so its
line number names the record ready's copy.

.. list-table:: Rows over the backward path
   :header-rows: 1
   :widths: 7 25 10 32 10 16

   * - Row
     - Line
     - Kind
     - Fault
     - Result
     - Killed by, or proof
   * - ``m65``
     - ``msm_fe_chunk.sv:106``
     - control
     - ``head_pop && head.last`` to ``||``, the chunker's end pulse
     - killed
     - ``backward_formats``
   * - ``m66``
     - ``msm_fp32_div.sv:161``
     - datapath
     - ``~divisor`` to ``divisor``, the ``~D`` term of the divider's ``4R - 3D`` trial
     - killed
     - ``fpu-opt-test``
   * - ``m67``
     - ``msm_optim_write.sv:288``
     - control
     - log pick valid ``1'b0`` to ``1'b1`` before the sources
     - killed
     - ``optim-test``
   * - ``m68``
     - ``msm_optim_stage.sv:134``
     - datapath
     - ``!turn_off_r`` to ``turn_off_r``, the staging's conflict turn
     - killed
     - ``optim-test``
   * - ``m69``
     - ``msm_optim_write.sv:146``
     - control
     - ``row_go && !row_tier`` to ``||`` in the write valid
     - killed
     - ``optim-test``
   * - ``m70``
     - ``msm_fe_bwd_disp.sv:410``
     - control
     - the off-chip queue count keeps its pop (``- 1'b1`` dropped)
     - killed
     - ``ring_ownership``
   * - ``m71``
     - ``msm_status.sv:114``
     - datapath
     - event record fill ``'0`` to ``'1``
     - equivalent
     - ``m71.eqy``
   * - ``m72``
     - ``msm_fe_chunk.sv:113``
     - control
     - ``out_valid_r <= 1'b1`` to ``1'b0``, no chunk request leaves
     - killed
     - ``backward_formats``
   * - ``m73``
     - ``msm_onchip_turns.sv:70``
     - control
     - ``elig[req]`` inverted in the round-robin pick
     - killed
     - ``onchip-test-nb4``
   * - ``m74``
     - ``msm_fe_bwd_disp.sv:206``
     - control
     - the record ready's condition inverted
     - killed
     - ``backward_formats``
   * - ``m75``
     - ``msm_frontend.sv:632``
     - datapath
     - the log select's arms swapped
     - killed
     - ``tlist_error``
   * - ``m76``
     - ``msm_fp32_sqrt.sv:178``
     - control
     - the result register's enable inverted
     - killed
     - ``fpu-opt-test``
   * - ``m77``
     - ``msm_fe_pkg.sv:112``
     - datapath
     - ``diff[JOB_CNT_W-1]`` to ``diff[JOB_CNT_W-2]`` in ``count_reached``
     - equivalent
     - ``dv/mutants/eqy/m77.sby``
   * - ``m78``
     - ``msm_optim_stage.sv:132``
     - datapath
     - the conflict turn's reset value ``1'b0`` to ``1'b1``
     - killed
     - ``optim-test``
   * - ``m79``
     - ``msm_fe_bwd_walk.sv:299``
     - datapath
     - the offsets pair index's reset value ``1'b0`` to ``1'b1``
     - killed
     - ``backward_formats``
   * - ``m80``
     - ``msm_reducer.sv:232``
     - datapath
     - ``unpack_staged_r <= 1'b0`` to ``1'b1`` on a replay
     - killed
     - ``int8_rows``

``m71`` fills the status unit's event record with ones before its fields are
assigned. Every field is assigned after the fill, so the fill is dead, and
its proof (``dv/mutants/eqy/m71.eqy``) shows both copies of ``msm_status``
equivalent in a few seconds. A copy that also leaves one field unassigned
fails the proof.

``m67`` keeps the optimizer's log pick valid in every cycle. In the first
run its ``optim-test`` ran into the time-out, because the testbench took
every log entry as progress and the entries never stopped. The testbench
now fails as soon as the log holds more entries than the skipped bags and
the write errors answered so far, since each entry must stand for one of
them, and ``m67`` fails at cycle 30. The unmutated test still passes.

``m68`` keeps the optimizer staging's conflict turn on the on-chip reducer,
and ``m78`` starts the turn on the off-chip side. They change only which
reducer's target beat enters the staging first when both arrive in one
cycle, so rows, states, writes, log, counts and completions are unchanged
and the first run left both open. The unit testbench now follows the
staging's own inputs behind the slices, keeps its own record of the staged
bags and of the turn from reset, and checks the winner of every conflict
against the alternation in the microarchitecture. ``m78`` fails at the
first conflict after reset and ``m68`` at the second, both in ``optim-test``.

``m77`` moves the sign test of the front end's completion count
(``count_reached`` in ``msm_fe_pkg.sv``) from bit 7 to bit 6 of the 8-bit
difference between the completed jobs and the jobs a record waits for. The
two agree while the difference lies between -64 and 63. Every top-level
test passes on the copy. Its proof (``dv/mutants/eqy/m77.sby``) takes
``msm_fe_job`` and ``msm_fe_bwd_disp`` in one wrapper, follows one backward
job picked by a free input from its job record to the dispatch, and proves
by induction (depth 2) that the planted compare agrees with the design's
there and that the difference stays between -64 and 0. Its assumptions are
properties of the interface: reset in the first cycle only, the ring offers
a job only while fewer than 64 are taken and not complete, a completion
pulses only for a job handed out and not yet done, a backward job completes
only after the dispatch has taken its job record, and job records arrive in
hand-out order with their own job's count, at most 64 pending. Dropping the
second or the fourth makes the proof fail. The proof's copy of
``msm_fe_job`` writes out its one ``$onhot``, which the proofs' reader
lacks.

The results come from ``scripts/mutants.py run --jobs 2 --record`` over the
16 rows on the tree of ``da67a49``, after the unmutated
``fpu-opt-test``, ``onchip-test``, ``optim-test`` and ``test-sim-all`` had
passed in the tree in the same run. ``m72``'s build in that run stopped on a
full disk, which is no kill, and the row was run again alone.

Draw over the FP8 formats and the shared modules
------------------------------------------------

Rows ``m81`` to ``m92`` are drawn over the lines added or changed since
release 2.0 (``9af735b``) by the FP8 row formats, the split of the front
end's top module and the shared compressor tree, operand fields and ID free
list, with ``scripts/mutants.py draw --since`` on seed ``msm-mutants-5``,
12 rows from 246 candidate lines of ``8b40c16``. The table was committed with
the draw alone before any row ran, and each row carries the context of its
line. Six rows are control faults. The front end has most rows because its
split moved many lines. The job intake's border register, added after the
draw, moved ``m88`` by six lines with its text and context unchanged.

.. list-table:: Rows over the FP8 formats and the shared modules
   :header-rows: 1
   :widths: 7 25 10 32 10 16

   * - Row
     - Line
     - Kind
     - Fault
     - Result
     - Killed by
   * - ``m81``
     - ``msm_fe_streams.sv:211``
     - control
     - ``offs_own_r != '0`` to ``==``, the offsets stream's backward ownership
     - killed
     - ``ring_ownership``
   * - ``m82``
     - ``msm_fe_classify.sv:349``
     - control
     - ``use_elem && !csr_err`` to ``||`` in a lane's element use
     - killed
     - ``ring_ownership``
   * - ``m83``
     - ``msm_fe_bwd_disp.sv:239``
     - datapath
     - the target row's record filled with ones before its fields
     - killed
     - ``backward_formats``
   * - ``m84``
     - ``msm_fe_streams.sv:224``
     - control
     - the offsets request select's arms swapped between the walks
     - killed
     - ``ring_ownership``
   * - ``m85``
     - ``msm_fe_streams.sv:216``
     - datapath
     - the offsets stream's backward ownership count reset to ``'1``
     - killed
     - ``registers``
   * - ``m86``
     - ``msm_fe_streams.sv:230``
     - control
     - ``offs_own && req_ready`` to ``||`` in the backward offsets ready
     - killed
     - ``backward_formats``
   * - ``m87``
     - ``msm_fp32_operand.sv:23``
     - control
     - ``o_exp == EXP_MAX`` to ``!=`` in the NaN flag
     - killed
     - ``fpu-test``
   * - ``m88``
     - ``msm_fe_job.sv:398``
     - datapath
     - an unused row of the vector count's partial products ``'0`` to ``'1``
     - killed
     - ``ring_ownership``
   * - ``m89``
     - ``msm_fp_unpack.sv:118``
     - control
     - ``i_fmt == FMT_E5M2`` to ``!=``
     - killed
     - ``random_backward_stream``
   * - ``m90``
     - ``msm_fp_unpack.sv:121``
     - datapath
     - the E5M2 fraction's low bit ``1'b0`` to ``1'b1``
     - killed
     - ``random_backward_stream``
   * - ``m91``
     - ``msm_rde_ids.sv:47``
     - datapath
     - the free list's fill counter reset to ``'1``
     - killed
     - ``registers``
   * - ``m92``
     - ``msm_regs_map.sv:152``
     - datapath
     - the ``MAP_META`` read-back filled with ones before its fields
     - killed
     - ``registers``

The results come from ``scripts/mutants.py run --jobs 3 --record`` over the
12 rows on the final RTL, each against its target after the unmutated target
had passed in the same run. ``m83``, ``m86``, ``m89`` and ``m90`` ran through
many top-level tests before the first that failed. ``m89`` and ``m90`` change
the E5M2 decode, and the first test in the run's order to fail on them is
``random_backward_stream``, which draws FP8 ranges. The FP8 tests come later
in that order.
