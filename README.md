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

* 128-bit event stream with CRC-8, sequence-gap checking and seven reject
  classes, each with its own counter.
* LOR setup from crystal tables, dominant-axis choice, Newton reciprocals,
  conservative FOV and ±3 sigma TOF window clipping.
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

The ports, registers and numerics are specified in `doc/interface.rst`, the
units in `doc/microarchitecture.rst` and the register offsets for software in
`sw/ao_osem_regs.h`.

## Building and testing

The test command, which CI runs, is:

```
make lint elab test formal mutants coverage
```

`make lint` runs Verilator and slang on both builds, `make elab` checks that
synthesis finds no latch, loop, undriven or multiply driven net, and
`make test` runs the model's own tests, the unit testbenches and the
top-level cases of `dv/tests/suite.txt` with their accuracy checks.
`make formal` runs the SymbiYosys proofs of `dv/formal`, `make mutants` the
CI share of the mutation table of `dv/mutants` (the first two rows of every
unit) and `make coverage` the Verilator coverage runs against the test plan.

The targets below run outside CI.

| Target | Work | Run time on 8 cores |
|---|---|---|
| `make mutants-all` | every row of the mutation table | about 12 min (estimate) |
| `make regress SEEDS=N` | `top_long_random` on N further seeds | about 2 min a seed |
| `make throughput`, `make throughput-pnr` | throughput at full size and at the pnr size | about 15 min, about 3 min |
| `make synth`, `make synth-pnr`, `make synth-sens-pnr` | synthesis at full size and at the pnr size | about 4 min, about 1.5 min |
| `make pnr` | recon build at the pnr size through layout | 22 min to the end of global route on 6 threads; detailed route not yet finished |
| `make eqcheck` | synthesized netlist against the RTL | ended undecided after 48 min |
| `make gls` | `top_smoke_4lane` on a netlist from unknown values | about 3 min on the synthesized netlist |

The tools behind each target, with their versions and the steps they run,
are listed in `tools/README.rst`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Throughput at full size, 100,000 events, sweep included | at most 16 cycles an event | 10.931 cycles an event | `make throughput` |
| Throughput at the pnr size, 10,000 events | at most 16 cycles an event | 8.107 cycles an event | `make throughput-pnr` |
| Forward projection against float64, worst event | 2^-10 (9.8e-4) relative | 5.8e-4 (corners), 4.1e-4 (uniform cylinder), under the FLOOR rule | `make test` |
| Image after one subset against float64, inside the FOV | 0.1% RMS | 0.024% | `make test` |
| Robustness, 5% of words in every reject class | bit-identical image, exact counters | met | `make test` (top_rejects_robust) |
| Setup slack after global route, WC, pnr size | no negative slack at 384 MHz | +303 ps (detailed route not finished) | `make pnr` |
| Hold slack after global route, BC, pnr size | no negative slack | +8 ps (detailed route not finished) | `make pnr` |
| Detailed-route DRC violations | none | not finished, 5,951 at the last pass run | `make pnr` |
| Equivalence of the pnr-size netlist with the RTL | proved | undecided, counted as failed | `make eqcheck` |
| `top_smoke_4lane` on the synthesized netlist from unknown values | passes | passes, 7,025 checks | `make gls` |
| Matching loop at two iterations | 384 MHz | +690 ps slack | `make synth-pnr` |
| Line and branch coverage of the RTL, after listed exclusions | 90% | 100% and 100% | `make coverage` |
| Test plan cover points | all | 131 of 131 | `make coverage` |
| Mutants killed or proved equivalent | every row, at most two waived | 105 killed, 6 equivalent, 2 waived, 3 open of 116 | `make mutants-all` (run in batches) |
| Proofs at the formal size | all | 29 of 29 tasks pass | `make formal` |

Synthesis counts and per-unit paths, and the layout, equivalence and
gate-level results, are in `syn/README.rst`. The proofs are in
`dv/formal/README.rst`, the mutation results in `dv/mutants/README.rst` and
the throughput breakdown in `dv/perf/README.rst`.

## Known issues

`doc/known_issues.rst` lists every open issue, missed target and unbuilt
feature with its reason. The main ones are the detailed route of the
pnr-size layout, which has not yet run to its end, the undecided equivalence
proof, and the per-event precision target, which holds under the FLOOR rule
of the specification only.
