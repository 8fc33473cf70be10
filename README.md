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

`.ci/run` installs the Python packages (numpy, ml-dtypes, softfloatpy) into
`build/venv` and runs `make ci`, whose checks run side by side. The tests need
Verilator 5.052, slang and SymbiYosys; the tools of each step and their
versions are listed in `tools/README.rst`. `make test` includes the top-level
tests in the event-driven simulator as well as in Verilator.

Outside CI, and run by their own targets: the performance runs on seeds 2
and 3 (`make perf`; CI runs seed 1 inside `make test`), line and branch
coverage (`make coverage`), the proofs of mutants m04, m12 and m13 (`make mutants-eqy`), the
planted proof faults p01 to p04 (`make prove-rde-fault`,
`make prove-merger-fault`, `make prove-landing-fault`), the landing buffer's
drain-bound tasks, whose induction does not finish
(`make prove PROVE_TASKS="landing.step landing.drain"`), synthesis and layout.
Mutants m51, m58 and m59 have no target that kills them and stay out of CI
(see the known issues).
A clean `.ci/run` from a fresh clone took 45 minutes on an 8-core machine
that was also running netlist checks: about 21 for lint, elab, the tests and
the proofs side by side (the proofs alone 15), and 24 for the 53 mutants
marked for CI, all killed or waived.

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
| rows reduced per cycle, 50/50 mix, output never stalled | >= 0.9 | 0.923 | 0.925 |
| off-chip reducer waiting on an unlanded row, all off-chip | <= 10% | 4.3% | 3.9% |
| off-chip reducer waiting on an unlanded row, 50/50 mix | <= 10% | 2.1% | 1.2% |
| landing lines in use, all off-chip, mean / peak (no target) | | 977 / 1,000 | 1,007 / 1,020 |
| landing lines in use, 50/50 mix, mean / peak (no target) | | 939 / 1,000 | 1,012 / 1,020 |

Verification:

| figure | target | result | make target |
| --- | --- | --- | --- |
| pooled outputs bit-exact against the model | all | every vector of every test | `make test` |
| lines of `rtl/` covered | 90% | 100.0% (3,037 of 3,037), reduced-size top build | `make coverage` |
| branches of `rtl/` covered | 90% | 100.0% (1,221 of 1,221), reduced-size top build | `make coverage` |
| cover properties reached | all | 23 of 23 | `make coverage` |
| properties proved unbounded | all listed | ID pool and merger in full; every landing property but the drain bound (see known issues) | `make prove` |
| planted test bugs killed, proved equivalent or waived | every row | 51 of 59 drawn rows killed, 3 proved equivalent, 2 waived, 3 open; 4 of 4 planted proof faults caught | `make mutants`, `make mutants-eqy` |

Synthesis at the ASAP7 slow corner, 2,222 ps (450 MHz), full size
(`make synth`):

| figure | value |
| --- | --- |
| cells | 1,517,908 (239,495 registers) |
| area, macros included | 1.18 mm² |
| worst setup slack, layout estimate | +10 ps, on-chip reducer's INT8 format register into the bias register |
| worst setup slack, ideal clock and unbuffered nets | −393 ps, on-chip reducer's accumulator operand select into the FP32 adder's first stage |

Worst setup slack of each unit under an ideal clock with unbuffered nets
(`build/synth/msm_top/units.rpt` of the same run):

| unit | slack | worst endpoint |
| --- | --- | --- |
| on-chip reducer | −393 ps | accumulator adder, first stage |
| on-chip tier | −339 ps | row line register |
| front end | −277 ps | dispatch's pop sequence |
| off-chip reducer | −275 ps | accumulator RAM read address |
| merger | −184 ps | FP32 adder, first stage |
| output | −116 ps | write-data FIFO's fill count, from the host port's `wready` |
| landing buffer | −68 ps | issue's insert word |
| status | −21 ps | overflow flags |
| scheduler | −20 ps | bag queue's fill count |
| registers | +225 ps | job ring RAM enable |
| read engine | +402 ps | beat count |
| placement | +406 ps | metadata stage |

Most of the negative figures come from high fan-out nets that layout
buffers (operand broadcast to 64 lanes, RAM address and enable pins), and
the estimate of the layout, which buffers them, meets the clock with +10 ps.
The known issues list the paths under 5% of the period and the one that is
partly logic depth.

Layout of the reduced build (two tier banks and a 16 KB landing buffer, from
the same RTL, config and constraints), ASAP7 at 450 MHz, WC for setup and BC
for hold with a 15 ps repair margin (`make pnr`, figures by `make pnr-report
PNR_STAGE=grt`):

| figure | WC | BC |
| --- | --- | --- |
| worst setup slack after global route | −130 ps (output ports), +34 ps between registers | +411 ps |
| worst hold slack after global route | −106 ps | −136 ps (output ports, against the WC tree) |
| port hold at BC against the clock tree as built | | inputs −261 ps, outputs −46 ps |
| clock tree insertion delay, skew | 815 to 1,181 ps, 366 ps | 518 to 1,010 ps at the registers |
| stage reached | global route, 9,679 tracks over capacity on 5,090 gcell edges | |
| core area, utilization | 1,023,571 µm², 47.7% | |
| macros, cells (taps and fill left out) | 403, 1,766,949 | |
| router violations | not measured, detailed route not run | |
| equivalence, netlist after global route against the synthesized one | equivalent, registers paired, in 110 s and 4.7 GB | |
| equivalence, synthesized netlist against RTL | no answer within 5 GB, see the known issues | |
| simulation of the netlist after global route from X (`make pnr-gatesim`) | control outputs known through reset, `bf16_single_table` passes | |
| planted netlist faults caught (`make pnr-gatesim-fault`) | 4 of 4 | |

Synthesis of the reduced build took 9 minutes and the flow 63 minutes to the
end of global route on 6 to 7 threads (`make pnr-times`). This is the second
layout attempt, and both miss the clock; the known issues give the failing
paths and what would fix them.

## Known issues

No test of `make test` fails today. The list below holds what is not built,
not run, unmet or weaker than it should be.

- Layout (`make pnr`) misses 450 MHz and has not reached a routed block.
  Two attempts were made. The first, on an earlier RTL, stopped after the
  clock tree with setup at −1,266 ps (WC) and hold at −1,076 ps. For the
  second, the offsets fetch registers its address RAM output before the
  42-bit line add, the ports are timed against a virtual clock with the
  tree's insertion delay, hold is repaired after the clock tree and setup
  after global route. On the current RTL that run ends global route with
  setup at −130 ps at WC on three output ports (`m_axi_host_wdata`,
  `m_axis_out_tdata`) and +34 ps between registers. Those output paths
  start at registers that the tree reaches late (1,268 ps against the
  constraints' 1,100 ps) and carry about 20 hold buffers each, which the
  output hold check at BC asked for against the WC tree figure. Hold misses
  by 106 ps at WC into the output write-data FIFO's RAM data pins, where the
  incremental global route moved wires after the hold repair and no repair
  follows, and by 136 ps at BC on output ports against the constraints'
  figure. The clock tree of this run
  has a skew of 366 ps. A run of the same config on the RTL before the ECC
  counter change gave −155 ps at WC (one merger multiplier's second stage)
  and met hold at both corners with a 168 ps skew, so the figures move by
  about 100 ps between runs. Global route overflows by 9,679 tracks, mostly
  at the die's left edge, where 5,394 nets cross a band of 2,747 tracks
  between a macro and the edge. Detailed route was not run: at 1.8 million
  nets it takes hours beyond the time at hand, so the router's violation
  count is missing. Fixes for a next attempt: port constraints per corner
  (or ports timed from a register of the tree), pin placement that spreads
  the ports along the edges, and a hold repair after the incremental
  route.
- The constraints give the port clock one source latency, the tree's
  insertion delay at WC (1,100 ps). At BC the tree is shorter, so there the
  output hold check is pessimistic and the input hold check optimistic. The
  layout summary therefore re-times the ports at BC against the tree as
  built, and that check fails: inputs by 261 ps and outputs by 46 ps, which
  the flow's hold repair, working from the constraints, does not see. The
  unit target `make pnr-unit UNIT=msm_fe_offs` shows the same on one unit
  (inputs −9 ps at BC) and fails for it, with 0 router violations.
- The equivalence check of the RTL against the flat synthesized netlist
  (a step of `make pnr`) gives no answer within 5 GB, nor within 10 GB in
  an earlier attempt. The netlist after global route is proved equal to the
  synthesized one, so the chain from RTL to layout is open at the first
  step. Each unit is proved equal to its RTL when synthesized alone (the unit
  check in `tools/README.rst`, the reducer with its FP32 modules kept whole),
  but those netlists are not the layout's input: a chain unit by unit needs
  synthesis for layout to keep the unit borders.
- The planted netlist faults (`make pnr-gatesim-fault`) are two reset faults
  on control outputs and two datapath faults on bit 20 of lane 0, which seed
  1 of `bf16_single_table` exercises. A lost reset that reaches no control
  output and no register read is not seen by the reset check.
- The hold margin of the layout is 15 ps at BC. The flow notes give 0.15 ns
  for a kit timed in nanoseconds at a far longer period, and 15 ps is a
  reading of that for ASAP7 that has not been confirmed. The macros have one Liberty
  view, read at both corners, and the BC library has no A to Y arcs for
  XOR2 and XNOR2, so those arcs are not timed at BC.
- Synthesis (`make synth`) meets 450 MHz by the layout estimate with less
  than 111 ps (5% of the period) to spare on four paths: +10 ps and +14 ps
  from the on-chip reducer's INT8 format register into its bias register,
  +10 ps through the second stage of the off-chip reducer's accumulator
  adder (add and leading-zero count), and +11 ps through the second stage of
  its bias adder. Under an ideal clock with unbuffered nets, the reducers'
  accumulator path from the operand select (`prod_first_r`, about 250 loads)
  through the FP32 adder's magnitude compare into its first stage misses by
  393 ps; it is partly fan-out and partly logic depth (a 31-bit compare that
  synthesis builds as a chain), and a register on the operand select would
  cut it. The figures of the estimate move by 10 to 30 ps between syntheses
  of nearly the same RTL.
- The FP32 multiplier's hand-written carry-save tree maps to 28% more cells
  than the multiplier that synthesis chose before (2,824 against 2,090
  cells), about 1% of the block's area over 144 multipliers.
- The landing buffer's drain bound (every credit back within 604 cycles of
  quiet inputs) is not proved: the induction step of its work count did not
  finish in an 18-minute attempt, and the bounded check of 10 cycles cannot
  reach it. Every other landing property is proved unbounded at 32 lines and
  8 slots. The read engine and merger proofs run at 8 IDs and 4 slots only.
  See the verification document, Proofs.
- Coverage (`make coverage`) is measured on the reduced-size top-level build,
  because the instrumented full-size model takes too long to compile, and is
  not part of CI: from a clean build it took 24 minutes with two jobs on the
  shared machine. Verilator gives continuous assignments no line points, so
  the line figure counts `always` blocks and functions. The exclusions and
  their reasons are listed in the verification document.
- Mutants m51, m58 and m59 survive every top-level test and are kept out of
  CI; both waivers are already used (m14, m26). m04's equivalence proof is
  a SymbiYosys induction on the planted copy rather than an equivalence
  check, because it needs the bag length limit as an assumption; it holds
  for bags of at most 1,024 rows, the specification's limit.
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
  may take a wrong annotation when it returns (the sequence tags wrap).
- INT8 rows stall the reducer's input while a row is replayed from staging,
  about ceil(D/64) cycles per row.
- Not tested: a load read of a line with both a correctable and an
  uncorrectable word (the model returns the whole beat raw), and zero-strobe
  load beats over damaged lines. The scrub race test cannot observe the scrub
  queue, and in every seed the racing read came before the write.
- The job overlap grew the front end's offsets storage by 16 KB of macros.
