# Misima-EGR

Misima-EGR is an embedding gather-and-reduce engine for click-through-rate
inference. It serves up to 256 tables whose rows are split between 2 MB of
on-chip SRAM and off-chip memory behind two 512-bit AXI4 read ports, reduces
each bag of rows to one pooled vector on two paths (on-chip and off-chip),
merges the two partials of every bag and sends the pooled vectors out in job,
sample and table order. Backward jobs run a training step on the same path:
they sum the gradients of every row that a batch referenced and apply SGD or
row-wise Adagrad to the row, which the optimizer writes back to its tier. The
design is synthesizable SystemVerilog for one 450 MHz clock on ASAP7.

```
 s_axil ──► msm_regs ──► msm_frontend ─────────────── close records ───────────────┐
              │  ▲         │ CSR reads (m_axi_host)                                 ▼
              ▼  │         │ bag split, placement lookup, tier tags            msm_merger ──► msm_output ──► m_axis_out
         msm_placement ◄───┤                                                     ▲      ▲                 └──► m_axi_host writes
                           ├─ on-chip rows ──► msm_onchip ──► msm_reducer (on) ──┘      │
 s_axi_load ──────────────►│                   16 banks, SECDED                         │
                           └─ off-chip rows ─► msm_sched ──► msm_landing ──► msm_reducer (off)
                                               lookahead     miss merge
                                                                 ▲ │
                                                                 │ ▼
                                                              msm_rde ◄──► m_axi_tbl0, m_axi_tbl1
                                                                 ▲          (reads, and writes of backward jobs)
 backward jobs: targets from both reducers and g from msm_merger │
 ──► msm_optim (staging, sum of squares, step, update) ──────────┴──► and tier writes into msm_onchip
 msm_status: counters, error log, interrupts (o_irq)
```

## Features

- Jobs from a 64-entry on-chip ring; batches in CSR form (offsets, indices,
  optional FP32 weights) fetched by the engine over a 512-bit AXI4 manager.
  The table list and offsets of the next job are read while the current
  job's bags are walked.
- Placement map of 256 tables with up to 16 row ranges each, in two copies
  named per job, so a map update never disturbs a job still draining.
- Row formats FP32, BF16, FP16, row-wise INT8 with an FP16 scale and bias,
  and the 8-bit floating-point formats E4M3 and E5M2, scaled by a signed
  per-table power of two from 2^-16 to 2^15.
- Sum, mean and per-sample weighted sum in FP32, with a fixed partial order
  that makes every result a bit-exact function of the inputs; output in FP32
  or BF16 rounded to nearest even.
- On-chip tier of 16 banks of 128 KB with SECDED per 64 bits, correction and
  scrub, loaded through an AXI4 subordinate port.
- Off-chip reads spread over two AXI4 ports by hash, 128 IDs each, responses
  out of order; a lookahead scheduler after the reference document
  Differentiating Prefetching for Irregular Data References (section 3) paces
  them into a 64 KB landing buffer that merges duplicate rows in flight.
- Output as a 512-bit AXI4-Stream or as AXI4 writes with a per-job poison
  bitmap; errors poison only the bags concerned and are logged.
- Performance and event counters, landing-buffer occupancy (mean and peak),
  an error log and interrupts.
- Training backward jobs: per table a list of unique rows with their
  references into a gradient array (CSR form, up to 16,777,215 references a
  row, optional FP32 factors), gradients in FP32 or BF16 summed in the
  forward path's fixed order, SGD or row-wise Adagrad with correctly rounded
  square root and division, FP32, BF16 and FP16 rows on either tier written
  back with exact strobes through write channels of the table ports (64 IDs
  each) or the tier's maintenance path, and every skipped row logged and
  counted. Backward jobs are serialized against the jobs around them.

The specification is `doc/interface.rst`, the microarchitecture
`doc/architecture.rst`, the review of the plan `doc/design_review.rst` and the
verification plan and its results `doc/verification.rst`. The register header
for software is `sw/msm_regs.h`, generated from `sw/msm_regs.json` by
`sw/gen_regs.py`.

## Status

Release 3.0 (`ID` 0x4D534D03) is stated on this code: the E4M3 and E5M2 row
formats on release 2.0 (commit 9af735b, `ID` 0x4D534D02, the training
backward path on release 1.0). Every check of release 2.0 and of the FP8
formats ran on the final RTL of the block and passed, the unit layouts among
them, whose ports are timed against the clock at each unit's own registers
and whose hold figure at the ports is the block's own (see Measured results,
Layout). No known fault corrupts data or hangs the block.

The exchange of pooled partials between instances is specified (the
interface specification, Exchange between instances) and its unit,
`msm_xchg`, is built and passes its own testbench, in which groups of two,
three and eight instances of the unit are joined by a network model. The
unit is not yet part of `msm_top`, which has no exchange ports, and the
release does not include it (see the known issues).

| check | target | final RTL | make target |
| --- | --- | --- | --- |
| lint, elaboration, unit and top-level tests, proofs, every mutant row | pass from a clean clone, aim 30 minutes on 8 cores | passed in 37 minutes 48 seconds; 97 mutant rows, 0 open | `make ci` (`.ci/run`) |
| performance at 400-cycle latency, seeds 1 to 3, forward and backward | bus >= 85%, >= 0.9 rows per cycle, wait <= 10% | every target met: forward bus 95.2% at worst, 0.928 rows per cycle, wait 4.5% at worst; backward bus 87.7% at worst | `make perf` |
| line and branch coverage of the block's RTL, cover properties | 90%, all | 100.0%, 100.0% and 79 of 79, among them every FP8 encoding class on each path | `make coverage` |
| full-size synthesis at 450 MHz, slow corner | no negative slack | +101.7 ps by the layout estimate | `make synth` |
| unit-by-unit layout at the reduced size | routed, no violation, slack met at WC and BC, equal to the RTL | all 12 units met, the smallest hold slack +8.5 ps at BC (optimizer), on the block's port paths +12.4 ps at BC (read engine, on-chip tier) | `make pnr` |
| netlist simulation of the whole reduced block | reset check, `bf16_single_table`, a backward test and an FP8 test pass, planted faults caught | all pass (`fp8_mixed_formats` is the FP8 test), 5 of 5 faults caught | `make pnr-gatesim`, `make pnr-gatesim-fault` |
| seed sweep at both sizes | every run passes | 540 runs (seeds 5000 to 5029), none failed | `make soak` |

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | the design, one module per file; `msm_top.f` lists it, `macros/` holds simulation models of the ASAP7 SRAM macros |
| `dv/` | reference model (`model/`), top-level testbench (`tb/`), unit testbenches (`unit/`), FP lane test (`tests/fpu/`), proofs (`formal/`), mutants (`mutants/`), coverage (`coverage/`), Python checks (`py/`) |
| `doc/` | specification, architecture, review table and verification |
| `syn/` | timing constraints, unit file lists and the layout configuration (`pnr/`) |
| `sw/` | register description and C header |
| `tools/` | recipes and notes for the synthesis, layout, simulation and equivalence tools |

## Running

```
make lint        # Verilator -Wall and slang on the full and the reduced build
make elab        # synthesis front end: no latch, loop, undriven or multiply driven net
make test        # unit, lane and top-level tests, directed and random, fixed seeds
make mutants     # the planted test bugs of dv/mutants, each in a copy of the design
make prove       # SymbiYosys proofs of the landing buffer, read and write ID pools, merger and optimizer staging
make perf        # the performance runs of the requirements on three seeds
make coverage    # line and branch coverage of the block's RTL and the cover properties
make synth       # full-size synthesis and timing at 450 MHz
make pnr         # layout of every unit at the reduced size, its equivalence, and netlist simulation
make ci          # lint, elab, test, prove and mutants: the test command of CI
```

`.ci/run` installs make, g++ and ccache if missing and the Python packages
(numpy, ml-dtypes, softfloatpy) into `build/venv`, and runs `make ci`. Its
checks run side by side, and the mutants start once the tests and the proofs
have passed. `make mutants` runs every row of the mutant table, the proofs of
the equivalent rows and the planted proof faults included, and ends with the
counts of rows killed, proved equivalent, waived and open. Each mutant copy is
deleted when its row ends, and its log kept in `build/mut/logs`. The tests need
Verilator 5.052, slang and SymbiYosys; the tools of each step and their
versions are listed in `tools/README.rst`. `make test` includes the top-level
tests in the event-driven simulator as well as in Verilator, and the exchange
unit's testbench (`make xchg-test`: groups of two, three and eight units
joined by a network model, random and directed runs), whose unit `make lint`
also lints alone (`make xchg-lint`). Every lint waiver gives its reason:
the unused package constants in `rtl/msm_lint.vlt`, every other waiver in a
comment beside the signals it covers. A slang warning fails the lint.

Outside CI, and run by their own targets: the performance runs on seeds 2
and 3 (`make perf`; CI runs seed 1 inside `make test`), line and branch
coverage (`make coverage`), the failing traces of the planted proof faults
(`make prove-rde-fault`, `make prove-rde-wr-fault`, `make prove-merger-fault`,
`make prove-landing-fault`, `make prove-optim-fault`; the faults themselves
run in CI as mutant rows p01 to p08), the landing buffer's
drain-bound tasks, whose induction does not finish
(`make prove PROVE_TASKS="landing.step landing.drain"`), the drain bound at a
reduced credit pool and its planted fault (`make prove-landing-drain`,
`make prove-landing-drain-fault`), synthesis and layout.
Mutants m51 and m59 have no target that kills them; they run in CI as
waived rows (see the known issues). `make soak` runs the random tests on many seeds with
drawn memory, sink and register settings at both sizes (see `dv/README.rst`).
A clean `.ci/run` from a fresh clone of the code (commit aabe5cb; later
commits change documents only), with an empty HOME, passed in 37 minutes 48
seconds on the 8-core machine with one job per core and nothing else
running. The whole mutant table ran once the tests and the proofs had
passed, and its longest rows were those that run every top-level test in the
event-driven simulator. It printed 86 killed, 9 proved equivalent, 2 waived
and 0 open of 97 rows.

## Measured results

Targets are those of the requirements.

Performance (`make perf`): every memory port, the host port included, at 400
cycles of latency and full data rate, each read burst returned whole, in the
order its data becomes ready; eight back-to-back jobs of 26 tables of
128-element BF16 rows with pooling lengths from 1 to 64, so that four job
boundaries fall in the 20,000-cycle window measured after warm-up; the stream
never stalled. Each figure is the worst of seeds 1 to 3. Each run is made
with the scheduler's prediction (default) and with `CTRL.full_credit`, which
replaces the prediction with the whole credit window. The figures below were
not measured with interleaved read data. In a run outside the suite with read
beats interleaved at random between bursts, at the same latency and rate,
the off-chip reducer waited on an unlanded row in 10.8% of its active cycles
with all rows off-chip, and the 50/50 mix reduced 0.862 rows per cycle, both
outside their targets (see the known issues).

| figure | target | default | full credit |
| --- | --- | --- | --- |
| read-data bus valid, all rows off-chip, port 0 / port 1 | >= 85% | 95.4% / 95.2% | 95.8% / 95.4% |
| rows reduced per cycle, 50/50 mix, output never stalled | >= 0.9 | 0.928 | 0.928 |
| off-chip reducer waiting on an unlanded row, all off-chip | <= 10% | 4.5% | 3.9% |
| off-chip reducer waiting on an unlanded row, 50/50 mix | <= 10% | 2.0% | 0.5% |
| landing lines in use, all off-chip, mean / peak (no target) | | 975 / 1,000 | 1,011 / 1,020 |
| landing lines in use, 50/50 mix, mean / peak (no target) | | 965 / 1,000 | 1,012 / 1,020 |

The backward run (`perf_backward`, part of `make perf`) trains 26 all
off-chip tables of 128-element BF16 rows with row-wise Adagrad and FP32
gradients, 1 to 8 references per unique row drawn uniformly, with 400 cycles
of latency and full data rate on every port, each read burst returned whole,
in the order its data becomes ready, and measures 20,000 cycles after
warm-up. Backward rows always issue against the full credit window. The run
was not measured with interleaved read data.

| figure | target | worst of seeds 1 to 3 |
| --- | --- | --- |
| read-data bus valid, port 0 / port 1 | >= 85% | 91.1% / 87.7% |
| write bursts per cycle, both ports (no target) | | 0.088 to 0.090 |
| write IDs in flight at most, of 64 per port (no target) | | 30 |

Verification:

| figure | target | result | make target |
| --- | --- | --- | --- |
| pooled outputs bit-exact against the model | all | every vector of every test, the FP8 tests and the random mixes of all six formats included | `make test` |
| lines of the block's RTL covered | 90% | 100.0% (4,468 of 4,468), reduced-size top build and every unit testbench but the exchange unit's | `make coverage` |
| branches of the block's RTL covered | 90% | 100.0% (1,823 of 1,823), same run | `make coverage` |
| cover properties reached | all | 79 of 79, among them every E4M3 and E5M2 encoding class on each path, a commit refused for a reserved format, the staging full on either reducer, a row of 1,024 or more references, a write-ID pool empty and every skip cause | `make coverage` |
| properties proved unbounded | all listed | read and write ID pools (both table ports inside the read engine, and every write ID back within a bound), merger and optimizer staging (admission bound, one tracked bag's pairing, the whole optimizer's pairing) in full, at small sizes; every landing property but the drain bound (see known issues) | `make prove` |
| planted test bugs killed, proved equivalent or waived | every row | 97 rows: 86 killed (8 of them the planted proof faults), 9 proved equivalent, 2 waived, 0 open; m65 to m80 drawn over the lines the backward path added or changed, m81 to m92 over the lines changed since release 2.0 | `make mutants` |

Synthesis at the ASAP7 slow corner, 2,222 ps (450 MHz), full size, on the
final RTL (`make synth`, 17 minutes on two threads on a shared machine):

| figure | value |
| --- | --- |
| cells | 1,956,238 (328,293 registers) |
| area, macros included | 1.27 mm² (793 macros) |
| worst setup slack, layout estimate | +101.7 ps, on-chip reducer's INT8 bias adder, first stage into the second |
| worst setup slack, ideal clock and unbuffered nets | −1,372 ps, optimizer's staging buffer count, behind the staging's oldest-bag register and its unbuffered net of 60 sinks |

The layout estimate is the top module's section of
`build/synth/msm_top/estimate.rpt` (the `FLOW-040` line of the log).

Worst setup slack of each unit under an ideal clock with unbuffered nets
(`build/synth/msm_top/units.rpt` of the same run):

| unit | slack | worst endpoint |
| --- | --- | --- |
| optimizer | −1,372 ps | staging buffer count, from the staging's oldest-bag register through a net of 60 sinks (3.76 ns slew unbuffered) |
| on-chip reducer | −466 ps | accumulator RAM read address (fan-out) |
| off-chip reducer | −415 ps | accumulator RAM read address (fan-out) |
| merger | −117 ps | FP32 multiplier of the mean, second stage |
| landing buffer | +2 ps | count of lines in use |
| front end | +68 ps | a host read stream's buffer count, from the unique-row walk's bag flag (fan-out) |
| scheduler | +128 ps | history index RAM write data |
| placement | +134 ps | metadata stage |
| output | +150 ps | write queue count |
| on-chip tier | +151 ps | bank address |
| status | +172 ps | overflow counter |
| read engine | +479 ps | write address register slice |
| registers | +543 ps | ring RAM address |

These figures leave out buffering, so they overstate the fan-out paths. The
unit layouts below, which buffer and size every net, meet setup after
routing at the reduced size.

Layout (`make pnr`) is done unit by unit at the reduced size, two tier
banks and a 16 KB landing buffer from the same RTL. The whole reduced block
is 1.9 million cells. Its last layout reached global route with 5,616 tracks
over capacity, so it was never routed in full. Each unit that
`msm_top` instantiates is synthesized alone with the reduced-size
parameters, laid out by the stock ASAP7 flow from `syn/pnr/unit.mk` (which
includes `syn/pnr/config.mk`, and a unit's own file where it has one) and
the one unit constraint file `syn/msm_unit.sdc`, and its routed netlist is
proved equal to its RTL through its synthesized netlist. The reducer keeps
its FP32 adders, multipliers and format unpack whole, and the optimizer its
FP32 adders, multipliers, square root and divider, each proved alone.
`msm_top` holds only wiring.

The port budgets of `syn/msm_unit.sdc` split every path between two units
at the border. Every input has a maximum delay and every output a maximum
output delay of half the period (1,111 ps), so the two units of such a path
share exactly one period. The reset input takes 667 ps, the block's own input
budget, because no unit drives it. Every input has a minimum delay of 30 ps,
and every output must hold its value for 30 ps after the clock.

The block's own constraint, `syn/msm_top.sdc`, gives each port 30% of the
period (667 ps) and the same hold figure as the units. Every input of the
block changes no sooner than 30 ps after the clock at the block's registers,
and every output of the block holds its value for 30 ps after that clock, so
two blocks built to this constraint meet hold between them. A port of the
block is a port of the unit behind it, so the unit layouts close hold on the
block's port paths at the block's own figure. Each unit's final timing also
reports the worst setup and hold paths that start at a block input or end at
a block output (`6_final_block_ports.rpt`), from the unit's pins on the
block's ports, which `scripts/block_ports.py` finds in `msm_top`. Their
setup slacks are against the unit budget of half the period, which is
stricter than the block's 30%.

The ports of each unit are timed against the clock at the unit's own
registers, at each corner. Once the unit's clock tree is built, every port
delay is referred to the clock pin of the register whose insertion delay lies
nearest the mean of the unit's registers at WC and BC, with the macros left
out, and setup and hold are repaired against it after the clock tree and
again on the global route. The final timing picks the reference register
again on the extracted routed clock, so the ports are checked against the
clock that the registers see in the routed layout (within 0.5 ps of their
routed mean). Because the reference is a clock pin, the port delays follow
the tree at each corner, which is nearly twice as long at WC as at BC. Every
unit repairs hold to the common 15 ps margin. The unit layouts leave out the wires
between units, the block's clock tree above the units (the block tree is
assumed to clock every unit's registers at the same time at each corner,
within each unit's own skew) and the top's pin placement.

Unit layouts at 450 MHz, setup at WC and hold at BC, from the final timing
of each routed unit (`make pnr`, table by `make pnr-report`). The port hold
columns give the smallest hold slack of the unit's paths from or to the
block's ports:

| unit | cells | area um2 | util % | macros | setup WC ps | hold BC ps | setup BC ps | hold WC ps | port hold BC ps | port hold WC ps | unrouted | DRC | equivalence |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| msm_reducer | 627,167 | 82,919 | 49.5 | 108 | +109.9 | +13.2 | +651.9 | +45.3 | +83.6 | +126.6 | 0 | 0 | equivalent |
| msm_optim | 410,557 | 66,336 | 49.0 | 107 | +186.4 | +8.5 | +320.1 | +7.1 | +47.5 | +95.6 | 0 | 0 | equivalent |
| msm_merger | 134,578 | 41,493 | 46.9 | 22 | +326.5 | +18.9 | +727.7 | +29.5 | +64.4 | +97.6 | 0 | 0 | equivalent |
| msm_frontend | 206,624 | 83,778 | 46.7 | 102 | +171.3 | +13.2 | +348.8 | +27.0 | +22.5 | +27.0 | 0 | 0 | equivalent |
| msm_landing | 132,846 | 44,563 | 47.1 | 18 | +181.7 | +10.9 | +668.2 | +28.4 | +73.6 | +126.2 | 0 | 0 | equivalent |
| msm_onchip | 140,744 | 124,812 | 46.2 | 54 | +258.3 | +12.4 | +351.8 | +30.5 | +12.4 | +30.5 | 0 | 0 | equivalent |
| msm_placement | 55,975 | 41,157 | 46.8 | 12 | +240.9 | +23.1 | +637.3 | +60.6 | +84.4 | +129.4 | 0 | 0 | equivalent |
| msm_rde | 87,824 | 12,581 | 48.4 | 0 | +225.2 | +9.6 | +338.1 | +27.9 | +12.4 | +27.9 | 0 | 0 | equivalent |
| msm_sched | 32,199 | 10,112 | 47.2 | 24 | +254.8 | +23.6 | +687.9 | +43.5 | +82.5 | +127.5 | 0 | 0 | equivalent |
| msm_output | 18,241 | 3,734 | 50.0 | 12 | +337.0 | +16.2 | +390.9 | +24.7 | +16.2 | +38.5 | 0 | 0 | equivalent |
| msm_status | 14,836 | 2,206 | 48.7 | 0 | +359.4 | +19.2 | +400.8 | +22.5 | +19.2 | +33.3 | 0 | 0 | equivalent |
| msm_regs | 24,262 | 6,428 | 48.4 | 2 | +328.7 | +22.0 | +382.7 | +26.7 | +27.4 | +37.6 | 0 | 0 | equivalent |

The smallest hold slack of a path from or to a block port is +12.4 ps at
BC, on the read engine's `m_axi_tbl0_araddr` from its address register
slice and on the on-chip tier's `s_axi_load_bid` from its write ID register
(`make pnr-report`). The smallest setup slack of those paths, against the
unit budget of half the period, is +223.2 ps at WC (optimizer).

Cells leave out taps and fill; area is that of cells, taps and macros. The
12 units come to 1,885,853 cells. Every unit was laid out from an empty build
folder on two threads each, up to seven units side by side on a machine
shared with synthesis and test runs, and a last `make pnr-units` synthesized
again the five units whose sources had changed in comments, lint waivers and
the optimizer's unused bank count parameter only, found each netlist unchanged and its layout up to date, and ran every
equivalence check again. The reducer's flow took 28 minutes, the
optimizer's 13 and the rest 9 or less, synthesis included (`make
pnr-times`). Every unit uses the same settings but the scheduler, whose
macros take a 6 um halo (`syn/pnr/msm_sched.mk`). The RAM wrapper builds
128 x 64 arrays from 64 x 64 register-file macros, because the pins of the
128 x 64 macro left router violations in the scheduler and the front end.

Hold buffers that the repair put in, from the layouts' repair logs, after the
clock tree and after global route:

| unit | clock tree | global route | total |
| --- | --- | --- | --- |
| msm_reducer | 1,654 | 1,814 | 3,468 |
| msm_optim | 3,484 | 6,837 | 10,327 |
| msm_merger | 1,499 | 3,172 | 4,671 |
| msm_frontend | 1,287 | 1,922 | 3,209 |
| msm_landing | 1,852 | 1,163 | 3,015 |
| msm_onchip | 1,912 | 4,871 | 6,783 |
| msm_placement | 3,106 | 2,825 | 5,931 |
| msm_rde | 0 | 698 | 698 |
| msm_sched | 0 | 0 | 0 |
| msm_output | 13 | 687 | 700 |
| msm_status | 1 | 95 | 96 |
| msm_regs | 0 | 0 | 0 |

The whole reduced block can still be laid out in one piece to global route
(`make pnr-block`), with the block's constraint and the port delays
referred to the block's registers after the clock tree as in the unit
layouts. Its last run, on the final RTL (34 minutes on two threads, 19.9 GB
at its peak), reached global route and wrote its reports, then stopped with
an error when the disk filled as it wrote its database. Its reports give
hold met at both corners (+27.2 ps at WC, +15.7 ps at BC), setup met at BC
(+0.9 ps) and missed at WC (−547 ps), and 5,616 tracks over capacity (see
the known issues).

Gate-level simulation of the whole reduced synthesized netlist (`make
pnr-synth`, 1,943,465 cells in 14 minutes on two threads, then `make
pnr-gatesim` and `make pnr-gatesim-fault`), on the final RTL:

| check | result |
| --- | --- |
| from X through an 8-cycle and a one-cycle reset | control outputs known and low in reset, known after, register reads known |
| `bf16_single_table` on the netlist | passes, 1,881 cycles |
| `backward_adagrad_wide` on the netlist (Adagrad on 256-element FP32 rows of both tiers) | passes, 3,448 cycles |
| `fp8_mixed_formats` on the netlist (all six row formats in one table on both tiers, exponent offsets 15, −16 and −7) | passes, 2,701 cycles |
| planted netlist faults caught | 5 of 5, the reset faults on the interrupt and `rready` registers after the one-cycle reset only (see the known issues); the stop register's reset gating is shared with two other registers in this netlist, and its fault ties that shared gate |

## Known issues

No test of `make test` fails today, and no known fault corrupts a result,
loses or duplicates a row, breaks the output order or hangs the block. The
lists below hold what is not built, not run, unmet or weaker than it should
be.

### Exchange between instances

The exchange is specified and its unit is built and tested alone. The rest
of the feature is not built yet, so this code does not have it.

- Not built: the exchange ports, `i_instance_id` and the `msm_xchg`
  instance in `msm_top`; the remote tier, the sharded descriptor fields, the
  job sequence number and their checks in the front end and the placement
  map; the merger's member hand-off and home combine; the vector counts and
  member completion of the output stage; the exchange registers, counters
  and log causes. The multi-instance top-level tests, the NumPy check of
  sharded results from the block and the two-instance performance run come
  with them. The reference model of a group (`dv/model/msm_group.*`) is
  built and checks itself (`make dv-model-test`) but drives no block yet.
- The exchange unit has no proofs, no mutant rows and no coverage figure:
  `make coverage` measures the block, which does not contain it. Its
  synthesis alone at 450 MHz (`make synth-unit UNIT=msm_xchg`) met by
  +15.1 ps by the layout estimate, on the reset gate of
  `m_axis_xchg_tvalid`. It has not been laid out.
- `msm_xchg_head` has 629 lines of logic, near the size at which a module
  is split.
- The unit's log queue holds eight entries. Entries beyond them are lost
  without a count, which only a faulty peer can cause (back-to-back cut and
  overflow headers).
- A home that takes no part in 32,768 or more consecutive sequence numbers
  compares its current job with the next job's numbers the wrong way round
  and drains that job's buffered packets as stale, which poisons its home
  bags. The specification bounds only the jobs in progress on the die to
  32,767 numbers.

### Training backward path

- The proofs of the backward path run at small sizes. The optimizer's
  pairing (`optim.pair`) is proved by induction on the whole optimizer with
  its FP datapath cut, with one restriction beyond the interface: every job
  of a run has the same optimizer (SGD or Adagrad). Jobs never share the
  staging, which `a_job_between_jobs` checks in simulation only. The
  write-ID proofs take four IDs a port; the full 64-ID pair was still
  undecided after 15 minutes and is not in the suite. The return of every
  write ID (`rde.wlive`, within 13 cycles) is proved only for bursts of up
  to four beats, AW and W stalls of at most one cycle and responses within
  four cycles; simulation checks a bound of 24 of the port's own cycles
  with no such limit. No write-ID proof covers a reset in mid-traffic.
- The optimizer's and the tier's clock trees are unbalanced in their
  layouts. The routed tree clocks the optimizer's macros at 290 to 575 ps
  and its registers at 530 to 592 ps (WC), and the tier's at 316 to 572 ps
  and 523 to 563 ps. A smaller sink cluster, a smaller cluster diameter and
  building the tree without insertion-delay balancing each left the tree as
  it was, so the imbalance is left. Every path that a macro launches or
  captures meets after routing: from the macros setup +1,753 ps (WC) and
  hold +116 ps (BC) in the optimizer and +1,726 ps and +125 ps in the tier,
  into the macros setup +283 ps and hold +12 ps in the optimizer and
  +346 ps and +25 ps in the tier. Part of the optimizer's 10,327 hold
  buffers pay for it.
- A tier line whose word turns uncorrectable between the target row's read
  (which would have skipped the row) and its write-back loses the row's
  bytes in that word when the row covers the word only in part: the
  read-modify-write of the last line keeps the word's raw data and check
  bits, as a load-port write does, and reports nothing, because tier writes
  have no response. The interface specification states this outcome.

### Performance limits

These limit the rate, the timing margin or the area. None changes a result or an order.

- Synthesis (`make synth`) meets 450 MHz by the layout estimate, with less
  than 140 ps (6% of the period) to spare on four paths of the top, three in
  a reducer's INT8 bias adder from its first stage into the second (+101.7
  to +131.7 ps) and one from the on-chip reducer's unpack scale register
  into its bias value (+137.9 ps). The next path the estimate lists runs
  from `i_rst_n` through the gate that closes a port in reset to
  `s_axi_load_awready` (+167.9 ps), and takes the input and output budgets
  of the block's constraints (30% of the period each). The estimate report
  lists at most four paths of each kind, so more register-to-register paths
  under 140 ps may exist. The figures of
  the estimate move by 10 to 40 ps between syntheses of nearly the same RTL,
  and a unit's figure under the ideal clock by up to 330 ps (the optimizer's,
  from −1,700 to −1,372 ps when only the block constraint's clock latency
  went), because synthesis folds a sum behind a select into one ripple add
  whenever its own estimate meets.
- Under an ideal clock with unbuffered nets, two paths are logic depth and
  are not restructured: the FP32 multiplier's second stage (about 30 levels
  of shift decode, shift, normalize and round) and the FP32 adder's first
  and second stages (alignment shift, then a 28-bit ripple add into the
  leading-zero count), which the reducers, merger and optimizer share. The
  optimizer's staging buffer count (−1,372 ps) and the paths beside it sit
  behind one unbuffered net of 60 sinks from the staging's oldest-bag
  register, which the optimizer's own synthesis traces them to; with that
  net buffered its layout meets. The accumulator RAMs' read address (−466
  ps) is fan-out too, and the reducers' layout meets setup. The optimizer's
  FP32 adders and multipliers share those stages' depth under the ideal
  clock (the sum of squares' square −183 ps, the update's subtract
  −170 ps, the sum of squares' tree −162 ps in this run), and its update
  read pointer is −50 ps. The row locate's stride product, the job
  intake's vector count, the backward dispatcher's gradient address and the
  backward walk's offset difference were restructured for the backward
  path, and the tier's row queue head was given a one-hot copy, each now
  with positive slack.
- The FP32 multiplier's hand-written carry-save tree maps to 28% more cells
  than the multiplier that synthesis chose before (2,824 against 2,090
  cells), about 1% of the block's area over 144 multipliers.
- With the table latency spread evenly over 300 to 500 cycles (mean 400),
  a run outside the suite missed the targets in the default mode: bus use
  78% and 82%, and 19.5% of cycles waiting on an unlanded row. The targets
  are stated for a fixed 400-cycle latency, which `make perf` measures.
- With short bags (1 to 8 indices) the front end and the bag slots limit the
  rate: about 0.4 rows per cycle with off-chip rows, since the 64 bag slots
  are held for the off-chip round trip, and 0.31 rows per cycle all on-chip.
  The target workloads (pooling lengths 1 to 64) are not limited by it.
- The performance figures hold for read bursts returned whole. In a run
  outside the suite with read beats interleaved at random between bursts of
  different IDs, which the table ports allow, at the same 400-cycle latency
  and full rate, the off-chip reducer waited on an unlanded row in 10.8% of
  its active cycles with all rows off-chip, and the 50/50 mix reduced 0.862
  rows per cycle, both outside their targets. The cause was not traced.
- When load-port reads run alone, the port sustains 7 beats in 8 cycles,
  because a read holds a response-queue credit for one cycle longer since
  the maintenance grant was registered. No load-port rate is specified.
- The load port takes one write burst at a time, and a partial-strobe burst
  streams one beat every two cycles.
- INT8 rows stall the reducer's input while a row is replayed from staging,
  about ceil(D/64) cycles per row. E4M3 and E5M2 rows hold the input for one
  cycle on every beat whose second line the row uses, so a path of 8-bit
  rows reduces 64 elements a cycle, 0.5 rows per cycle at 128 elements. No
  rate is specified for 8-bit rows.
- The job overlap grew the front end's offsets storage by 16 KB of macros.

### Checks not run or not proved

These are checks that were not run, were run with less reach than the design needs, or rest on a sample or an assumption.

- The carry-save compressor tree, the FP32 operand fields and the read
  engine's ID free list are shared modules (`msm_csa_tree`,
  `msm_fp32_operand`, `msm_rde_ids`). Beside every check of the status
  table, the equivalence checker proved the RTL of the multiplier, divider,
  row locate, job intake and write side before the change equal to the
  netlist of the new RTL. The same check of the read port found no answer
  within 30 minutes, so the read port rests on its tests, its proofs and its
  unit's layout chain (netlist against the new RTL) alone.
- The whole reduced block laid out in one piece (`make pnr-block`, placed
  without timing feedback and repaired on the worst tenth of the failing
  endpoints only) misses setup at WC after global route by up to 547 ps,
  on the paths from `i_rst_n` through the reset's buffer tree across the
  block to the gates that close the ports in reset (`m_axi_tbl0_rready`,
  both `arvalid` outputs, `s_axil_arready`, `o_irq` and others, with up to
  1,352 ps of buffers and wire against the 889 ps that the block's two port
  budgets leave), and by up to 262 ps on paths between units into the read
  engine's write register slice. The unit layouts, which are the sign-off,
  budget those paths at the unit borders and meet them. The reset's path to
  the port gates was not restructured.
- The layout is unit by unit (see Measured results), so no routed whole
  block exists. The wires between units, the block's clock tree above the
  units and its pin placement are not laid out, and the skew between units
  is assumed to be absorbed by the block's tree. Every unit-to-unit path is
  budgeted at the border with no share of the period left for those wires.
- The equivalence chain is per unit. The flat synthesized netlist of the
  whole block was never proved equal to the RTL (no answer within 10 GB),
  and the top's wiring between the units is checked by simulation only.
- The planted netlist faults (`make pnr-gatesim-fault`) are three reset
  faults and two datapath faults on bit 20 of lane 0, which seed 1 of
  `bf16_single_table` exercises. The reset faults on the interrupt register
  and on table port 0's `rready` register are caught only by the reset
  check's one-cycle run: after a longer reset both registers have loaded
  known values from registers that were reset, and the ports are closed by
  `i_rst_n` while it is held. A lost reset that reaches no control output
  and no register read is not seen by the reset check.
- Every unit repairs hold to a 15 ps margin. The smallest hold slacks
  after routing are the optimizer's, +8.5 ps at BC and +7.1 ps at WC, then
  the read engine's +9.6 ps and the landing buffer's +10.9 ps at BC.
  The block's port paths leave +12.4 ps at BC at the least. The router
  counts an input's minimum delay from the early clock at the reference
  register and an output's hold requirement from its late clock, with no
  credit for the clock path they share, so its port hold figures are on the
  safe side: on the status unit's path from `i_rst_n` to `o_irq` it gives
  +19.2 ps at BC where OpenSTA gives +28.9 ps on the same routed layout.
  The flow's own final reports and the final constraint file it writes keep
  the reference register of the clock-tree stage, and only the hook's
  reports (which `make pnr-report` reads) use the routed one.
  The macros have one Liberty view, read at both corners, and the BC
  library has no A to Y arcs for XOR2 and XNOR2, so those arcs are not
  timed at BC.
- The landing buffer's drain bound (every credit back within 604 cycles of
  quiet inputs) is not proved with the full credit pool: the induction step
  of its work count did not finish in 20 minutes with Bitwuzla, nor in 15
  minutes with Boolector after the reader-queue part of the count was
  regrouped, and the bounded check of 10 cycles cannot reach it. With the
  scheduler held to 8 lines, 2 slots and 2 readers of credit (the buffer
  cannot be built below 32 lines, so rows are at most 8 lines long there),
  every credit is back within 24 quiet cycles for every fill, in four
  bounded phases from every state that the proved invariants allow
  (`make prove-landing-drain`, 7 minutes at two jobs, outside CI). That
  proof rests on the unbounded landing invariants of `make prove` and their
  cut points. A planted fault that keeps a poisoned row's reader credit
  fails it (`make prove-landing-drain-fault`). Every other landing property
  is proved unbounded at 32 lines and 8 slots. The read engine and merger
  proofs run at 8 IDs and 4 slots only. See the verification document,
  Proofs.
- Seven landing proof tasks split the arrival and beat invariants by
  quarters of the ring, and each reads and prepares the whole model again,
  so the proofs' total CPU time did not fall; their wall time at eight jobs
  did (the longest task is now about 3.5 minutes, against 15). The
  line-by-line separation helper (`landing.single`) takes 1.5 to 4 minutes
  for about 130 state bits.
- The load port's DECERR priority over a same-cycle SLVERR is tested only in
  the on-chip tier's unit testbench, and the merger's keeping of both paths'
  error bits in one cycle only by an assertion: no traffic today sends a
  partial whose beats carry different error bits.
- `sched_window` bounds the landing peak from `SCHED_MARGIN` and the longest
  latency seen. At the reduced size it runs at a 16-cycle latency, because
  the landing buffer has only 64 slots there, and the two margins give the
  same peak, so there it checks the bound but not the margin's effect.
- The seed sweep (`make soak` at both sizes) last ran on the final RTL at
  three jobs on a machine shared with layout and coverage runs: seeds 5000
  to 5029 of every random test at both sizes, the two random backward
  streams and the random mixes of all six row formats included, with drawn
  memory, sink and register settings, 540 runs in 17 minutes, all started
  and all passed. The directed tests were not run with this sweep (they run in
  `make test` on their fixed seeds). The sweep is a sample of seeds, not a
  proof.
- Coverage (`make coverage`) is measured on the reduced-size top-level build,
  because the instrumented full-size model takes too long to compile, and is
  not part of CI: its last run, on the final RTL, took 14 minutes with
  four jobs from an empty build folder on a machine shared with layout and
  seed-sweep runs. The exchange unit is not in it. It needs the
  Python packages that `.ci/run` installs (`build/venv/bin` on the path).
  Three of its top-level runs stop on a full tier at the reduced size
  (`sched_settings` seed 1, `random_bf16_sum` seeds 1 and 3), and their
  counts up to the stop are merged. Verilator gives continuous
  assignments no line points, so the line figure counts `always` blocks and
  functions. The exclusions and their reasons are listed in the
  verification document.
- Mutants m51 and m59 survive every top-level test and hold the two
  waivers, which m14 and m26 gave up when proved equivalent; both run in CI
  as waived rows. m51 changes which path the merger favours at the first
  conflict after reset, and m59 keeps the read engine's latency estimate
  from being marked known. Neither changes a result, an order or a figure
  that the specification states: m59 gives the design's figures at a fixed
  latency, and with a varying latency both stay within the latencies seen,
  which is all the specification bounds. The equivalence proofs of m04 and
  m14 are SymbiYosys inductions on the planted copy rather than equivalence
  checks, because each rests on an invariant of the reachable states; m04's
  needs the bag length limit as an assumption and holds for bags of at most
  1,024 rows, the specification's limit for forward bags, so it must be
  revised if that limit grows. Backward bags, of up to 16,777,215
  references, leave through the backward dispatcher and never reach m04's
  line.
- The line and branch figure, the second mutant set's results and the proof
  times were measured on a machine shared by several jobs, so run times are
  inflated.
- The lookahead walk is checked against the scheduler model only for steady
  traffic with one bag per table and sample; its NextInterval spacing is not
  compared with an expected value. A table absent for more than 65,536 rows
  may take a wrong annotation when it returns (the sequence tags wrap). The
  annotation sets only the issue window, and `sched_tag_wrap` finds results,
  order and idle state unchanged across three such returns, but the pacing
  after a return is not measured.
- The top-level scrub race tests see a pending scrub only through the macro
  backdoor. In `ecc_scrub_write_lines` about 8 of 72 writes land after their
  line's read with no scrub of it written yet, and there a cancelled scrub
  and a dropped one look the same. The on-chip unit testbench watches the
  scrub handshakes and sees writes land with the line's scrub in flight,
  in a candidate register and in the queue.
- The last clean `.ci/run` took 37 minutes 48 seconds on 8 cores, past
  the 30 minutes aimed at (release 2.0's run took 29
  minutes 13 seconds). The mutant rows that run every top-level test in the
  event-driven simulator set the end of the run; no check was dropped to
  shorten it.

### Limits of the specification

These follow from rules of the interface specification.

- A row joins a read in flight only when both cover the same number of
  lines, so rows of tables of different row lengths that share storage no
  longer merge with each other.
- A scrub is dropped when its candidate register is still full; the line is
  corrected again on its next read.
- The reset of an instance of a group may be asserted only while it and
  every instance of its `XCHG_PEERS` are enabled and show each other
  synced, or while it has not enabled the exchange since its last reset. A
  sync in the network across a reset would be taken for a new one, so
  credit returns from before the reset would pass and two instances could
  answer each other's syncs without end. A sync that names its round, such
  as an epoch echoed in the answer, would lift the rule.
- A job with sharded tables that one member aborts at its table-list check
  sends no marker, so the homes wait on that member without a limit until
  its next job with sharded tables fails it. A job that the home aborts
  leaves the members' packets in its partitions until its next sharded job,
  and members that run out of credit meanwhile wait.
