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
                                                      unit boundary, so on the shipped RTL the joined netlist
                                                      holds 6.3% more cells, 7.6% more registers and 3.9% more
                                                      area than the flat one in the recon build, and 5.9%, 6.5%
                                                      and 5.1% more in the sens build. On an earlier RTL (commit
                                                      33fd192) the joined recon netlist routed with 169 ps less
                                                      setup slack at WC than the flat one (+119.7 against +288.4
                                                      ps) and 2.1 points more utilization. The flat netlist of
                                                      ``make synth-pnr`` is not laid out and not proved. The
                                                      whole setup as one unit found no answer within 1,800 s, so
                                                      it is proved as its own units and its glue.
   3    Gate level runs one case a build without      ``make gls`` passed ``top_smoke_4lane`` on the routed
        timing                                        recon netlist (7,025 checks) and ``make gls-sens`` passed
                                                      ``sens`` on the routed sens netlist, both of the shipped
                                                      RTL. These are the only cases run at gate level, and they
                                                      run without timing (``-nospecify``). The float64 ratio
                                                      check and counter deposits are not available on a flat
                                                      netlist.
   4    Ideal-clock timing is negative after          By the synthesis tool's ideal-clock view with fan-out
        synthesis                                     wires and no buffering, the worst paths of ``make
                                                      synth-pnr`` are the control state's fan-out to the write
                                                      masks of the 64 accumulator macros (-673 ps, 4,096 pins),
                                                      the stepper's weight product (-283 ps), the setup's
                                                      start-position product (-264 ps) and the ratio unit's
                                                      float multiply (-92 ps). The tool spends spare time on
                                                      area until its own layout estimate is just met, so these
                                                      figures move by 100 ps or more between runs and serve only
                                                      to rank paths. The routed figures of ``make pnr`` (+131 ps
                                                      at WC) and ``make pnr-sens`` (+154 ps) are the measure.
   5    Per-event accuracy needs FLOOR by the rule    The 2^-10 target holds where FLOOR follows the rule of the
                                                      interface specification, section 6.8, which now asks S >=
                                                      4.8 x 10^-4 n x_max, 125 times below the former 0.06 n
                                                      x_max. With factors up to 1.25 the rule stays within the
                                                      largest FLOOR of 16 counts for every image at IMG_FRAC 8
                                                      or more at the pnr size and 10 or more at the full size. A
                                                      coarser image scale, a larger factor or a FLOOR below the
                                                      rule can still let an event above FLOOR miss the target.
                                                      ``top_contrast`` (hot sphere 100 times its background, two
                                                      subsets, FLOOR by the rule) compares 7,695 of 8,000 events
                                                      against float64, worst 7.9 x 10^-6, and clamps 2.8% and
                                                      4.7% of the events of its two subsets. The same case on
                                                      the former formats gives 1.9 x 10^-4 at the same FLOOR,
                                                      which the former rule could not program (249 counts).
   6    Sens sweep area                               The sens sweep instantiates sixteen reciprocals to keep
                                                      sixteen voxels a cycle, which is large for a sweep that
                                                      runs once per sensitivity image.
   7    Four simultaneous ratio requests are rare     The cover point for all four lanes asking the ratio unit
                                                      in one cycle is reached by ``top_ratio_burst`` with its
                                                      fixed seed only. Records are dispatched about every second
                                                      cycle, so the four forward passes must end in the same
                                                      cycle.
   8    Completion bound is layered                   The completion bound is proved in two layers. The pass
                                                      engines are proved under a bounded full flag taken from
                                                      the arbiter's proved wait bound, and the abstract lane
                                                      then assumes that every image read returns within its
                                                      bound, that a ratio offer is granted within LANES cycles
                                                      and that the ratio result returns after a fixed latency.
                                                      Those three assumptions and the ratio unit's idle flag are
                                                      checked in simulation only.
   9    Mutant rows not killed                        M60 (exponent of a zero product) and M72 (carry buffer
                                                      read past its depth) are waived, because the faulted value
                                                      is never read. A proof of M72 from reset, with every carry
                                                      buffer's write data cut, ended in a time-out after 441 s,
                                                      and M60 has no proof. ``ao_setup_recip`` and
                                                      ``ao_motion_sat`` have two rows each, because they have
                                                      only two distinct lines that a fault can be drawn on.
   10   Setup flop count                              The carried fields of the setup now sit in circular
                                                      buffers (5,847 flops against 9,215 for the delay lines),
                                                      but the multiplies cut into pieces added pipeline flops,
                                                      so the setup holds 19,653 flops against 20,152 before. The
                                                      precision rework adds the slope correction, the length's
                                                      Newton step and wider record fields, and the setup has not
                                                      been synthesized since, so its new flop count is not
                                                      known.
   11   Recorded throughput runs outside CI           The figures of the target come from ``make throughput``
                                                      (100,000 events at full size, 19.5 minutes from a clean
                                                      build folder on two build jobs) and ``make throughput-
                                                      pnr`` (10,000 events at the pnr size, 14.7 minutes on one
                                                      build job), which CI does not run. ``make test`` checks
                                                      the same target on shorter sets of the same stream,
                                                      ``top_throughput_full`` and ``top_throughput_pnr``.
   12   Sorter flat netlist not proved                Layout takes the sorter's units, each synthesized alone
                                                      and joined (83,346 cells), and ``make equiv-sorter``
                                                      proves every unit and the routed netlist against the
                                                      joined one. The flat netlist of ``make synth-sorter``
                                                      (76,870 cells), whose counts the Synthesis and Timing
                                                      notes give, is not proved: a single proof of it against
                                                      the RTL, on the sorter RTL before the eight-entry group
                                                      buffers, had no answer after 1,577 s of its 3,600 s budget
                                                      and was stopped.
   13   Sorter gate level runs one case without       ``make gls-sorter`` runs ``sorter_smoke`` only, without
        timing                                        timing (``-nospecify``). Counter deposits land in the
                                                      gate-level shell, so ``sorter_counters`` can't pass on a
                                                      netlist.
   14   Motion corrector closure not done             The motion corrector is built, specified and tested at its
                                                      top, but has no ``make throughput-motion`` target, no
                                                      layout, routed proof or gate-level run, and no release
                                                      notes of its own. Its throughput is measured in ``make
                                                      test`` by ``motion_throughput`` (0.994 words a cycle on
                                                      20,000 events), and its synthesis was run once on an early
                                                      RTL (``make synth-motion``).
   15   Motion synthesis misses the layout estimate   ``make synth-motion`` misses the synthesis tool's layout
                                                      estimate of 384 MHz by 9 ps (236,150 cells, 53,857
                                                      registers, 2 macros). The latest path is the pose unit's
                                                      48-bit sum of two squared quaternion parts in one stage,
                                                      which the tool builds as a ripple adder while it trades
                                                      spare time for area, and by the ideal-clock view the pose
                                                      matrix products, the intersect's quotient sum and the
                                                      endpoint's transform products rank next. The sum is not
                                                      yet split, and the block has no layout to show whether it
                                                      closes there.
   16   Motion geometry limits rest on reasoning      The widths of a, h, the moved positions and the
                                                      intersection terms were checked against the largest
                                                      scanner under a pose at the norm tolerance only where a
                                                      directed point reaches them. The point in
                                                      ``unit_motion_intersect`` found a 29-bit a too narrow, and
                                                      a is now 30 bits wide. No proof bounds the other terms
                                                      over every legal register setting and pose.
   17   Single-scatter simulation engine not built    The third companion block of the requirements has no
                                                      RTL, specification, model or tests yet.
   18   TOF_WINDOW upper limit is not enforced        The Interface Specification, section 6.3, limits
                                                      TOF_WINDOW to 2^14 / TOF_SCALE voxels, so that the 40-bit
                                                      TOF argument of the record never wraps on a nonempty
                                                      range. The register takes any value of its field, and a
                                                      host that programs a larger window gets wrong TOF weights
                                                      on far lines without a count. A 42-bit argument would
                                                      remove the limit, but it widens the record that the lane
                                                      FIFOs carry.
   19   Two same-cycle meets have no directed case    A SUBSET_NEXT write in the cycle of the end-of-sweep
                                                      advance (the write wins) and a RESYNC write with a word in
                                                      the last screen stage (the word is judged by the old
                                                      state) are stated in the Interface Specification, section
                                                      7.6, from the RTL, and no case lands a request on that
                                                      exact cycle.
   ==== ============================================= ==========================================================
