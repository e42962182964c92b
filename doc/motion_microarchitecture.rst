.. ============================================================================
.. motion_microarchitecture.rst : units and boundaries of the motion corrector
.. ============================================================================

===================================================
Anchoveta-OSEM Motion Corrector Microarchitecture
===================================================

1 Units
=======

The motion corrector is built from the units below, each in its own file and
wired by the top ``ao_motion`` (file list ``rtl/motion.f``). It shares the
reset synchronizer, the RAM wrapper and the CRC-8 function with the kernel and
uses nothing else of it. The arithmetic leaves (CORDIC, square root and
reciprocal) are modules of their own under the unit that uses them.

.. table:: Units

   ====================== ================================================= ===================
   Module                 Job                                               Rate
   ====================== ================================================= ===================
   ao_motion_screen       CRC-8, sequence rules, format and crystal range,  one word a cycle
                          markers, pose request at each time mark, credit
   ao_motion_pose         pose checks, quaternion to matrix, pose queue,    one pose in four
                          selection at marks, the two pose banks            cycles
   ao_motion_endpoint     crystal positions, L^2, rigid transform           one event a cycle
   ao_motion_intersect    a, h, c, D, FOV guard, square root, reciprocal,   one event a cycle
                          new endpoints, TOF offset
   ao_motion_rebin        angle, in-ring index, ring, TOF bin, drops        one event a cycle
   ao_motion_format       sequence count, CRC-8, output FIFO, output        one word a cycle
   ao_motion_regs         AXI4-Lite registers, counters, run control        one access at a time
   ====================== ================================================= ===================

Every number format, rounding and iteration count is fixed by section 6 of
the Motion Corrector Interface Specification. The widths, fraction counts,
latencies and field positions named below are the localparams of
``rtl/include/ao_motion_defs.vh``.

2 Pipeline
==========

Stage 0 is the cycle in which a word leaves the screen. Every word that the
screen accepts, marker or event, takes one slot of the pipeline and moves one
stage a cycle. No stage ever stalls, so the latencies below are exact. A
marker does no arithmetic and its valid bit and word ride beside the events.
A dropped event becomes a bubble in ``ao_motion_format`` and returns its
credit there.

.. table:: Unit latencies

   ==================== ======================== ============= ===========
   Unit                 Localparam               Cycles        Output at
   ==================== ======================== ============= ===========
   screen               AO_MC_SCREEN_LATENCY     2             stage 0
   endpoint             AO_MC_ENDPOINT_LATENCY   30            stage 30
   intersect            AO_MC_INTERSECT_LATENCY  32            stage 62
   rebin                AO_MC_REBIN_LATENCY      28            stage 90
   format, FIFO write   AO_MC_FORMAT_LATENCY     2             stage 92
   FIFO write to valid  AO_MC_FIFO_LATENCY       2             stage 94
   ==================== ======================== ============= ===========

The latency from an input transfer to the output valid of the same word, with
the FIFO empty and the output ready, is AO_MC_LATENCY = 96 cycles. The
endpoint unit reads the pose bank named by the word in stage
AO_MC_BANK_READ_STAGE = 27, so the per-bank word counts of the pose unit run
from stage 0 to that stage.

The output FIFO holds AO_MC_FIFO_DEPTH = 128 words in ``ao_ram_1r1w``. The
screen issues a word only while the free entries exceed the words in flight
between stage 0 and the FIFO write, counted with AO_MC_CREDIT_LATENCY = 2
cycles of return delay. The depth must be at least AO_MC_FIFO_MIN_DEPTH = 96
so that credit never limits the rate.

3 Unit Boundaries
=================

The signals that cross each unit boundary are listed below. A stage given as
a number is the pipeline stage of section 2 in which the signal is valid.
Formats are written Qm.f with m integer bits and f fraction bits, signed or
unsigned as stated, in millimetres unless given otherwise.

3.1 Screen to endpoint
----------------------

.. table:: ao_motion_screen to ao_motion_endpoint

   ==================== ====== ============================================ =======
   Signal               Width  Format                                       Stage
   ==================== ====== ============================================ =======
   scr_valid            1      a word leaves the screen                     0
   scr_marker           1      the word is a marker                         0
   scr_bank             1      pose bank in force for the word              0
   scr_word             112    bits 127:16 of the accepted word             0
   ==================== ====== ============================================ =======

3.2 Screen and pose unit
------------------------

.. table:: ao_motion_screen and ao_motion_pose

   ==================== ====== ============================================ =============
   Signal               Width  Format                                       Direction
   ==================== ====== ============================================ =============
   scr_mark_valid       1      a time mark waits at the screen              to pose
   scr_mark_time        48     time of the waiting mark                     to pose
   pose_mark_done       1      the mark may leave, for one cycle            to screen
   pose_bank            1      bank in force for the words behind the mark  to screen
   scr_issue_bank       1      bank of the word leaving the screen          to pose
   scr_issue            1      a word leaves the screen (count raise)       to pose
   ==================== ====== ============================================ =============

3.3 Pose unit to endpoint
-------------------------

Both banks are registers of the pose unit. The endpoint unit selects the bank
that each word names.

.. table:: ao_motion_pose to ao_motion_endpoint

   ==================== ====== ============================================ =======
   Signal               Width  Format                                       Stage
   ==================== ====== ============================================ =======
   pose_matrix_0        234    nine elements, row major, signed Q1.24       27
   pose_matrix_1        234    the same for bank 1                          27
   pose_trans_0         78     x, y, z, signed Q9.16                        27
   pose_trans_1         78     the same for bank 1                          27
   end_bank_release     1      a word of bank end_release_bank has passed   27
                               the bank read stage
   end_release_bank     1      bank of that word                            27
   ==================== ====== ============================================ =======

3.4 Endpoint to intersect
-------------------------

.. table:: ao_motion_endpoint to ao_motion_intersect

   ==================== ====== ============================================ =======
   Signal               Width  Format                                       Stage
   ==================== ====== ============================================ =======
   end_valid            1                                                   30
   end_marker           1                                                   30
   end_word             112    bits 127:16 of the word                      30
   end_a_x, y, z        29     A' = M A + T, signed Q12.16                  30
   end_b_x, y, z        29     B' = M B + T, signed Q12.16                  30
   end_length_sq        53     L^2 of the unmoved pair, unsigned Q21.32     30
   ==================== ====== ============================================ =======

3.5 Intersect to rebin
----------------------

.. table:: ao_motion_intersect to ao_motion_rebin

   ==================== ====== ============================================ =======
   Signal               Width  Format                                       Stage
   ==================== ====== ============================================ =======
   int_valid            1                                                   62
   int_marker           1                                                   62
   int_miss             1      MISS drop decided                            62
   int_word             112    bits 127:16 of the word                      62
   int_p1_x, y, z       29     P1, signed Q12.16, saturated                 62
   int_p2_x, y, z       29     P2, signed Q12.16, saturated                 62
   int_offset           32     s', signed Q15.16, saturated                 62
   ==================== ====== ============================================ =======

3.6 Rebin to format
-------------------

.. table:: ao_motion_rebin to ao_motion_format

   ==================== ====== ============================================ =======
   Signal               Width  Format                                       Stage
   ==================== ====== ============================================ =======
   reb_valid            1                                                   90
   reb_marker           1                                                   90
   reb_drop             2      AO_MC_DROP_NONE, MISS, AXIAL or TOF          90
   reb_word             112    bits 127:16, with the new crystal pair and   90
                               TOF bin of an event in place
   ==================== ====== ============================================ =======

3.7 Format to screen
--------------------

.. table:: ao_motion_format to ao_motion_screen

   ==================== ====== ============================================ =============
   Signal               Width  Format                                       Direction
   ==================== ====== ============================================ =============
   fmt_credit           2      entries returned this cycle (a read and a    to screen
                               drop can meet)
   ==================== ====== ============================================ =============

3.8 Registers
-------------

``ao_motion_regs`` sends the configuration registers of section 9 of the
specification to every unit in their register formats, and RUN, RESYNC and
POSE_CLEAR as levels and one-cycle pulses. It receives one pulse a cycle for
each counter of section 10, the STICKY set pulses, the STATUS fields and the
pose in force, listed below.

.. table:: Units to ao_motion_regs

   ==================== ====== ============================================ =============
   Signal               Width  Format                                       From
   ==================== ====== ============================================ =============
   scr_count            15     pulses of counters 0, 3 to 6, 11 and 12,     screen
                               and WORDS_LOST as an 8-bit amount
   pose_count           16     pulses of counters 13 to 18, 20 and 21, and  pose
                               POSES_LOST as an 8-bit amount
   fmt_count            5      pulses of counters 1, 2, 7, 8 and 9          format
   scr_idle             1      nothing in the screen                        screen
   pose_idle            1      no mark waits, intake pipeline empty         pose
   fmt_idle             1      nothing between stage 0 and the output       format
   pose_in_force        222    time 48, quaternion 4 x 24, translation      pose
                               3 x 26
   pose_level           4      entries in the pose queue                    pose
   ==================== ====== ============================================ =============
