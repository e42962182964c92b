.. ============================================================================
.. design_review.rst : review findings and the tests that cover them
.. ============================================================================

=====================
Design Review Record
=====================

1 Findings
==========

The plan was reviewed before design by reviewers who worked concrete cases
through it, and a second review of the plan and the requirements added cases
R1 to R5. Cases 15 and 16 are faults of the plan that were found after
release and fixed in the specification and the RTL. Each finding below gives the failing case, its severity, the fix in
the design and the test or run that covers it. A test name refers to a line
of ``dv/tests/suite.txt`` unless another make target is named.

.. table:: Review findings

   ===== ============================================ ======== ============================================== ===============================
   No.   Failing case                                 Severity Fix                                            Covered by
   ===== ============================================ ======== ============================================== ===============================
   1     A marker leaves setup while later events     high     The screen is the barrier and stops at a       top_smoke_4lane (marker behind
         are still inside, DRAIN holds dispatch and            marker or a RUN clear. Dispatch runs until     a continuous stream, all lanes
         waits for setup, and nothing moves.                   the marker reaches it.                         busy), top_control_modes (RUN
                                                                                                              clear in DRAIN and SWEEP)
   2     Late returns of one event and early returns  medium   One forward sum and read count per slot, and   top_smoke_4lane, top_shuffle
         of the next land in one forward sum.                  every return carries its slot tag.             (hot region), lane checker
   3     Increments land before CLEAR reaches their   high     CLEAR is a state of its own, RUN waits for it, top_control_modes (CLEAR_ACC
         word, and host writes meet the clear.                 and host memory access is refused outside      and RUN back to back, host
                                                               IDLE.                                          bursts in CLEAR)
   4     A marker with a small payload fails the      medium   Markers are checked for CRC, sequence and      top_markers
         near-pair check and no sweep runs.                    format only.
   5     The saturation count depends on event        low      Count voxels that reach all-ones, not          top_saturate, unit_rmw_lat1,
         order.                                                saturating adds.                               unit_rmw_lat2, make formal
   6     RUN arrives mid-burst, or an SLVERR ends a   medium   RUN and CLEAR wait for the burst to close, and top_control_modes (RUN and
         burst early.                                          errors keep the full burst length.             CLEAR in open bursts, SLVERR
                                                                                                              in every state)
   7     An all-zero word passes the CRC and moves    high     CRC initial value all-ones, resynchronization  top_rejects, top_rejects_robust
         the sequence count far ahead.                         only on a run of consecutive stale counts.
   8     An early tlast hangs the sweep, a late one   high     Early tlast ends input, the sweep never waits  top_framing
         shifts every later sweep.                             for a missing beat, errors are counted.
   9     An empty subset zeroes the image for good.   medium   Pass-through when the accumulator was never    top_markers (back-to-back
                                                               written (see R4).                              markers, all-gated subset)
   10    Two matching iterations may not close at     high     One lane port per bank class, a 4-way accept;  make synth-pnr, make synth
         384 MHz.                                              one iteration is the fallback.
   11    Bank RAMs must be 1R1W macros with a stated  medium   Register-file macros, read latency 1 at the    make synth, unit_rmw_lat1,
         latency.                                              pnr size and 2 at full size.                   unit_rmw_lat2
   12    The sweep left out of the measured rate.     medium   Measure from the first event to the last       make throughput
                                                               sweep beat.
   13    Three slots let the forward stepper idle.    low      Four slots per lane.                           make throughput (stepper idle
                                                                                                              cycles per lane)
   14    A tangent TOF slope fails 2^-10 near the     low      Chord between entries, formed from two reads   model-test accuracy tests,
         window edge.                                          of 24-bit values.                              top_corners
   R1    A corrupted subset-end marker doubles the    high     Each marker's index is checked against         top_markers
         image and shifts every later frame.                   SUBSET_NEXT. A mismatch drains, clears the
                                                               accumulator, keeps the image and stops in
                                                               IDLE with a sticky error.
   R2    A missing tlast on a full frame hangs the    high     The sweep always ends at the last voxel. A     top_framing
         sweep.                                                framing error stops in IDLE, and FLUSH drops
                                                               the stream to the next tlast.
   R3    12-bit fractions and 16-bit corner weights   medium   16-bit fractions, 24-bit slopes and            model-test accuracy tests,
         miss 2^-10 when activity lies at a plane              positions, 24-bit TOF values and weights.      top_corners
         edge or in the TOF tail.
   R4    The empty-subset test counts events that     medium   ACC_DIRTY, set by any nonzero accumulator      top_dirty_flag, top_markers
         add nothing, so the image can be wiped.               write and cleared by a sweep or CLEAR, decides
                                                               the pass-through.
   R5    CLEAR_ACC and RUN pending together have no   medium   CLEAR_ACC always goes first and RUN waits for  top_control_modes (one write
         stated order.                                         CLEAR to end.                                  with both bits)
   15    At the full size, a LOR from a crystal at x  high     The clip distance saturates at 2^12 voxels,    top_clip_far,
         = -900 voxels to one at x = 1,500 gets                beyond the far side of the image from any      top_sens_clip_far, model-test
         increments on planes 0 to 124 only, and from          table coordinate, and the crossings are two    clip tests
         -1,100 it is counted as EMPTY_RANGE, because          bits wider than a coordinate.
         the clip distance saturated at 1,024 voxels.
   16    A midpoint far outside the image with        medium   TOF_WINDOW is limited to 2^14 / TOF_SCALE      top_tof_window_limit,
         TOF_WINDOW x TOF_SCALE near 2^24 wraps the            voxels, 128 times the 3-sigma setting, so the  model-test TOF limit tests
         40-bit TOF argument, so a stepped plane far           argument never wraps on a nonempty range.
         from the TOF center gets the center's
         weight.
   ===== ============================================ ======== ============================================== ===============================

2 Coincidence Sorter
====================

The sorter plan was reviewed by one reviewer who read the requirements and
the plan only. Each finding was checked against the plan and fixed there
before design. The table gives each finding with the test or proof that now
covers it. S6 is a fault of the plan that was found after release. A proof is named as ``make formal`` with its task.

.. table:: Sorter review findings

   ===== ============================================ ======== ============================================== ===============================
   No.   Failing case                                 Severity Fix                                            Covered by
   ===== ============================================ ======== ============================================== ===============================
   S1    Input 0 sends a time word at t = 1000 and a  high     Every node orders by {time, input index}. The  sorter_equal_times (equal
         single at 1000 one cycle later, while input           higher-index side passes an empty lower-index  times in one cycle and in
         1's single at 1000 passes the empty side              side only when strictly earlier.               different cycles),
         first and opens the group. The opener and                                                            unit_sorter_merge_node_*,
         the delayed pairs then depend on link                                                                make formal (sorter_merge
         timing.                                                                                              order)
   S2    DELAY = 6 x WINDOW with eight opener         high     A full queue stalls the prompt window, and the sorter_delay_limits,
         entries and one opener every WINDOW + 1: the          stall ends because the newest opener has       sorter_delay_limits_depth8
         delayed window lags by its FIFO and any               already entered the delayed FIFO. WINDOW <     (DELAY at both limits, delayed
         output stall, the queue overflows and                 DELAY <= (OPENER_DEPTH - 2) x WINDOW.          output stalled), make formal
         openers are overwritten. DELAY below WINDOW                                                          (sorter_delayed queue)
         puts true partners into delayed pairs.
   S3    Node timeouts fire on a RUN pause and drop   high     Timeouts belong to inputs and count only while sorter_run_pause,
         healthy singles as late, and with four                RUN is one and a node waits on the input. A    sorter_dead_input,
         inputs a root and a leaf time out together.           quiet input is later than any element, and     sorter_dead_input2, make formal
         Drops depend on FIFO occupancy and cannot be          late drops happen at the leaf.                 (sorter_merge nolate)
         charged to an input.
   S4    Under the energy policy a delayed group of   medium   The delayed policy is stated on partners.      sorter_energy_delayed,
         an opener and two partners gives no pair or           Every delayed pair contains the opener.        unit_sorter_pair_delayed
         (opener, s1), depending on the order of the
         rules.
   S5    At 150 million singles a second a 32-bit     medium   48-bit counters with the high word latched on  sorter_counters (latch read,
         counter saturates within a minute, and a              a low-word read. COUNTER_CLEAR only while RUN  deposit near saturation),
         COUNTER_CLEAR in mid-run breaks the counter           is zero and the block is empty.                sorter_registers (clear while
         balance.                                                                                             busy refused)
   S6    Input 0 takes five singles while inputs 1 to high     Under FLUSH each input that holds nothing is   sorter_flush_ahead,
         3 stay silent, then RUN is cleared and FLUSH          taken as quiet on its own, and END waits for   sorter_flush_ahead_early, make
         written. Input 0 never empties because the            every input and the tree.                      formal (sorter_merge)
         nodes wait on the silent inputs, which were
         taken as quiet only once every input was
         idle, so FLUSH never ends.
   ===== ============================================ ======== ============================================== ===============================

3 Motion Corrector
==================

The motion corrector plan was reviewed by one reviewer who read the
requirements, the plan and the kernel's word and screen rules. Each finding
below was checked against the plan and fixed there before the specification
was written.

.. table:: Motion corrector review findings

   ===== ============================================ ======== ============================================== ===============================
   No.   Failing case                                 Severity Fix                                            Covered by
   ===== ============================================ ======== ============================================== ===============================
   MC1   POSE_DEPTH = 4 and the tracker ahead with    high     While a mark waits, poses up to its time are   motion_full_queue (full queue,
         poses at 100 to 600. Poses 100 to 400 fill            popped one by one as they reach the head,      five poses held at the port),
         the queue and hold 500 and 600 at the port.           keeping the newest as the candidate, so the    motion_marks (14 poses offered
         A mark at 550 waits for a pose that can't             queue drains. The candidate is applied only    to a queue of 8), make formal
         enter, times out and applies 400 where 500            when the mark leaves.                          (motion mark wait bound)
         was due.
   MC2   After an idle gap, an event is issued on     high     A count per bank of the words between the      motion_marks (two marks back to
         bank 0 and is still ahead of the transform            screen and the bank read stage. A mark waits   back after an idle gap with an
         stages when two marks follow that flip to             until the other bank's count is zero.          event just ahead), make formal
         bank 1 and back to bank 0. The second mark                                                           (motion bank ownership)
         writes bank 0 and the event is moved by the
         new pose.
   MC3   A chord of two crystals in one ring, moved   high     A moved line must pass within FOV_RADIUS of    motion_edges (lines within 2 mm
         to a few nanometres inside the cylinder: the          the axis, tested without a divide, or it is    of FOV_RADIUS, lines missing
         float and fixed-point paths disagree on the           dropped as MISS. FOV_RADIUS is bounded by      the cylinder), motion_precision,
         drop, and near tangency no format meets the           the specification so that the formats meet     unit_motion_intersect
         precision target.                                     the target.
   MC4   Crystals (ring 30, index 10) and (ring 90,   medium   The sentence that dropped equal in-ring        motion_edges (equal in-ring
         index 10) tilted 15 degrees about x form a            indices is gone. The test on the moved line    indices under a 15 degree tilt)
         valid moved LOR, while the plan said equal            decides.
         in-ring indices are always a MISS.
   MC5   A mark waits for a pose and the host clears  medium   RUN = 0 closes the event input at once and     motion_marks (RUN cleared while
         RUN. Both inputs close, the pose that would           the pose input only once no mark waits.        a mark waits), motion_run_pause
         end the wait is refused, and after POSE_WAIT
         the mark applies an older pose.
   ===== ============================================ ======== ============================================== ===============================

Two budget remarks were folded in without a finding: the output FIFO's depth
counts its own write-to-read latency, and two CORDIC iterations in one stage
leave almost no margin at 384 MHz, so the CORDICs take one iteration a stage.
