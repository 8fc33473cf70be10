# Misima-EGR

Misima-EGR is an embedding gather-and-reduce engine for click-through-rate
inference. It serves up to 256 tables whose rows are split between 2 MB of
on-chip SRAM and off-chip memory behind two 512-bit AXI4 read ports, reduces
each bag of rows to one pooled vector on two paths (on-chip and off-chip),
merges the two partials of every bag and sends the pooled vectors out in job,
sample and table order. The design is synthesizable SystemVerilog for one
450 MHz clock on ASAP7.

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
 msm_status: counters, error log, interrupts (o_irq)
```

## Features

- Jobs from a 64-entry on-chip ring; batches in CSR form (offsets, indices,
  optional FP32 weights) fetched by the engine over a 512-bit AXI4 manager.
  The table list and offsets of the next job are read while the current
  job's bags are walked.
- Placement map of 256 tables with up to 16 row ranges each, in two copies
  named per job, so a map update never disturbs a job still draining.
- Row formats FP32, BF16, FP16 and row-wise INT8 with an FP16 scale and bias.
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

The specification is `doc/interface.rst`, the microarchitecture
`doc/architecture.rst`, the review of the plan `doc/design_review.rst` and the
verification plan and its results `doc/verification.rst`. The register header
for software is `sw/msm_regs.h`, generated from `sw/msm_regs.json` by
`sw/gen_regs.py`.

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
make prove       # SymbiYosys proofs of the landing buffer, ID pool and merger
make perf        # the performance runs of the requirements on three seeds
make coverage    # line and branch coverage of rtl/ and the cover properties
make synth       # full-size synthesis and timing at 450 MHz
make pnr         # layout of the reduced build, equivalence check and netlist simulation
make ci          # lint, elab, test, prove and mutants: the test command of CI
```

`.ci/run` installs make, g++ and ccache if missing and the Python packages
(numpy, ml-dtypes, softfloatpy) into `build/venv`, and runs `make ci`. Its
checks run side by side, the mutants once the tests have passed and beside
the proofs; each mutant copy is deleted when its row ends, and its log kept
in `build/mut/logs`. The tests need
Verilator 5.052, slang and SymbiYosys; the tools of each step and their
versions are listed in `tools/README.rst`. `make test` includes the top-level
tests in the event-driven simulator as well as in Verilator.

Outside CI, and run by their own targets: the performance runs on seeds 2
and 3 (`make perf`; CI runs seed 1 inside `make test`), line and branch
coverage (`make coverage`), the proofs of mutants m04, m12, m13, m14, m26 and m58 (`make mutants-eqy`), the
planted proof faults p01 to p04 (`make prove-rde-fault`,
`make prove-merger-fault`, `make prove-landing-fault`), the landing buffer's
drain-bound tasks, whose induction does not finish
(`make prove PROVE_TASKS="landing.step landing.drain"`), synthesis and layout.
Mutants m51 and m59 have no target that kills them; they run in CI as
waived rows (see the known issues). `make soak` runs the random tests on many seeds with
drawn memory, sink and register settings at both sizes (see `dv/README.rst`).
A clean `.ci/run` from a fresh clone of the final code took 23 minutes on
the 8-core machine with one job per core (a reduced-size test run shared
the machine for its first minutes); the proofs took 13 of them (the longest task, `landing.queue`, about
10), and the 53 mutants marked for CI were all killed or waived. The run
left at least 15 GB of the machine's 23 GB free.

## Measured results

Targets are those of the requirements.

Performance (`make perf`): every memory port, the host port included, at 400
cycles of latency and full data rate; eight back-to-back jobs of 26 tables of
128-element BF16 rows with pooling lengths from 1 to 64, so that four job
boundaries fall in the 20,000-cycle window measured after warm-up; the stream
never stalled. Each figure is the worst of seeds 1 to 3. Each run is made
with the scheduler's prediction (default) and with `CTRL.full_credit`, which
replaces the prediction with the whole credit window.

| figure | target | default | full credit |
| --- | --- | --- | --- |
| read-data bus valid, all rows off-chip, port 0 / port 1 | >= 85% | 95.1% / 95.2% | 95.9% / 95.4% |
| rows reduced per cycle, 50/50 mix, output never stalled | >= 0.9 | 0.922 | 0.923 |
| off-chip reducer waiting on an unlanded row, all off-chip | <= 10% | 4.3% | 3.9% |
| off-chip reducer waiting on an unlanded row, 50/50 mix | <= 10% | 2.1% | 1.2% |
| landing lines in use, all off-chip, mean / peak (no target) | | 977 / 1,000 | 1,007 / 1,020 |
| landing lines in use, 50/50 mix, mean / peak (no target) | | 939 / 1,000 | 1,012 / 1,020 |

Verification:

| figure | target | result | make target |
| --- | --- | --- | --- |
| pooled outputs bit-exact against the model | all | every vector of every test | `make test` |
| lines of `rtl/` covered | 90% | 100.0% (3,056 of 3,056), reduced-size top build | `make coverage` |
| branches of `rtl/` covered | 90% | 100.0% (1,238 of 1,238), reduced-size top build | `make coverage` |
| cover properties reached | all | 23 of 23 | `make coverage` |
| properties proved unbounded | all listed | ID pool and merger in full; every landing property but the drain bound (see known issues) | `make prove` |
| planted test bugs killed, proved equivalent or waived | every row | 50 of 58 drawn rows killed, 6 proved equivalent, 2 waived, 0 open (m57 left the table with its line); 4 of 4 planted proof faults caught | `make mutants`, `make mutants-eqy` |

Synthesis at the ASAP7 slow corner, 2,222 ps (450 MHz), full size
(`make synth`):

| figure | value |
| --- | --- |
| cells | 1,551,180 (240,071 registers) |
| area, macros included | 1.18 mm² |
| worst setup slack, layout estimate | +30 ps, on-chip reducer's INT8 format register into the bias register |
| worst setup slack, ideal clock and unbuffered nets | −376 ps, both reducers' accumulator RAM read enable (48 macro pins on one net) |

The layout estimate is the top module's section of
`build/synth/msm_top/estimate.rpt` (the `FLOW-040` line of the log). In this
run the report also holds estimates of kept modules against budgets of their
own ports, and the summary's first line picked one of those (+2 ps, a port
of the combine stage); the summary now reads the top's section only.

Worst setup slack of each unit under an ideal clock with unbuffered nets
(`build/synth/msm_top/units.rpt` of the same run):

| unit | slack | worst endpoint |
| --- | --- | --- |
| on-chip reducer | −376 ps | accumulator RAM read enable (fan-out) |
| off-chip reducer | −376 ps | accumulator RAM read enable (fan-out) |
| landing buffer | −195 ps | reader queue's fill count |
| merger | −177 ps | release multiplier, second stage |
| front end | −139 ps | row locate's stride product |
| on-chip tier | −6 ps | reorder buffer's head pointer |
| scheduler | +80 ps | history index RAM data |
| output | +108 ps | bitmap line |
| status | +144 ps | overflow flags |
| placement | +289 ps | metadata stage |
| read engine | +296 ps | beat count |
| registers | +406 ps | ring producer pointer |

The previous synthesis, before the FP32 adder's aligner was ordered by the
exponents and before the fixes to the reorder buffer's full flag, the
dispatch pop and the FIFO counts, had the on-chip reducer at −393 ps (adder
first stage), the on-chip tier at −339 ps and the front end at −277 ps. The
adders' first stage is now off the list, and their second stage (add into
the leading-zero count) is at −73 to −133 ps. The read enable and address
of the accumulator RAMs are one net each into 48 macro pins, which layout
buffers. The known issues list the paths that are logic depth and the paths
under 5% of the period by the estimate.

Layout of the reduced build (two tier banks and a 16 KB landing buffer, from
the same RTL, config and constraints), ASAP7 at 450 MHz, WC for setup and BC
for hold with a 15 ps repair margin (`make pnr`, figures by `make pnr-report
PNR_STAGE=grt`):

| figure | WC | BC |
| --- | --- | --- |
| worst setup slack after global route | +0.1 ps | +301 ps |
| worst hold slack after global route | +34 ps | +13 ps |
| port hold at BC against the clock tree as built | | inputs −64 ps, outputs +223 ps |
| clock tree insertion delay, skew | 907 to 938 ps, 31 ps (after the tree is built) | 564 to 691 ps at the registers |
| stage reached | global route, 13,431 tracks over capacity on 10,626 gcell edges, 4 of them with more wires than free tracks | |
| core area, utilization | 1,034,692 µm², 47.0% | |
| macros, cells (taps and fill left out) | 403, 1,731,916 | |
| router violations | not measured, detailed route not run | |
| equivalence, netlist after global route against the synthesized one | equivalent, registers paired, in 61 s and 4.6 GB (a first run ran out of the default 5 GB budget, and the rerun had `PNR_EQ_RSS=10`) | |
| equivalence, synthesized netlist against RTL | not run on this netlist, see the known issues | |
| simulation of the synthesized netlist of the current RTL from X (`make pnr-gatesim`) | control outputs known through an 8-cycle and a one-cycle reset, `bf16_single_table` passes | |
| planted netlist faults caught (`make pnr-gatesim-fault`) | 5 of 5, the reset faults on the interrupt and `rready` registers after the one-cycle reset only (see the known issues) | |

Synthesis of the reduced build took 11 minutes and the flow 73 minutes to the
end of global route on 6 threads (`make pnr-times`), on a machine shared
with other runs. This is the third layout run, on the current RTL, with the
config and constraints of the second. Setup and hold now meet at both
corners against the constraints; the input ports' hold at BC against the
tree as built and the missing detailed route are what remain (see the known
issues).

## Known issues

No test of `make test` fails today. The list below holds what is not built,
not run, unmet or weaker than it should be.

- Layout (`make pnr`) has not reached a routed block, and fails the input
  ports' hold at BC against the clock tree as built (−64 ps). Three runs
  were made. The first, on an earlier RTL, stopped after the clock tree with
  setup at −1,266 ps (WC) and hold at −1,076 ps. For the second, the offsets
  fetch registers its address RAM output before the 42-bit line add, the
  ports are timed against a virtual clock with the tree's insertion delay,
  hold is repaired after the clock tree and setup after global route; it
  ended global route at −130 ps (WC) on output ports, with hold at −106 ps
  (WC) and −136 ps (BC) and a 366 ps skew. The third run, with the same
  config and constraints on the current RTL (the FP32 adder's aligner, the
  FIFO, dispatch and reorder-buffer fixes, the host read port's skid and
  register, the ports gated in reset), meets setup (+0.1 ps at WC) and hold
  (+34 ps at WC, +13 ps at BC) against the constraints with a 31 ps skew.
  The setup margin is nil: the worst path runs from the load port's read
  FIFO to `s_axi_load_rdata`. Global route overflows by 13,431 tracks on
  10,626 gcell edges, of which 4 have more wires than free tracks (the
  tightest area is at 141% of what detailed routing can fill, and 0.5% of
  the die is above 100%). Detailed route was not run: at 1.8 million nets it
  takes hours beyond the time at hand, so the router's violation count is
  missing and the figures above rest on global-route parasitics. Fixes for a
  next attempt: port constraints per corner (or ports timed from a register
  of the tree), pin placement that spreads the ports along the edges, and a
  hold repair after the incremental route.
- The constraints give the port clock one source latency, the tree's
  insertion delay at WC (1,100 ps). The tree as built is shorter (about
  900 ps at WC, 564 to 691 ps at BC), so the port checks of the flow are
  pessimistic for output hold and optimistic for input hold. The layout
  summary therefore re-times the ports at BC against the tree as built, and
  that check fails for the inputs by 64 ps (outputs +223 ps), which the
  flow's hold repair, working from the constraints, does not see. The unit
  target `make pnr-unit UNIT=msm_fe_offs` shows the same on one unit (inputs
  −9 ps at BC) and fails for it, with 0 router violations.
- The equivalence check of the RTL against the flat synthesized netlist
  (a step of `make pnr`, see `tools/README.rst`) gave no answer within
  5 GB on the previous layout's netlist, nor within 10 GB in an earlier
  attempt, and was not run on the current one. The netlist after global
  route is checked against the synthesized one, so the chain from RTL to
  layout is open at the first step. Each unit is checked against its RTL
  when synthesized alone (the unit check in `tools/README.rst`, the reducer
  with its FP32 modules kept whole), but those netlists are not the layout's
  input: a chain unit by unit needs synthesis for layout to keep the unit
  borders.
- The planted netlist faults (`make pnr-gatesim-fault`) are three reset
  faults and two datapath faults on bit 20 of lane 0, which seed 1 of
  `bf16_single_table` exercises. The reset faults on the interrupt register
  and on table port 0's `rready` register are caught only by the reset
  check's one-cycle run: after a longer reset both registers have loaded
  known values from registers that were reset, and the ports are closed by
  `i_rst_n` while it is held. A lost reset that reaches no control output
  and no register read is not seen by the reset check.
- The hold margin of the layout is 15 ps at BC. The flow notes give 0.15 ns
  for a kit timed in nanoseconds at a far longer period, and 15 ps is a
  reading of that for ASAP7 that has not been confirmed. The macros have one Liberty
  view, read at both corners, and the BC library has no A to Y arcs for
  XOR2 and XNOR2, so those arcs are not timed at BC.
- Synthesis (`make synth`) meets 450 MHz by the layout estimate, with less
  than 111 ps (5% of the period) to spare on eight paths of the top: +30 to
  +54 ps on four paths from the on-chip reducer's INT8 format register into
  its bias register, and +92 to +102 ps from `i_rst_n` through the gate that
  closes a port in reset to `m_axi_tbl0_rready`, `m_axi_tbl1_rready`,
  `s_axi_load_bvalid` and `s_axi_load_rvalid`. The reset path takes the
  input and output budgets of the constraints (30% of the period each). The
  figures of the estimate move by 10 to 30 ps between syntheses of nearly
  the same RTL.
- Under an ideal clock with unbuffered nets, four paths are logic depth and
  are not restructured: the FP32 multiplier's second stage (about 30 levels
  of shift decode, shift, normalize and round, −205 ps in the reducers),
  the FP32 adder's second stage (a 28-bit ripple add into the leading-zero
  count, −73 to −133 ps), the row locate's 16 by 16 stride product (about
  35 levels ending in a ripple, −139 ps) and the landing reader queue's fill
  count behind the reader's pop decision (about 20 levels and a 9-bit
  ripple, −195 ps). A carry-save form of the row locate product was written
  and checked on random operands but not merged, for want of a full test
  run. The accumulator RAMs' read enable and address (−376 ps) are fan-out
  into 48 macro pins.
- The FP32 multiplier's hand-written carry-save tree maps to 28% more cells
  than the multiplier that synthesis chose before (2,824 against 2,090
  cells), about 1% of the block's area over 144 multipliers.
- The landing buffer's drain bound (every credit back within 604 cycles of
  quiet inputs) is not proved: the induction step of its work count did not
  finish in 20 minutes with Bitwuzla, nor in 15 minutes with Boolector after
  the reader-queue part of the count was regrouped, and the bounded check of
  10 cycles cannot reach it. Every other landing property is proved unbounded at 32 lines and
  8 slots. The read engine and merger proofs run at 8 IDs and 4 slots only.
  See the verification document, Proofs.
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
- With the table latency spread evenly over 300 to 500 cycles (mean 400),
  a run outside the suite missed the targets in the default mode: bus use
  78% and 82%, and 19.5% of cycles waiting on an unlanded row. The targets
  are stated for a fixed 400-cycle latency, which `make perf` measures.
- `sched_window` bounds the landing peak from `SCHED_MARGIN` and the longest
  latency seen. At the reduced size it runs at a 16-cycle latency, because
  the landing buffer has only 64 slots there, and the two margins give the
  same peak, so there it checks the bound but not the margin's effect.
- A row joins a read in flight only when both cover the same number of
  lines, so rows of tables of different row lengths that share storage no
  longer merge with each other.
- The seed sweep (`make soak` at both sizes) was run again on commit
  eef98ca, after the two fixes that its first run led to (a shorter row
  poisoned through a longer read it joined, design review row 21, and
  `STATUS.idle` lagging the last completion). With the soak held to an
  85-minute budget at two jobs, it made 767 runs in 93 minutes against the
  first sweep's 905: seeds 1000 to 1046 of every random test at both sizes
  with drawn memory, sink and register settings (659 runs), and the
  directed tests on seed 1000 at both sizes (108 runs). All passed. RTL
  committed after eef98ca has not been swept.
- Coverage (`make coverage`) is measured on the reduced-size top-level build,
  because the instrumented full-size model takes too long to compile, and is
  not part of CI: from a clean build it took 24 minutes with two jobs on the
  shared machine. Verilator gives continuous assignments no line points, so
  the line figure counts `always` blocks and functions. The exclusions and
  their reasons are listed in the verification document.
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
  1,024 rows, the specification's limit. The proofs stay out of CI; m26's
  takes about 27 minutes.
- The line and branch figure, the second mutant set's results and the proof
  times were measured on a machine shared by several jobs, so run times are
  inflated.
- With short bags (1 to 8 indices) the front end and the bag slots limit the
  rate: about 0.4 rows per cycle with off-chip rows, since the 64 bag slots
  are held for the off-chip round trip, and 0.31 rows per cycle all on-chip.
  The target workloads (pooling lengths 1 to 64) are not limited by it.
- When load-port reads run alone, the port sustains 7 beats in 8 cycles,
  because a read holds a response-queue credit for one cycle longer since
  the maintenance grant was registered. No load-port rate is specified.
- The load port takes one write burst at a time, and a partial-strobe burst
  streams one beat every two cycles.
- A scrub is dropped when its candidate register is still full; the line is
  corrected again on its next read.
- The lookahead walk is checked against the scheduler model only for steady
  traffic with one bag per table and sample; its NextInterval spacing is not
  compared with an expected value. A table absent for more than 65,536 rows
  may take a wrong annotation when it returns (the sequence tags wrap). The
  annotation sets only the issue window, and `sched_tag_wrap` finds results,
  order and idle state unchanged across three such returns, but the pacing
  after a return is not measured.
- INT8 rows stall the reducer's input while a row is replayed from staging,
  about ceil(D/64) cycles per row.
- The top-level scrub race tests see a pending scrub only through the macro
  backdoor. In `ecc_scrub_write_lines` about 8 of 72 writes land after their
  line's read with no scrub of it written yet, and there a cancelled scrub
  and a dropped one look the same. The on-chip unit testbench watches the
  scrub handshakes and sees writes land with the line's scrub in flight,
  in a candidate register and in the queue.
- The job overlap grew the front end's offsets storage by 16 KB of macros.
