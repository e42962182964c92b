# Anchoveta-OSEM

Anchoveta-OSEM is a time-of-flight PET list-mode OSEM reconstruction kernel in
Verilog-2005 RTL. Four Joseph ray lanes share sixteen image banks and sixteen
32-bit accumulator banks through a matching bank arbiter. Every event word is
screened, projected forward and back in fixed point with integer
accumulation, so the image is bit-identical whatever the event order, and a
sensitivity-normalized update is applied at every subset boundary.

## Block diagram

```
 s_axis_event ──► screen ──► LOR setup ──► control / dispatch
   (128 bit)      CRC, seq,   tables,        │ records
                  ranges,     slopes,        ▼
                  markers     clip      ┌─ lane 0 ─┐ ┌─ lane 1 ─┐ ┌─ lane 2 ─┐ ┌─ lane 3 ─┐
                                        │ fwd step │ │ fwd step │ │ fwd step │ │ fwd step │
                                        │ bwd step │ │ bwd step │ │ bwd step │ │ bwd step │
                                        └──┬────▲──┘ └──┬────▲──┘ └──┬────▲──┘ └──┬────▲──┘
                       ratio unit ◄────────┴────┼───────┴────┼───────┴────┼───────┘    │
                       (fp, floor, 1/fp) ───────┘ scale      │            │            │
                                           image queues      │ returns    │ acc queues │
                                                 ▼           │            ▼
                                   image arbiter (16x16 RGA) │   acc arbiter (16x16 RGA)
                                                 ▼           │            ▼
                                   16 image banks ───────────┘   16 accumulator RMW banks
                                                 ▲                        ▲
 s_axis_invsens ──► update sweep (x * acc * invsens, 16 voxels a cycle) ──► m_axis_image
 s_axil ──► registers, counters, tables        s_axi ──► host image / accumulator port
```

## Features

* Two builds from one RTL: the recon build, the full kernel, and the sens
  build, which backprojects LORs weighted by their multiplicative factor and
  writes the inverse sensitivity image.
* 128-bit event stream with CRC-8, sequence-gap checking and seven reject
  classes, each with its own counter.
* LOR setup from crystal tables for up to 128 rings of 1,024 crystals,
  dominant-axis choice, Newton reciprocals, conservative FOV and ±3 sigma TOF
  window clipping.
* Four lanes, each with forward and backward Joseph steppers, bilinear
  weights and an interpolated Gaussian TOF table.
* Per-lane per-bank queues and iterative request-grant-accept matching on both
  bank sides.
* Expected count with a programmed floor and a table-seeded Newton
  reciprocal.
* 1R1W accumulator banks with same-address forwarding and order-independent
  saturation counting.
* Update sweep at sixteen voxels a cycle with inverse-sensitivity framing
  checks and empty-subset pass-through.
* AXI4-Lite registers and tables, AXI4 image and accumulator access.

This is release 1.0, and the VERSION register reads 0x00010000. The ports,
registers and numerics are specified in the Interface Specification and the
units in the Microarchitecture, both in `doc/`, beside the Release 1.0 Notes,
which list every target with its result. Software takes the register map from
`sw/ao_osem_regs.h`.

## Building and testing

The test command, which CI runs, is:

```
make lint elab test formal mutants coverage
```

`make lint` runs Verilator and slang on both builds, `make elab` checks that
synthesis finds no latch, loop, undriven or multiply driven net, and
`make test` runs the model's own tests, the unit testbenches and the
top-level cases of `dv/tests/suite.txt` with their accuracy checks, and the
throughput target on 20,000 events at full size and 3,000 at the pnr size.
`make formal` runs the SymbiYosys tasks of `dv/formal`, `make mutants` the
CI share of the mutation table of `dv/mutants` (the first two rows of every
unit) and `make coverage` the Verilator coverage runs against the test plan.
Every target takes its Python from a virtual environment in `build/venv`,
which `make venv` creates with the packages pinned in
`dv/model/requirements.txt`. Where `python3 -m venv` is missing, Debian's
`python3-venv` package provides it, and `.ci/run` installs it.

The targets below run outside CI. The run times marked as measured were
taken on a fresh clone with at most two threads on a shared eight-core
machine.

| Target | Work | Run time |
|---|---|---|
| `make throughput-pnr` | throughput at the pnr size, 10,000 events | 14.7 min on one build job, measured from a clean build folder |
| `make throughput` | throughput at full size, 100,000 events | 19.5 min, measured from a clean build folder (simulation 5.3 min) |
| `make synth-pnr`, `make synth-sens-pnr` | recon and sens builds at the pnr size | 1.9 min and 1.2 min, measured |
| `make synth` | recon build at full size | 4.3 min and 4.1 GB, measured |
| `make regress SEEDS=N` | `top_long_random` on N further seeds from 101 | about 1.5 min a seed, measured |
| `make mutants-all` | every row of the mutation table | 27 min with four jobs on the shared machine, measured |
| `make pnr`, `make pnr-sens` | recon and sens builds at the pnr size through layout, from their unit netlists joined | 61 min on four threads for the recon build on a loaded machine (RTL before the precision rework); no finished run of the release RTL or the sens build |
| `make equiv`, `make equiv-sens` | every unit against its RTL, then the routed netlist against the joined netlist | unit proofs 40 min (recon) and 10 min (sens) on two threads on a loaded machine, routed proof 38 s to 4 min |
| `make gls`, `make gls-sens` | `top_smoke_4lane` and `sens` on the routed netlists from unknown values | 10 min for `make gls` on a loaded machine; no routed sens netlist |

`make gls` and `make gls-sens` take another netlist by `GLS_NETLIST`, and
stop at once when no routed netlist exists. `make equiv` proves the netlists
that the last `make pnr` built.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Throughput at full size, 100,000 events, sweep included | at most 16 cycles an event | 11.020 cycles an event | `make throughput` |
| Throughput at the pnr size, 10,000 events | at most 16 cycles an event | 8.291 cycles an event | `make throughput-pnr` |
| Throughput at full size, 20,000 events, and at the pnr size, 3,000 events | at most 16 cycles an event | 14.957 and 8.586 cycles an event | `make test` (`top_throughput_full`, `top_throughput_pnr`) |
| Forward projection against float64, worst event | 2^-10 (9.8e-4) relative | 2.1e-5 (`top_corners`), FLOOR by the rule of the specification | `make test` |
| Image after one subset against float64, inside the FOV | 0.1% RMS | 0.023% (`top_smoke_4lane`) | `make test` |
| Robustness, 5% of words in every reject class | bit-identical image, exact counters | met | `make test` (`top_rejects_robust`) |
| Synthesis at the pnr size, recon build, layout estimate | 384 MHz | +27 ps slack, 568,793 cells, 109 macros | `make synth-pnr` |
| Synthesis at the pnr size, sens build, layout estimate | 384 MHz | +17 ps slack, 368,634 cells, 82 macros | `make synth-sens-pnr` |
| Synthesis at full size, layout estimate | 384 MHz | +51 ps slack, 918,520 cells, 9,229 macros | `make synth` |
| Matching loop at two iterations | 384 MHz | +655 ps slack at the pnr size, +516 ps at full size | `make synth-pnr`, `make synth` |
| Routed setup slack at WC, pnr size | no negative slack at 384 MHz | +119.7 ps, TNS 0, recon build on the RTL before the precision rework; the release RTL and the sens build have no finished layout | `make pnr` |
| Routed hold slack at BC, pnr size | no negative slack | +16.8 ps, same layout | `make pnr` |
| Router DRC violations, every net routed | none | 0, and 0 antenna violations, same layout | `make pnr` |
| Routed netlist equal to the RTL | proved | same layout: 35 of 35 units and the routed netlist against the joined netlist proved; release RTL: 36 of 36 recon units and 32 of 32 sens units proved, no routed netlist | `make equiv`, `make equiv-sens` |
| `top_smoke_4lane` on the routed recon netlist from unknown values | passes | passed, 7,025 checks, same layout | `make gls` |
| `sens` on the routed sens netlist from unknown values | passes | not run, no sens layout; passed, 5,717 checks on the joined sens netlist of the release RTL | `make gls-sens` |
| Line and branch coverage of the RTL, after listed exclusions | 90% | 100% and 100% | `make coverage` |
| Test plan cover points | all | 132 of 132 | `make coverage` |
| Mutants killed or proved equivalent | every row, at most two waived | 112 killed, 6 equivalent, 2 waived, 1 open of 121 | `make mutants-all` (one run) |
| Proofs at the formal size | all | 31 of 31 tasks pass; the three zero-exponent equivalence proofs added since pass, run alone | `make formal` |

Layout takes the units of the equivalence check, each synthesized alone and
joined under the glue of the top. The last finished layout, of the recon build
on the RTL before the precision rework, has a 470 x 470 um die at 59.4%
utilization with 664,138 standard cells and 109 register-file macros. The
layouts of the release RTL and of the sens build were stopped before they
finished. The Release 1.0 Notes give the source of every figure,
the Synthesis and Timing notes in `syn/` the counts, per-unit paths and
layout state, and the notes in `dv/formal`, `dv/mutants` and `dv/perf` the
proofs, the mutation results and the throughput breakdown.

## Known issues

The Known Issues document in `doc/` lists every open issue, missed target
and unbuilt feature with its reason. The main ones are the layouts of the
release RTL and of the sens build, which did not finish, the cost of the
joined netlist that layout takes, the open mutant M126, the per-event
precision target, which holds where FLOOR
follows the rule of the specification, and the precision rework of the
setup and stepper, which has not been synthesized yet.

## Tools

The tools behind each make target, with their versions and the steps they
run, are listed in `tools/README.rst`, and every command of those tools is
kept in `tools/`.
