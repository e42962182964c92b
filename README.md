# Anchoveta-OSEM

Anchoveta-OSEM is a time-of-flight PET list-mode OSEM reconstruction kernel in
Verilog-2005 RTL, with a coincidence sorter and a rigid motion corrector as
companion blocks. Each block is usable alone and has its own top, file list,
specification, register header, model and testbench. They share only the RAM
wrapper, the reset synchronizer, the CRC-8 leaf and the AXI4-Lite front end.

The kernel has four Joseph ray lanes that share sixteen image banks and
sixteen 32-bit accumulator banks through a matching bank arbiter. Every event
word is screened, projected forward and back in fixed point with integer
accumulation, so the image is bit-identical whatever the event order, and a
sensitivity-normalized update is applied at every subset boundary.

The coincidence sorter merges singles from two, four or eight detector streams
into one time-ordered stream, groups them in a non-paralyzable coincidence
window, applies a multiple-coincidence policy and writes prompt coincidences,
with time marks, in the kernel's event word. A delayed window finds the
delayed coincidences that estimate the randoms and writes them on a second
stream.

The motion corrector sits between the coincidence processor and the kernel.
It places both crystals of each event on the detector cylinder, moves them by
the rigid pose in force from an external tracker, intersects the moved line
with the cylinder, re-bins both intersections to crystals and shifts the TOF
bin by the distance the LOR's midpoint moved, one word a cycle. Time marks
select the pose, and every dropped word or pose is counted.

## Block diagrams

The kernel (`ao_recon`, `rtl/recon.f`):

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

The coincidence sorter (`ao_sorter`, `rtl/sorter.f`):

```
 s_axis_single_0 ──► input screen ──┐
 s_axis_single_1 ──► input screen ──┤  merge tree        ┌──► prompt window ──► pair former ──► formatter ──► m_axis_prompt
 s_axis_single_2 ──► input screen ──┤  {time, input} ────┤     groups, marks    policy, TOF      seq, CRC       (128 bit)
 s_axis_single_3 ──► input screen ──┘  order, timeouts   │          │ openers
   (64 bit)          CRC, kind, range,                   │          ▼
                     order, energy                       └──► delayed window ──► pair former ──► formatter ──► m_axis_delayed
                                                              opener queue       partners
 s_axil ──► registers, 48-bit counters, RUN, FLUSH, irq
```

The motion corrector (`ao_motion`, `rtl/motion.f`):

```
 s_axis_event ──► screen ──► endpoint ──────► intersect ──────────► rebin ──────────► format ──► m_axis_event
   (128 bit)      CRC, seq,  CORDIC cylinder   a, h, D, FOV guard,   CORDIC angle,     seq, CRC,   (128 bit)
                  ranges,    positions,        sqrt, 1/a, new        crystal, ring,    output FIFO
                  marks,     M A + T from      endpoints, TOF        TOF bin, drops        │
                  credit ◄── the word's bank   shift L h / a                               │ credit
                    │  ▲        ▲                                                          │
                    ▼  │        │ two pose banks                                           │
 s_axis_pose ──► pose intake: checks, quaternion to matrix, queue, selection at marks ◄────┘
   (256 bit)
 s_axil ──► registers, 48-bit counters, RUN, POSE_CLEAR, irq
```

## Features

Kernel:

* Two builds from one RTL: the recon build, the full kernel, and the sens
  build, which backprojects LORs weighted by their multiplicative factor and
  writes the inverse sensitivity image.
* 128-bit event stream with CRC-8, sequence-gap checking and seven reject
  classes, each with its own counter.
* LOR setup from crystal tables for up to 128 rings of 1,024 crystals,
  dominant-axis choice, corrected Q.40 slopes, Q.32 positions, conservative
  FOV and ±3 sigma TOF window clipping.
* Four lanes, each with forward and backward Joseph steppers, 24-bit bilinear
  fractions, rounded weights and an interpolated Gaussian TOF table.
* Per-lane per-bank queues and iterative request-grant-accept matching on both
  bank sides.
* Expected count with a programmed floor and a table-seeded Newton
  reciprocal.
* 1R1W accumulator banks with same-address forwarding and order-independent
  saturation counting.
* Update sweep at sixteen voxels a cycle with inverse-sensitivity framing
  checks and empty-subset pass-through.
* AXI4-Lite registers and tables, AXI4 image and accumulator access.

Coincidence sorter:

* Two, four or eight 64-bit single streams, each screened for CRC, kind,
  crystal range, time order with resynchronization and energy.
* Merge tree ordered by {time, input index}, so the output never depends on
  the cycle in which a word arrives, with per-input timeouts and late drops.
* Non-paralyzable prompt window with groups of up to MULT_MAX singles and an
  overflow flag, delayed window on the same merged stream, an opener queue
  that stalls and never overwrites.
* Discard, take-every-pair and best-energy policies, geometry checks, TOF bin
  from the time difference and canonical crystal order.
* Prompt and delayed streams in the kernel's event word with their own
  sequence counts and CRC-8, time marks with a 48-bit time.
* 48-bit saturating counters with a high-word latch, RUN, FLUSH and
  COUNTER_CLEAR, interrupts.

Motion corrector:

* The kernel's event word and sequence rules on input and output, with a
  fresh sequence count and CRC-8 on every word written, so link damage is
  never re-encoded.
* 256-bit pose words checked for CRC, format, time order and quaternion norm,
  a pose queue, and selection at each time mark with a bounded wait.
* Two pose banks with per-bank word counts, so no word is moved by a mix of
  two poses.
* Crystal positions and new angles by 24-iteration CORDICs, the line and
  cylinder intersection by table-seeded Newton square roots and reciprocal,
  the FOV guard without a divide, and MISS, AXIAL and TOF drops.
* Credit-based issue into a pipeline that never stalls, with the output
  FIFO behind the RAM wrapper.

The kernel and the sorter are release 1.1, and their VERSION registers read
0x00010001. The motion corrector is built and tested at its top toward
release 1.2 (VERSION 0x00010002), and its closure (throughput measurement
and layout) is still open. The kernel is specified in the
Interface Specification and the Microarchitecture, the sorter in the
Coincidence Sorter Specification and the Coincidence Sorter
Microarchitecture, and the motion corrector in the Motion Corrector
Specification and the Motion Corrector Microarchitecture, all in `doc/`,
beside the Release 1.1 Notes, which list every target with its result.
Software takes the register maps from `sw/ao_osem_regs.h`,
`sw/ao_sorter_regs.h` and `sw/ao_motion_regs.h`.

## Building and testing

The test command, which CI runs, is:

```
make -j$(nproc) --output-sync=target ci
```

`make ci` runs the six targets below side by side, so that one pool of
`-j` job slots serves them all. `make lint` runs Verilator and slang on both
kernel builds, on the sorter at two, four and eight inputs and on the motion
corrector, and `make elab` checks that synthesis finds no latch, loop,
undriven or multiply driven net in any of them. `make test` runs the model's
own tests, the unit testbenches and the top-level cases of the three blocks
in `dv/tests/suite.txt`, with the kernel's accuracy checks, its throughput
check on 20,000 events at full size and 3,000 at the pnr size, the sorter's
throughput cases, and the motion corrector's identity sweep, precision and
throughput cases.
`make formal` runs the SymbiYosys tasks of `dv/formal`, `make mutants` every
row of the mutation table of `dv/mutants`, with each block's counts by
result at the end, and `make coverage` the Verilator coverage runs of the three blocks
against the test plan. Every target also runs alone, and then its runner takes the
job count that it is given (`JOBS`, `FORMAL_JOBS` or `MUTANT_JOBS`, the
number of cores by default). Every target takes its Python from a virtual
environment in `build/venv`, which `make venv` creates with the packages
pinned in `dv/model/requirements.txt`. Where `python3 -m venv` is missing,
Debian's `python3-venv` package provides it, and `.ci/run` installs it.

Under a parallel make, the simulation, coverage and mutant runners and the
formal tasks take their slots from make's job server, so the targets never
run more jobs together than `-j` allows. The longest jobs are started first,
by the run times of the previous run in the same build folder, and else by
the order of the suite and of the proof notes. The cases of the suite are
written once into `build/cases` and shared by the three runners. The
simulator compiles and runs in one call, so simulations share no build. A
coverage build serves every run with its defines and files, and the
Verilator runtime objects are compiled once for all builds. Every job
prints its wall time (each lint, elaboration and model-test step, case,
build, simulation, clean run, mutant row and proof task), every runner ends
with a total line, and `make ci` prints the wall time of each target as it
ends, so the CI log gives the breakdown. The run time of the CI command is
listed in Measured results.

The targets below run outside CI. The run times were measured on a shared
eight-core machine. The synthesis, layout, equivalence and gate-level times
are of the shipped RTL, with no more than two other build jobs beside them,
and the others were mostly taken while the machine was loaded past its
cores.

| Target | Work | Run time |
|---|---|---|
| `make throughput` | kernel throughput at full size, 100,000 events | 21.7 min from a clean build folder beside other jobs |
| `make throughput-pnr` | kernel throughput at the pnr size, 10,000 events | 12.4 min from a clean build folder beside other jobs |
| `make throughput-sorter` | sorter throughput under each policy, 318,000 to 333,000 singles each | 6.0 min from an empty build folder on two build jobs |
| `make synth` | recon build at full size | 3.5 min on two threads, 4.4 GB |
| `make synth-pnr`, `make synth-sens-pnr` | recon and sens builds at the pnr size | 101 s and 70 s on two threads |
| `make synth-sorter` | the whole sorter at its default parameters | 14 s on two threads |
| `make synth-motion` | the whole motion corrector | 1.3 to 2.1 min on two threads |
| `make regress SEEDS=N` | `top_long_random` and `sorter_long_random` on N further seeds from 101 | about 1.5 min a seed |
| `make pnr`, `make pnr-sens` | kernel builds at the pnr size through layout, from their unit netlists joined | 25.6 min (recon) and 15.1 min (sens) on three threads each, side by side |
| `make pnr-sorter` | the sorter through layout, from its unit netlists joined | 2.7 min on four threads |
| `make equiv`, `make equiv-sens`, `make equiv-sorter` | every unit against its RTL, then the routed netlist against the joined netlist | unit proofs 259 s (recon), 211 s (sens) and 51 s (sorter) on two threads; routed proofs 6 s to 31 s |
| `make gls`, `make gls-sens`, `make gls-sorter` | `top_smoke_4lane`, `sens` and `sorter_smoke` on the routed netlists from unknown values | 114 s, 28 s and 2 s |

The gate-level targets take another netlist by `GLS_NETLIST`, and stop at
once when no routed netlist exists. The equivalence targets prove the
netlists that the last layout of their block built.

## Measured results

The kernel's figures are listed below, each with the make target that
measured it.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Recon build throughput at full size, 100,000 events, sweep included | at most 16 cycles an event (the sens build has no target) | 11.076 cycles an event | `make throughput` |
| Recon build throughput at the pnr size, 10,000 events | at most 16 cycles an event | 8.385 cycles an event | `make throughput-pnr` |
| Recon build throughput at full size, 20,000 events, and at the pnr size, 3,000 events | at most 16 cycles an event | 15.007 and 8.680 cycles an event | `make test` (`top_throughput_full`, `top_throughput_pnr`) |
| Forward projection against float64, worst event | 2^-10 (9.8e-4) relative | 2.1e-5 (`top_corners`), FLOOR by the rule of the specification | `make test` |
| Forward projection at 100:1 contrast after one update, worst event | 2^-10 relative | 7.9e-6 over 7,695 events, 2.8% and 4.7% clamped by FLOOR | `make test` (`top_contrast`) |
| Image after one subset against float64, inside the FOV | 0.1% RMS | 0.023% (`top_smoke_4lane`) | `make test` |
| Robustness, 5% of words in every reject class | bit-identical image, exact counters | met | `make test` (`top_rejects_robust`) |
| Synthesis at full size, layout estimate | 384 MHz | +75 ps slack, 1,034,343 cells, 145,780 registers, 9,229 macros | `make synth` |
| Synthesis at the pnr size, recon build, layout estimate | 384 MHz | +35 ps slack, 641,854 cells, 109 macros | `make synth-pnr` |
| Synthesis at the pnr size, sens build, layout estimate | 384 MHz | +37 ps slack, 417,506 cells, 82 macros | `make synth-sens-pnr` |
| Routed setup slack at WC, pnr size | no negative slack at 384 MHz | recon +130.7 ps, sens +153.9 ps, TNS 0 | `make pnr`, `make pnr-sens` |
| Routed hold slack at BC, pnr size | no negative slack | recon +13.4 ps, sens +15.2 ps | `make pnr`, `make pnr-sens` |
| Router DRC, antennas, unrouted nets, ports without a minimum or maximum delay | none | 0, 0, 0, 0 in both builds; recon 752,822 cells at 65.4%, sens 484,957 cells at 44.4% | `make pnr`, `make pnr-sens` |
| Routed netlist equal to the RTL | proved | recon 36 of 36 units, sens 32 of 32, then each routed netlist against its joined netlist | `make equiv`, `make equiv-sens` |
| `top_smoke_4lane` and `sens` on the routed netlists from unknown values | passes | passed, 7,025 and 5,717 checks | `make gls`, `make gls-sens` |
| Mutants killed or proved equivalent | every row, at most two waived | 130 rows: 120 killed, 8 proved equivalent, M60 and M72 waived | `make mutants` |

The coincidence sorter's figures at its default parameters (four inputs,
MULT_MAX 4, OPENER_DEPTH 32) are listed below.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Singles taken a cycle, default energy window, discard / all / energy | at least 0.95 | 1.212 / 1.212 / 1.210 | `make throughput-sorter` |
| Singles taken a cycle, energy window open, discard / all / energy | at least 0.95 | 0.970 / 0.970 / 0.968 | `make throughput-sorter` |
| Outputs and counters against the model | bit for bit | every case of the suite | `make test` |
| Robustness, 5% of single words in every input reject class | outputs equal to the clean stream's, exact counters | met | `make test` (`sorter_robust`) |
| Synthesis, layout estimate | 384 MHz | +2 ps slack, 75,975 cells, 19,143 registers, no macro | `make synth-sorter` |
| Routed setup slack at WC | no negative slack at 384 MHz | +760.6 ps, TNS 0 | `make pnr-sorter` |
| Routed hold slack at BC | no negative slack | +27.4 ps | `make pnr-sorter` |
| Router DRC, antennas, unrouted nets, ports without a minimum or maximum delay | none | 0, 0, 0, 0; 84,286 cells, core 25,566 um2 at 48.7% | `make pnr-sorter` |
| Routed netlist equal to the RTL | proved | 10 of 10 units, then the routed netlist against the joined netlist | `make equiv-sorter` |
| `sorter_smoke` on the routed netlist from unknown values | passes | passed, 4,200 checks | `make gls-sorter` |
| Mutants killed or proved equivalent | every row, at most two waived | 30 rows: 29 killed, 1 proved equivalent | `make mutants` |

The motion corrector's figures at its reset geometry (400 mm radius, 1,024
crystals, 128 rings) are listed below. Its layout, routed proofs and
gate-level run are not done yet (Known Issues).

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Identity: every in-ring pair at 1,024 crystals, ring pairs cycled through 128 x 128, lines within FOV_RADIUS | unchanged, bit for bit | 746,496 of 746,496 events unchanged | `make test` (`motion_identity_sweep`) |
| Precision against float64, 18,000 pairs under 12 random poses up to 15 degrees and 30 mm | equal to the rounded float64 value, or within one where float64 is within 1/256 of a boundary | no failure; worst error 7.4e-5 of a unit, 3.7% of values near a boundary | `make test` (`motion_precision`) |
| Throughput, events with time marks and poses ahead of them, output always ready | at least 0.98 words a cycle | 0.994 (20,040 words in 20,168 cycles) | `make test` (`motion_throughput`) |
| Outputs, counters and registers against the model | bit for bit | every motion case of the suite | `make test` |
| Synthesis, layout estimate | 384 MHz | missed by 9 ps on the pose unit's 48-bit norm sum, 236,150 cells, 53,857 registers, 2 macros | `make synth-motion` |
| Mutants killed or proved equivalent | every row, at most two waived | 38 rows: 33 killed, 5 proved equivalent | `make mutants` |

The CI run gives the figures below for all three blocks together.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Line and branch coverage of the RTL, after listed exclusions | 90% | 100.0% of 2,786 lines (one missed), 99.8% of 1,234 branches | `make coverage` |
| Test plan cover points | all | 219 of 219 | `make coverage` |
| Proofs at the formal sizes | all | 50 of 50 tasks, 32 of the kernel, 13 of the sorter and 5 of the motion corrector | `make formal` |
| CI command on a fresh clone, empty home folder | aim of 30 min | 18 min 31 s on eight cores, passed (lint 16 s, elab 1 s, test 7.8 min with 294 model tests and 135 of 135 suite tests, formal 7.4 min, mutants 15.1 min for all 198 rows, coverage 18.4 min, side by side); about 62 min estimated on two cores from the 7,390 s of job time | `.ci/run` |

The Release 1.1 Notes give the source of every figure, the Synthesis and
Timing notes in `syn/` the counts, paths and layout state of both blocks, and
the notes in `dv/formal`, `dv/mutants` and `dv/perf` the proofs, the mutation
results and the throughput breakdown.

## Known issues

The Known Issues document in `doc/` lists every open issue, missed target
and unbuilt feature with its reason. The kernel and the sorter meet every
target of their plans, with the routed figures of the shipped RTL, apart
from the kernel's mutation rows M60 and M72, which are waived. The main open items belong to the motion corrector: its
closure (a throughput target of its own, layout, routed proofs and gate
level) is not done, and its early synthesis misses the layout estimate by
9 ps. The flat synthesis netlists are not proved, because layout
takes the units joined, which are. The single-scatter simulation engine, the
third companion block, is not built yet.

## Tools

The tools behind each make target, with their versions and the steps they
run, are listed in `tools/README.rst`, and every command of those tools is
kept in `tools/`.
