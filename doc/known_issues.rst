.. ============================================================================
.. known_issues.rst : open issues, missed targets and unbuilt features
.. ============================================================================

==============
Known Issues
==============

1 List
======

Every failing test, missed target, feature not yet built and weakness found
by a probe or by reasoning is listed below with its reason. A test named here
is still in the suite. A listed failing test is reported by the runner as a
known issue and does not fail ``make test``.

.. table:: Known issues

   ==== ============================================= ==========================================================
   No.  Issue                                         Reason and state
   ==== ============================================= ==========================================================
   1    Detailed route of the recon build not         ``make pnr`` took the recon build at the pnr size through
        finished                                      global route with no setup or hold violation at WC and BC
                                                      (best: +303 ps setup and +8 ps hold after global route, 0
                                                      slew, capacitance or fan-out violations). Detailed route
                                                      stalled in every run at 6,000 to 11,000 M4 spacing
                                                      violations beside the pins of register-file macros whose
                                                      edges sat off the M3 and M5 tracks (best: 5,951 after pass
                                                      5). The placement now puts every macro edge at the offset
                                                      that routed clean, but that layout has not been run to its
                                                      end. The routed slack, DRC and antenna figures, the routed
                                                      netlist and the run time of ``make pnr`` therefore do not
                                                      exist.
   2    Equivalence not proved                        ``make eqcheck`` on the flat pnr-size netlist ended
                                                      undecided twice (the reset synchronizer flop found no
                                                      partner in the reference), which counts as a failure.
                                                      Proofs unit by unit have not been run.
   3    Gate level on a routed netlist not run        ``make gls`` runs ``top_smoke_4lane`` from unknown values
                                                      on a netlist. It passed on the synthesized netlists (7,025
                                                      checks) but no routed netlist exists. The float64 ratio
                                                      check and counter deposits are not available at gate
                                                      level.
   4    Synthesis layout estimate misses the clock    On the re-pipelined RTL the layout estimate of ``make
                                                      synth-pnr`` misses 384 MHz by 11 ps (setup clip slope
                                                      product) and that of ``make synth-sens-pnr`` by 20 ps.
                                                      Layout closed setup after global route regardless.
   5    Ideal-clock timing is negative after          By the synthesis tool's ideal-clock view with fan-out
        synthesis                                     wires and no repair, the worst paths at the pnr size are
                                                      in the stepper's TOF weight product (-428 ps), the setup's
                                                      start-position products (-415 ps) and the ratio unit's
                                                      float multiply (-244 ps) (``make synth-pnr``). The tool
                                                      spends spare time on area until its own layout estimate is
                                                      just met, so these figures move by about 100 ps between
                                                      runs and serve only to rank paths. The routed figures of
                                                      ``make pnr`` are the measure.
   6    Per-event accuracy holds under the FLOOR rule The 2^-10 target holds where FLOOR follows the rule of the
        only                                          interface specification, section 6.8. The largest FLOOR is
                                                      16 counts, so the rule can be kept at the pnr size only
                                                      while the largest voxel stays below about 3.7. With the
                                                      reset value of FLOOR, an updated image with a wide spread
                                                      of voxel values gave two of 20,000 events above FLOOR
                                                      whose model forward sums missed 2^-10 against float64 (1.5
                                                      x 10^-3 and 1.2 x 10^-3). ``top_long_random`` therefore
                                                      sets FLOOR by the rule for each subset.
   7    Sens build lane scale multiply                In the sens build, the first stage of ``ao_lane_scale``
                                                      holds a 24 x 17 multiply right behind the record bus, at
                                                      -208 ps by the ideal-clock view of a pnr-size synthesis of
                                                      the sens build. The sens build has not been through
                                                      layout.
   8    Sens sweep area                               The sens sweep instantiates sixteen reciprocals to keep
                                                      sixteen voxels a cycle, which is large for a sweep that
                                                      runs once per sensitivity image.
   9    DRAIN is entered by polling                   ``top_control_modes`` reaches DRAIN by polling the state,
                                                      so the host bursts and RUN clear aimed at DRAIN may land
                                                      in the first cycles of SWEEP instead. Both states give the
                                                      same outcome.
   10   Four simultaneous ratio requests are rare     The cover point for all four lanes asking the ratio unit
                                                      in one cycle is reached by ``top_ratio_burst`` with its
                                                      fixed seed only. Records are dispatched about every second
                                                      cycle, so the four forward passes must end in the same
                                                      cycle.
   11   Completion bound is layered                   The completion bound is proved in two layers. The pass
                                                      engines are proved under a bounded full flag taken from
                                                      the arbiter's proved wait bound, and the abstract lane
                                                      then assumes that every image read returns within its
                                                      bound, that a ratio offer is granted within LANES cycles
                                                      and that the ratio result returns after a fixed latency.
                                                      Those three assumptions and the ratio unit's idle flag are
                                                      checked in simulation only. The stepper, increment and
                                                      forward-sum latencies in the lane harnesses and checker
                                                      are written as numbers, so a longer pipeline there must be
                                                      followed by hand.
   12   Mutants not killed                            M60 (exponent of a zero product) and M72 (carry buffer
                                                      read past its depth) are waived, because the faulted value
                                                      is never read. M76 (ring table rewritten with the value it
                                                      holds), M116 (TOF window half-width one LSB high) and M126
                                                      (exponent of a zero normalize result, read only for a
                                                      FLOOR of zero, which the register limits forbid) survive
                                                      and are listed open. Each needs a proof across units or a
                                                      case built from the model's window arithmetic.
                                                      ``ao_setup_recip`` has two mutants, because it has only
                                                      two distinct lines that a fault can be drawn on.
   13   CI runs a share of the mutants                ``make mutants`` runs the first two rows of every unit (64
                                                      of 116) to keep CI short. ``make mutants-all`` runs the
                                                      whole table. Every row has been run, in batches, after the
                                                      last RTL change to its unit, but the whole table has not
                                                      been run in one go.
   14   Macro models are lenient                      The simulation models of the register-file macros in
                                                      ``dv/macros`` do not corrupt the array on an unknown write
                                                      enable or address, and return the old word for a read and
                                                      a write to one row on one edge, a case the Liberty leaves
                                                      undefined. A design fault of either kind would not be seen
                                                      in simulation.
   15   Register read against a write is checked      The testbench's ``rw`` command accepts either value for a
        loosely                                       read taken after the write's data and before B, although
                                                      the interface specification, section 7.6, gives the
                                                      written value there. The register unit testbench checks
                                                      the exact edge.
   16   Setup flop count                              The carried fields of the setup now sit in circular
                                                      buffers (5,847 flops against 9,215 for the delay lines),
                                                      but the multiplies cut into pieces added pipeline flops,
                                                      so the setup holds 19,653 flops against 20,152 before.
   17   Throughput runs outside CI                    ``make throughput`` takes about 15 minutes on 8 cores
                                                      (case writing, a full-size build and the run), so CI does
                                                      not run it. ``make throughput-pnr`` takes about 3.
   ==== ============================================= ==========================================================
