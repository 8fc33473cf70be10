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
error responses. The hardest units also have testbenches of their own
(``dv/unit``), and the FP32 lanes are checked against SoftFloat vectors
(``dv/tests/fpu``).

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
     - every test of ``make dv-test`` except the performance runs, on seed
       1, and the random tests on seeds 2 to 4
   * - landing buffer
     - 16 KB and 64 KB, seeds 1 to 3
   * - on-chip tier
     - 4 and 2 banks, seed 1
   * - lookahead scheduler
     - 16 KB and 64 KB landing buffer, seeds 1 to 3
   * - read engine port
     - 64 KB landing buffer, seeds 1 and 2
   * - FP32 lanes
     - SoftFloat vectors, with and without stalls

The top-level model is built at the reduced size (``NUM_BANKS`` 2,
``LANDING_BYTES`` 16,384, with the testbench told the same sizes), because
the instrumented full-size model takes too long to compile. Its C++ is split
into small files and functions (``--output-split``,
``--output-split-cfuncs``) and compiled with four jobs. The reduced size has
the same logic with fewer tier banks and a smaller landing buffer. Three runs
(``sched_settings`` and two seeds of the random BF16 tests) need more tier
lines than the reduced tier has and end with test construction errors, but
their counts still go into the merge. The read engine's ID pool of 128 cannot
run dry at the reduced size, since the landing buffer has only 64 slots, so
the read engine port has a unit testbench at the full landing size.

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
``build/cov/uncovered.txt``.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Figure
     - Target
     - Result
     - Make target
   * - lines of ``rtl/``, top level at reduced size and unit testbenches
     - 90%
     - 99.9% (2,964 of 2,966)
     - ``make coverage``
   * - branches of ``rtl/``, same runs
     - 90%
     - 99.6% (1,187 of 1,192)
     - ``make coverage``
   * - cover properties reached
     - all
     - 23 of 23
     - ``make coverage``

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
   * - ``msm_pkg.sv`` function ``hsiao_columns``, ``msm_fp32_mul.sv``
       function ``tree_levels``, ``msm_fe_fetch.sv`` function ``stream_depth``
     - Constant functions evaluated at elaboration. Verilator folds them, so
       their counters never run.
   * - ``default`` arms of the state machines in ``msm_fe_job``,
       ``msm_fe_offs``, ``msm_output`` (memory-mode assembly), ``msm_regs``
       (register reads) and ``msm_sched_hist`` (walk)
     - The state register is reset and only ever takes named states.
   * - ``msm_sched_hist``, saturation of the 18-bit prediction
     - The walk adds at most eight bags of each table inside a horizon of at
       most 2,046 lines, and then one last bag of at most 32,767 lines, far
       below 262,143.
   * - ``msm_onchip_rows``, the tail write when the two-entry output buffer is
       full with a read in flight
     - A read is issued only when the buffer has room for it after the pop,
       so that state never occurs.

Uncovered code
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Code
     - Reason
   * - ``msm_status``, update of the corrected ECC address
     - Corrected ECC errors reach the status unit only in a top-level run.
       The on-chip tier's testbench corrects errors, but no top-level test
       flips tier bits yet. Waits on the top-level ECC tests.
   * - ``msm_onchip``, saturation of the pending ECC event count
     - Needs more than 15 corrected lines pending at once, that is two
       corrected lines a cycle for over 15 cycles. No test streams rows over
       that many damaged lines.
   * - ``msm_fe_job``, a checked job that waits for a free table-descriptor
       half
     - Needs a third job to reach the decision while the first job's bag
       walk still runs and the second job holds the other half. The
       queued-job test (``cover_job_queue``) does not reach it. The
       back-to-back job tests are the natural place for it.
   * - ``msm_regs``, a register read that waits for a job-ring write or a
       status write of the same cycle
     - The testbench's register port runs one access at a time, so a read
       never meets a write in the same cycle.

Cover properties
----------------

The cover properties sit in the assertion sections at the end of the RTL
modules. Each marks a corner case of the requirements or a state of the
machinery behind one, and ``make coverage`` fails when one of them is not
reached. The last column names the testbenches that reach it.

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
     - on-chip tier
   * - ``msm_onchip.c_ecc_uncorrectable``
     - a tier read finds an uncorrectable error
     - on-chip tier
   * - ``msm_onchip_scrub.c_cancel_queued``
     - a queued scrub is dropped because a load write hit its line
     - on-chip tier
   * - ``msm_onchip_scrub.c_cancel_candidate``
     - a scrub candidate, between its read and the queue, is dropped because
       a load write hit its line
     - on-chip tier

A cover property that a planned test will reach can be listed in the
exclusion file as ``cover:NAME`` with the test named in its reason. The report
then shows it as waiting instead of failing.
