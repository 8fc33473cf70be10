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

The specification is `doc/interface.rst`, the microarchitecture
`doc/architecture.rst` and the review of the plan `doc/design_review.rst`.
The register header for software is `sw/msm_regs.h`, generated from
`sw/msm_regs.json` by `sw/gen_regs.py`.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | the design, one module per file; `msm_top.f` lists it, `macros/` holds simulation models of the ASAP7 SRAM macros |
| `dv/` | reference model (`model/`), top-level testbench (`tb/`), unit testbenches (`unit/`), FP lane test (`tests/fpu/`), Python checks (`py/`) |
| `doc/` | specification, architecture and review table |
| `syn/` | timing constraints |
| `sw/` | register description and C header |
| `tools/` | recipes and notes for the synthesis, layout, simulation and equivalence tools |

## Running

```
make lint        # Verilator -Wall and slang on the full and the reduced build
make elab        # synthesis front end: no latch, loop, undriven or multiply driven net
make test        # unit, lane and top-level tests, directed and random, fixed seeds
make mutants     # the planted test bugs of dv/mutants, each in a copy of the design
make perf        # the performance runs of the requirements
make synth       # full-size synthesis and timing at 450 MHz
make coverage    # line and branch coverage of rtl/ (not in CI, see known issues)
make ci          # lint, elab, test and mutants: the test command of CI
```

`.ci/run` installs the Python packages (numpy, ml-dtypes, softfloatpy) into
`build/venv` and runs `make ci`. The tests need Verilator 5.052 and slang; the
tools of each step and their versions are listed in `tools/README.rst`.
`make test` includes the top-level tests in the event-driven simulator as
well as in Verilator.

## Measured results

Targets are those of the requirements. The performance runs use table ports
at 400 cycles of latency and full data rate, 26 tables of 128-element BF16
rows and pooling lengths from 1 to 64, and measure a 20,000-cycle window after
warm-up. Each is run with the scheduler's prediction (default) and with
`CTRL.full_credit`, which replaces the prediction with the whole credit window.

| figure | target | default | full credit | make target |
| --- | --- | --- | --- | --- |
| read-data bus valid, all rows off-chip, port 0 / port 1 | >= 85% | 97.4% / 97.0% | 97.9% / 97.5% | `make perf` |
| rows reduced per cycle, 50/50 mix, output never stalled | >= 0.9 | 0.916 | 0.925 | `make perf` |
| off-chip reducer waiting on an unlanded row, all off-chip | <= 10% | 2.6% | 1.7% | `make perf` |
| off-chip reducer waiting on an unlanded row, 50/50 mix | <= 10% | 2.6% | 1.2% | `make perf` |
| pooled outputs bit-exact against the model | all | all vectors of every test | | `make test` |
| planted test bugs killed, proved equivalent or waived | 30 of 30 | 28 of 30 (24 killed, 2 equivalent, 2 waived) | | `make mutants`, `make mutants-eqy` |

Synthesis at the ASAP7 slow corner, 2,222 ps (450 MHz), full size, with
the layout estimate of the synthesis tool (`make synth`):

| figure | value |
| --- | --- |
| cells | 1,410,196 (231,572 registers) |
| area, macros included | 1.16 mm² |
| worst setup slack, layout estimate | +0.4 ps, reducer weight register into the first multiplier stage |
| worst setup slack, ideal clock and unbuffered nets | −505 ps, on high-fanout nets that layout buffers |

The synthesis run predates the last fixes to the front end's bag queue and
the register port, which touch neither the reducer nor the multiplier.
Place and route has not been run; see the known issues.

## Known issues

No test of `make test` fails today. The list below holds what is not built,
not run or weaker than it should be.

- Place and route is not built: there is no `make pnr` yet, so no routed
  netlist, no equivalence check of it and no netlist simulation from X have
  been run. The full design is 1.4 million cells, far past the 40,000 at
  which the layout has to run unit by unit or at reduced size.
- Timing margin is thin: the synthesis estimate meets 450 MHz by 0.4 ps on the
  path from a reducer weight register into the first stage of the FP32
  multiplier, whose 24 by 24 product sits in one stage.
- Line and branch coverage is not part of CI and has no figure for the whole
  RTL yet. `make coverage` builds every testbench instrumented, but the
  instrumented top-level model did not finish compiling within 40 minutes on
  this machine. The unit testbenches alone (landing buffer, on-chip tier,
  scheduler, FP lanes) cover 99.4% of the lines and 98.8% of the branches of
  the 18 files they reach; the other units were not measured. There are no
  `cover property` points in the RTL yet.
- There are no formal proofs yet. SymbiYosys proofs of the landing buffer,
  the read engine's ID pool and the merger at small sizes are not finished,
  so ordering, ownership and progress rest on simulation and the RTL's
  concurrent assertions.
- Three of the thirty mutants survive the top-level tests and are kept out
  of the CI run, because each of their proofs takes about ten minutes or does
  not exist. m13 (a default assignment in the bag walk) is proved equivalent
  by `make mutants-eqy`. m12 (the reset value of the register port's read
  data) has a proof that compares the read data only while `rvalid` is high;
  it passed when run by hand but not yet through the runner. m04 (a
  sequence compare in the front end's dispatch) differs only for a gap of
  16,384 rows that the front end cannot reach; no test can kill it and no
  proof is written. Two more (m14, m26) are waived as unable to change
  behaviour, with the reasons in `dv/mutants/waivers.tsv`.
- Runs of very short bags (one to four indices) reach about 0.19 bags per
  cycle in the front end when host memory takes 400 cycles; the front end's
  bag and index queues limit it. The target workloads (pooling lengths 1 to
  64) are not limited by it.
- The offsets of job j+1 are fetched only after the bag walk of job j ends,
  which costs about one host-memory round trip per job boundary.
- The lookahead walk is checked against the scheduler model only for steady
  traffic with one bag per table and sample; its NextInterval spacing is not
  compared with an expected value. A table absent for more than 65,536 rows
  may take a wrong annotation when it returns (the sequence tags wrap).
- INT8 rows stall the reducer's input while a row is replayed from staging,
  about ceil(D/64) cycles per row.
- The load port takes one write burst at a time, and a partial-strobe burst
  streams one beat every two cycles. A host that keeps writing one bank can
  delay row reads of that bank; the load port itself is never starved.
- A scrub is dropped when its candidate register is still full; the line is
  corrected again on its next read.
- ECC is checked by the on-chip tier's own testbench only; no top-level port
  can inject bit errors.
- The top-level test `load_bursts` issues load-port bursts longer than 64
  beats, which cross 4 KB; the port accepts them, but a compliant AXI manager
  would not send them.
