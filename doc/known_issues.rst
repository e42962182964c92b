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
   1    Ideal-clock timing is negative                Synthesis meets 384 MHz by its own layout estimate (+34 ps
                                                      at the pnr size, +99 ps at full size, ``make synth-pnr``
                                                      and ``make synth``). The more pessimistic ideal-clock view
                                                      with fan-out wires and no repair is at -288 ps (pnr) and
                                                      -439 ps (full). Two rounds of pipelining moved the worst
                                                      path between units without clearing it. The setup's
                                                      slope multiplies and the reciprocal's Newton step are the
                                                      next candidates.
   2    Layout not run                                ``make pnr``, equivalence of the routed netlist and the
                                                      gate-level test from X are not built. The pnr size
                                                      synthesizes to about 530,000 cells, so layout must run
                                                      unit by unit or at a reduced size.
   3    ``ao_setup.v`` exceeds the module size guide  The setup is one module of about 1,100 lines with a block
                                                      width waiver over its datapath, and its 38-stage pipeline
                                                      keeps about 10,000 flops of delay lines because it runs at
                                                      full rate while events arrive every second cycle.
   4    Sens sweep area                               The sens sweep instantiates sixteen reciprocals to keep
                                                      sixteen voxels a cycle, which is large for a sweep that
                                                      runs once per sensitivity image.
   5    First cycle after a background reset          After ``reset_at`` the next script command may be offered
                                                      one cycle late, so an access in the exact first cycle
                                                      after such a reset is not guaranteed. The foreground
                                                      ``reset`` command does offer it in that cycle.
   6    DRAIN is entered by polling                   ``top_control_modes`` reaches DRAIN by polling the state,
                                                      so the host bursts and RUN clear aimed at DRAIN may land
                                                      in the first cycles of SWEEP instead. Both states give
                                                      the same outcome.
   7    Unit testbench differs between simulators     At the formal size ``tb_arbiter`` pushes slightly
                                                      different numbers of entries in the two simulators,
                                                      although both pass. Some testbench step depends on
                                                      evaluation order.
   8    Four simultaneous ratio requests are rare     The cover point for all four lanes asking the ratio
                                                      unit in one cycle is reached by ``top_ratio_burst`` with
                                                      its fixed seed only. Records are dispatched about every
                                                      second cycle, so the four forward passes must end in the
                                                      same cycle, and a variant of the case missed it.
   9    Lane proof is layered                         The lane's slot life is proved unbounded in two layers
                                                      with the stepper arithmetic cut to free values, and the
                                                      whole lane only for 20 cycles. Completion is proved as a
                                                      safety property, so a record that never finishes is not
                                                      reported by the proof. The screen is proved for the
                                                      recon build only.
   10   Mutants resolved outside the suite            M04 (counter saturation value) is waived because a
                                                      counter saturates only after 2^32 events. M34 was shown
                                                      equivalent with Yosys's equivalence commands, because
                                                      eqy could not match the renamed beat address.
   11   Throughput runs outside CI                    ``make throughput`` takes about 15 minutes on 8 cores
                                                      (case writing, a full-size build and the run), so CI
                                                      does not run it. ``make throughput-pnr`` takes about 3.
   ==== ============================================= ==========================================================
