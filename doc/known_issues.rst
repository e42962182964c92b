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
   1    Suite throughput check at full size is        ``top_throughput_full`` runs 20,000 events of the
        stricter than the target                      throughput set, over which the sweep's 98,319 cycles add
                                                      4.9 cycles an event, against 1.0 over the 100,000 events
                                                      of ``make throughput``. The check therefore fails once the
                                                      event phase passes about 11.1 cycles an event, where the
                                                      target allows about 15.0. The event phase measures 10.04
                                                      cycles an event (``make throughput``), so a slowdown of
                                                      about 10% fails ``make test`` while the target still
                                                      holds. A set long enough to close that gap would take
                                                      several times as long to write and run.
   2    Layout takes the joined netlist, not the flat Layout takes the unit netlists of the equivalence check,
        one                                           each synthesized alone and joined under the glue, so that
                                                      the unit proofs cover it and the routed netlist is proved
                                                      against it (``make equiv``). Optimization stops at every
                                                      unit boundary, so on the release RTL the joined netlist
                                                      holds 6.2% more cells, 7.8% more registers and 4.1% more
                                                      area than the flat one in the recon build, and 5.2%, 6.6%
                                                      and 5.0% more in the sens build. On the RTL of the last
                                                      finished layout the joined recon netlist routed with 169
                                                      ps less setup slack at WC than the flat one (+119.7
                                                      against +288.4 ps) and 2.1 points more utilization. The
                                                      flat netlist of ``make synth-pnr`` is not laid out and not
                                                      proved. The whole setup as one unit found no answer within
                                                      1,800 s, so it is proved as its own units and its glue.
   3    Gate level runs one case a build without      ``make gls`` passed ``top_smoke_4lane`` on the routed
        timing                                        recon netlist of the RTL before the precision rework
                                                      (7,025 checks). No routed netlist of the release RTL or of
                                                      the sens build exists, so on the release RTL the cases ran
                                                      on the joined netlists instead (``sens`` passed with 5,717
                                                      checks; ``top_smoke_4lane`` had not finished when this
                                                      list was written). These are the only cases run at gate
                                                      level, and they run without timing (``-nospecify``). The
                                                      float64 ratio check and counter deposits are not available
                                                      on a flat netlist.
   4    Ideal-clock timing is negative after          By the synthesis tool's ideal-clock view with fan-out
        synthesis                                     wires and no buffering, the worst paths of ``make
                                                      synth-pnr`` are the control state's fan-out to the write
                                                      masks of the 64 accumulator macros (-679 ps, 4,096 pins),
                                                      the setup's length product (-300 ps), the stepper's TOF
                                                      weight product (-292 ps) and the ratio unit's float
                                                      multiply (-149 ps). The tool spends spare time on area
                                                      until its own layout estimate is just met, so these
                                                      figures move by 100 ps or more between runs and serve only
                                                      to rank paths. The routed figures of ``make pnr`` (+120 ps
                                                      at WC) are the measure.
   5    Per-event accuracy needs FLOOR by the rule    The 2^-10 target holds where FLOOR follows the rule of the
                                                      interface specification, section 6.8, which now asks S >=
                                                      4.8 x 10^-4 n x_max, 125 times below the former 0.06 n
                                                      x_max. With factors up to 1.25 the rule stays within the
                                                      largest FLOOR of 16 counts for every image at IMG_FRAC 8
                                                      or more at the pnr size and 10 or more at the full size.
                                                      A coarser image scale, a larger factor or a FLOOR below the
                                                      rule can still let an event above FLOOR miss the target.
                                                      ``top_contrast`` (hot sphere 100 times its background, two
                                                      subsets, FLOOR by the rule) compares 7,695 of 8,000 events
                                                      against float64, worst 7.9 x 10^-6, and clamps 2.8% and
                                                      4.7% of the events of its two subsets. The same case on the
                                                      former formats gives 1.9 x 10^-4 at the same FLOOR, which
                                                      the former rule could not program (249 counts).
   6    Sens build not laid out                       ``make pnr-sens`` lays out the sens build with the
                                                      configuration, constraints and criteria of the recon
                                                      build, on the same die, where its effective utilization at
                                                      floorplan is 42%. Its floorplan placed all 82 macros. Two
                                                      runs on the release RTL were stopped in global placement
                                                      together with those of the recon build, the first because
                                                      the machine was loaded far past its cores (a load of 40 to
                                                      58 on eight), the second, started when the load fell,
                                                      because the load rose again, so neither would have
                                                      finished before the release. Its unit proofs (32 of 32
                                                      proved) and its case on the joined netlist (passed, 5,717
                                                      checks) ran. No routed figure, routed proof or routed
                                                      gate-level run of the sens build exists.
   7    Sens sweep area                               The sens sweep instantiates sixteen reciprocals to keep
                                                      sixteen voxels a cycle, which is large for a sweep that
                                                      runs once per sensitivity image.
   8    Four simultaneous ratio requests are rare     The cover point for all four lanes asking the ratio unit
                                                      in one cycle is reached by ``top_ratio_burst`` with its
                                                      fixed seed only. Records are dispatched about every second
                                                      cycle, so the four forward passes must end in the same
                                                      cycle.
   9    Completion bound is layered                   The completion bound is proved in two layers. The pass
                                                      engines are proved under a bounded full flag taken from
                                                      the arbiter's proved wait bound, and the abstract lane
                                                      then assumes that every image read returns within its
                                                      bound, that a ratio offer is granted within LANES cycles
                                                      and that the ratio result returns after a fixed latency.
                                                      Those three assumptions and the ratio unit's idle flag are
                                                      checked in simulation only.
   10   Mutants not killed                            M60 (exponent of a zero product) and M72 (carry buffer
                                                      read past its depth) are waived, because the faulted value
                                                      is never read. M126 (exponent of a zero normalize result
                                                      set to all ones) survives every test and is listed open.
                                                      Equivalence proofs in ``make formal`` (tasks
                                                      ``fnorm_zero ratio``, ``scale`` and ``sens``) show that
                                                      the ratio unit, with FLOOR above zero as the register
                                                      block keeps it (task ``fnorm_zero floor``), the sens lane
                                                      scale and the sens sweep datapath ignore the exponent of
                                                      every zero result. The LOR setup is not covered, because
                                                      its zero flags mask the exponents 21 to 40 stages later,
                                                      beyond an induction that closes in the time limit.
                                                      ``ao_setup_recip`` has two mutants,
                                                      because it has only two distinct lines that a fault can be
                                                      drawn on.
   11   CI runs a share of the mutants                ``make mutants`` runs the first two rows of every unit (84
                                                      of 151, 18 of them sorter rows) to keep CI short. With
                                                      three jobs on the shared machine it passed in 13 minutes.
                                                      ``make mutants-all`` runs the whole table. One run of it
                                                      on the release RTL over the 121 kernel rows, with four
                                                      jobs on the shared machine, took 27 minutes and passed:
                                                      112 killed, 6 proved equivalent, 2 waived and M126 open.
                                                      The 30 sorter rows give 29 killed and M167 proved
                                                      equivalent, none waived or open. The whole table of 151
                                                      rows holds 141 killed, 7 equivalent, 2 waived and 1 open.
   12   Setup flop count                              The carried fields of the setup now sit in circular
                                                      buffers (5,847 flops against 9,215 for the delay lines),
                                                      but the multiplies cut into pieces added pipeline flops,
                                                      so the setup holds 19,653 flops against 20,152 before.
                                                      The precision rework adds the slope correction, the
                                                      length's Newton step and wider record fields, and the
                                                      setup has not been synthesized since, so its new flop
                                                      count is not known.
   13   Recorded throughput runs outside CI           The figures of the target come from ``make throughput``
                                                      (100,000 events at full size, 19.5 minutes from a clean
                                                      build folder on two build jobs) and ``make
                                                      throughput-pnr`` (10,000 events at the pnr size, 14.7
                                                      minutes on one build job), which CI does not run. ``make
                                                      test`` checks the same target on shorter sets of the same
                                                      stream, ``top_throughput_full`` and
                                                      ``top_throughput_pnr``.
   14   Recon synthesis at the pnr size misses the    ``make synth-pnr`` on the release RTL gives 637,240 cells
        layout estimate                               (568,793 before the precision rework), 129,801 registers
                                                      and 109 macros, and misses the synthesis tool's layout
                                                      estimate of 384 MHz by 16 ps. The latest path is the
                                                      stepper's accumulation of the TOF argument (``stp_arg``,
                                                      45 bits, one add a step in a one-cycle loop), and by the
                                                      ideal-clock view the stepper's weight product ranks next
                                                      (-320 ps). The full size meets the estimate by 41 ps
                                                      (``make synth``) and the sens build at the pnr size by 57
                                                      ps (``make synth-sens-pnr``). The fix is an accumulation
                                                      split into two halves with the carry registered between
                                                      them, which adds a stepper stage. It was not made, and no
                                                      layout of the release RTL exists to show whether the path
                                                      closes after placement (item 15).
   15   Layout of the release RTL not finished        The routed figures and the routed proof are of the RTL of
                                                      commit 33fd192, before the precision rework of the setup
                                                      and stepper and the RAM wrapper's word select. ``make
                                                      pnr`` on the release RTL was started twice and stopped in
                                                      global placement both times, as told under item 6, the
                                                      first time after its placement had run about eight times
                                                      slower than the run of the earlier RTL. On the release RTL
                                                      every unit proof of both builds passed (36 of 36 and 32 of
                                                      32), and the joined sens netlist passed its gate-level
                                                      case, but no routed netlist of it exists. These runs are
                                                      of commit 9b7f6d3. The later change of every kernel module
                                                      to one port style and the VERSION of 1.1 have not been
                                                      through layout, equivalence or gate level.
   16   Sorter flat netlist not proved                Layout takes the sorter's units, each synthesized alone
                                                      and joined (83,346 cells), and ``make equiv-sorter``
                                                      proves every unit and the routed netlist against the
                                                      joined one. The flat netlist of ``make synth-sorter``
                                                      (76,870 cells), whose counts the Synthesis and Timing
                                                      notes give, is not proved: a single proof of it against
                                                      the RTL, on the sorter RTL before the eight-entry group
                                                      buffers, had no answer after 1,577 s of its 3,600 s
                                                      budget and was stopped.
   17   Sorter gate level runs one case without       ``make gls-sorter`` runs ``sorter_smoke`` only, without
        timing                                        timing (``-nospecify``). Counter deposits land in the
                                                      gate-level shell, so ``sorter_counters`` can't pass on a
                                                      netlist.
   18   Motion corrector a exceeds its format at the  At RADIUS 0x1FFFFFF, RING_PITCH 0x7FFFF, RING_COUNT 128
        largest scanner                               and NORM_TOL 0xFFFFFF, the pose of quaternion (1600487,
                                                      0, 3885784, 0) passes the norm check and turns the LOR
                                                      of crystals (0, 0) and (127, 512) into the transverse
                                                      plane, where a is 539,828,547, above the 29 bits of its
                                                      Q21.8 format. The specification keeps a exact and the
                                                      intersection unit keeps 29 bits, so the event is written
                                                      with rings 66 and 61 instead of 64 and 63. The matrix of
                                                      a quaternion with a norm of 1 + 2^-8 stretches by up to
                                                      1 + 2^-7, which the 29 bits do not allow for.
                                                      ``unit_motion_intersect`` and
                                                      ``unit_motion_intersect_s2_xinit`` fail on this point.
   ==== ============================================= ==========================================================
