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
mutation table of `dv/mutants` and `make coverage` the Verilator coverage
runs against the test plan. `make throughput`, `make synth-pnr` and
`make synth` run outside CI. The tools behind each target, with their
versions, are listed in `tools/README.rst`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Throughput at full size, 100,000 events, sweep included | at most 16 cycles an event | 10.93 cycles an event | `make throughput` |
| Throughput at the pnr size, 10,000 events | at most 16 cycles an event | 8.11 cycles an event | `make throughput-pnr` |
| Forward projection against float64, worst event | 2^-10 (9.8e-4) relative | 5.8e-4 (corners), 4.1e-4 (uniform cylinder) | `make test` |
| Image after one subset against float64, inside the FOV | 0.1% RMS | 0.024% | `make test` |
| Robustness, 5% of words in every reject class | bit-identical image, exact counters | met | `make test` (top_rejects_robust) |
| Clock, synthesis layout estimate, pnr and full size | 384 MHz | +34 ps and +99 ps slack | `make synth-pnr`, `make synth` |
| Matching loop at two iterations | 384 MHz | +690 ps slack | `make synth-pnr` |
| Line and branch coverage of the RTL, after listed exclusions | 90% | 100% and 100% | `make coverage` |
| Test plan cover points | all | 130 of 130 | `make coverage` |
| Mutants killed or proved equivalent | 30, at most two waived | 28 killed, 1 equivalent, 1 waived | `make mutants` |

Synthesis counts and per-unit paths are in `syn/README.rst`, the proofs in
`dv/formal/README.rst`, the mutation results in `dv/mutants/README.rst` and
the throughput breakdown in `dv/perf/README.rst`. Layout (`make pnr`) is not
built yet.

## Known issues

`doc/known_issues.rst` lists every open issue, missed target and unbuilt
feature with its reason. The main ones are a negative ideal-clock timing
view after synthesis and the missing layout flow.
