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
   ==================== ====== ============================================ =============

The pose unit also takes scr_valid and scr_bank of section 3.1 and raises
the word count of that bank for every word that leaves the screen, markers
included.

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

``ao_motion_regs`` sends the configuration registers of section 10.1 of the
specification to every unit in their register formats, RUN as a level
(reg_run), and RESYNC and POSE_CLEAR as one-cycle pulses (reg_resync,
reg_pose_clear) in the cycle of the CTRL write. The screen takes
reg_ring_count, reg_crystals and reg_resync_length, and the pose unit takes
reg_pose_wait and reg_norm_tol. The registers receive the signals below. The
bit of each counter on the pulse buses is given by the ``AO_SC_``, ``AO_PC_``
and ``AO_FC_`` localparams of ``rtl/include/ao_motion_defs.vh``.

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
   scr_mark_valid       1      a time mark waits (STATUS.WAITING)           screen
   scr_mark_time        48     time of the last accepted mark (MARK_TIME)   screen
   scr_seeded           1      seeded flag of the event stream              screen
   pose_seeded          1      seeded flag of the pose stream               pose
   pose_bank            1      bank in force (STATUS.BANK)                  pose
   pose_in_force        222    time 48, quaternion 4 x 24, translation      pose
                               3 x 26, time in the top bits
   pose_level           4      entries in the pose queue                    pose
   ==================== ====== ============================================ =============

3.9 Configuration inputs of the event path
------------------------------------------

The three event path units take the registers below from
``ao_motion_regs``, in the register formats of section 10.1 of the
specification. Each is constant while a word is in the pipeline, because a
configuration write is refused unless the block is idle.

.. table:: Configuration inputs

   ==================== ====== ===================================== ======================
   Signal               Width  Register                              Units
   ==================== ====== ===================================== ======================
   reg_radius           25     RADIUS                                endpoint, intersect
   reg_fov_radius       25     FOV_RADIUS                            intersect
   reg_crystals         11     CRYSTALS_PER_RING                     rebin
   reg_ring_count       8      RING_COUNT                            endpoint, rebin
   reg_ring_pitch       19     RING_PITCH                            endpoint
   reg_ring_recip       29     RING_PITCH_RECIP                      rebin
   reg_phi0             32     PHI0                                  endpoint, rebin
   reg_angle_step       32     ANGLE_STEP                            endpoint
   reg_tof_bin_width    22     TOF_BIN_WIDTH                         intersect
   reg_tof_bin_recip    29     TOF_BIN_RECIP                         rebin
   reg_tof_limit        9      TOF_LIMIT                             rebin
   ==================== ====== ===================================== ======================

The pose buses of section 3.3 hold element Mij of the matrix at bits
26 (3i + j) and up, and the translation x, y and z at bits 0, 26 and 52 and up.

4 Event Path Units
==================

The endpoint, intersect and rebin units compute section 6 of the
specification exactly, with every product, rounding and saturation in the
order written there. Each unit takes one word a cycle and never stalls. The
valid, marker and MISS bits of each stage are reset, and the datapath
registers are not.

4.1 Arithmetic leaves
---------------------

The leaves below are shared by the three units. Every product is split into
a signed high piece and an unsigned low piece of each operand, so that no
piece product is wider than 17 x 18 bits signed. The pieces are registered
and then summed with an addend in the next stage, and at most nine operands
meet in one sum. The seed tables and the angle table are generated by
``scripts/gen_motion_tables.py`` from the rules of section 6.1 of the
specification.

.. table:: Arithmetic leaves

   ==================== ================================================ =========== ==============
   Module               Function                                         Latency     Used by
   ==================== ================================================ =========== ==============
   ao_motion_mul        sum of one or two products and an addend,        2           all
                        squares in three pieces
   ao_motion_cordic     24 CORDIC iterations, one a stage, in rotation   24          endpoint,
                        or vectoring mode                                            rebin
   ao_motion_recip      recip(a) of section 6.2, RCP seed and two        11          intersect
                        Newton steps of four stages
   ao_motion_sqrt       sqrt(X) of section 6.2, RSQ seed and two         18          intersect
                        Newton steps of six stages
   ao_motion_sat        signed saturation                                0           intersect
   ao_motion_delay      fixed delay of a datapath field                  any         all
   ==================== ================================================ =========== ==============

A Newton step computes y (2^32 - t) as y 2^32 - y t, and y (3 2^30 - t) as
3 2^30 y - y t, so the subtraction joins the sum of the second product. The
square root rounds r = (m y) >> 31 by s = 15 - k as (m y + 2^(30 + s)) >>
(31 + s), which equals rnd(r, s) for every integer m y. For s = 0 the addend
is zero.

4.2 Endpoint unit
-----------------

The endpoint unit does the work below in the stages given. Both crystals
have their own angle, CORDIC and z paths.

.. table:: Endpoint stages

   ========== =====================================================================
   Stage      Work
   ========== =====================================================================
   1 to 2     phi = PHI0 + k ANGLE_STEP, and 2r + 1 - RC in stage 1
   2 to 3     z = ((2r + 1 - RC) RING_PITCH + 1) >> 1
   3 to 26    rotation from x0 = rnd(RADIUS KINV, 26) by the residual of phi after
              its nearest quarter turn
   4 to 6     zB - zA and its square
   27         quarter turn and rnd(., 6) of x and y, bank read
   28         xB - xA and yB - yA, pieces of the 18 products of M A and M B
   29         each product of the transform summed alone, pieces of the squares
   30         rows of M P + (T << 24) rounded at bit 24, and L^2
   ========== =====================================================================

A negated CORDIC coordinate is rounded as (~v + 33) >> 6, so the quarter turn
and the rounding share one adder.

4.3 Intersect unit
------------------

The intersect unit does the work below in the stages given.

.. table:: Intersect stages

   ========== =====================================================================
   Stage      Work
   ========== =====================================================================
   31         S = A' + B' and d = B' - A'
   31 to 48   L = sqrt(L^2)
   32 to 33   a, h, c and cF, each a two-term sum with its rounding constant
   34 to 35   D = h^2 - a c and G = h^2 - a cF
   34 to 44   recip(a)
   36         MISS, and D or zero into the square root
   37 to 54   sqrt(D)
   45 to 47   v = sat(rnd(h y, 7 + p), 30)
   49 to 51   L v rounded at bit 24, then the saturated offset
   55 to 57   w = sat(rnd(s y, 7 + p), 30)
   58         u1 and u2
   59 to 61   P1 and P2, rounded at bit 24 and saturated
   62         output register
   ========== =====================================================================

The rounding constant 2^(6 + p) of v and w joins the product, and a single
arithmetic shift by 7 + p follows. Every event that is not a MISS has p from
20 to 28, because a is at least 2^20 and below 2^29.

4.4 Rebin unit
--------------

The rebin unit does the work below in the stages given.

.. table:: Rebin stages

   ========== =====================================================================
   Stage      Work
   ========== =====================================================================
   63         px << 6 and py << 6, negated with a half turn when px < 0
   63 to 64   Pz RING_PITCH_RECIP + RC 2^43 and offset TOF_BIN_RECIP + 2^43
   65         AXIAL and TOF limits of the rings and the bin
   64 to 87   vectoring, one iteration a stage
   88 to 89   rnd((theta - PHI0) N, 32)
   90         k = N taken as 0, drop class, output word
   ========== =====================================================================

The vectoring z starts at -PHI0, or -PHI0 plus a half turn, rather than at
zero or a half turn. Every update of z is an addition modulo 2^32, so the
CORDIC ends on (theta - PHI0) mod 2^32 and no subtraction stage follows.

4.5 Choices within the specification
------------------------------------

The specification leaves the points below to the design. The unit benches
and the model rely on them as stated.

.. table:: Choices

   ================================ =====================================================
   Point                            Choice
   ================================ =====================================================
   bank release                     end_bank_release is raised for every word in stage
                                    27, marker or event, with end_release_bank the
                                    bank bit it carries
   numbers of a marker              end_a_*, end_b_* and end_length_sq are zero for a
                                    marker, and int_p1_*, int_p2_* and int_offset are
                                    zero for a marker and for a MISS
   MISS of a marker                 int_miss is zero for a marker, and reb_drop of a
                                    marker is AO_MC_DROP_NONE
   word of a dropped event          reb_word of an event with reb_drop other than NONE
                                    holds the computed fields and must not be written
   values fixed per run             x0, 4 RADIUS^2, 4 FOV_RADIUS^2 and -PHI0 come from
                                    register pipelines of at most three stages that run
                                    without a valid bit
   widths past the limits           a keeps 30 bits and P' keeps 29 bits without
                                    saturation, which the pose norm check and the
                                    geometry limits of section 5 bound; a line
                                    across the largest scanner tilted into the
                                    transverse plane under a pose at the norm
                                    tolerance needs the 30th bit of a
   ================================ =====================================================

5 Control Units
===============

The screen, the pose unit, the output unit and the registers hold all the
control state of the block. Their valid bits, pointers, counts and states are
reset, and their data registers are not.

5.1 Screen
----------

The screen has two stages. The first holds the word taken on the input and
makes every check of sections 4.1 and 4.2 of the specification in that cycle,
so the sequence state is updated in order with no forwarding. The second is
stage 0 of the pipeline and issues the accepted word.

.. table:: Screen stages

   ========== =================================================================
   Stage      Work
   ========== =================================================================
   1          CRC-8, kind and code, crystal range, sequence rules, reject
              class, counter pulses, MARK_TIME load of an accepted time mark
   0          accepted word issued, or a time mark held until pose_mark_done
   ========== =================================================================

A time mark in stage 0 raises scr_mark_valid and is issued in the cycle of
pose_mark_done, with the bank in force before the mark. While it waits,
s_axis_event_tready is low and a word already in stage 1 waits there. A mark
that needs no pose costs the stream one cycle.

The screen keeps the issue credit: the number of output FIFO entries that no
word has claimed. A transfer claims one, a word rejected in stage 1 returns
its own at once, and fmt_credit returns the entries of words read from the
FIFO or dropped. s_axis_event_tready is high only while RUN is one, the
credit is above zero, no mark waits and the reset has been released for at
least one cycle. The invariant below holds in every cycle and is asserted by
the block checker.

   credit + words in stages 1 and 0 + words between stage 0 and the FIFO
   write + FIFO entries + fmt_credit = 128

5.2 Pose unit
-------------

A pose is taken at most once in four cycles and only while the queue has room
for it and for every pose in the intake stages, so a pose that passes its
checks always finds a free entry. The decision is made in stage 6 and the
entry is written at the end of stage 7, which puts it in the queue 8 cycles
after the transfer. Each of the ten products of ``ao_motion_pose_matrix``
takes its own copy of its operands, because one component feeds up to seven
multipliers, and is split into a 24 x 13 and a 24 x 12 multiply.

.. table:: Pose intake stages

   ========== =================================================================
   Stage      Work
   ========== =================================================================
   1          word register, CRC-8, kind, operand copies
   2          split products
   3          products joined
   4          pair sums of the norm and of the nine elements, time,
              quaternion and translation copied from the word register
   5          norm, elements rounded to Q1.24
   6          sequence rules, ORDER and NORM checks, counter pulses
   7          accepted pose delayed, queue write at the end of the stage
   ========== =================================================================

The queue is a flop array of 8 entries, each holding the time, quaternion,
translation and matrix of one pose, and the selection reads its head. The
selection runs in the states below.

.. table:: Selection states

   ========== =================================================================
   State      Action
   ========== =================================================================
   IDLE       waits for scr_mark_valid and runs the first selection cycle in
              the cycle it rises
   SCAN       pops a head not later than the mark time into the candidate,
              ends on a later head or once the queue has been empty for
              POSE_WAIT cycles of the selection
   BANK       waits until the other bank counts no word, then writes it with
              the candidate and flips pose_bank
   DONE       raises pose_mark_done for one cycle and loads the pose in force
   ========== =================================================================

A selection that ends with a candidate and an other bank that is already free
writes the bank in its last cycle and goes to DONE directly. Each bank has a
5-bit count of the words in stages 1 to 27, raised by scr_valid and lowered
by end_bank_release. The screen issues no word while a mark waits, so a count
read as zero cannot be raised before the write.

A mark reaches DONE at most POSE_WAIT + P + 28 cycles after scr_mark_valid
rises, with P the number of poses popped for it. The selection takes at most
POSE_WAIT + P + 1 cycles, the last word of the other bank passes stage 27
within 27 cycles of the mark, and DONE follows the bank write.

5.3 Output unit
---------------

The output unit writes each word to the FIFO two cycles after it leaves the
rebin unit, and a dropped event ends in the same stage.

.. table:: Output stages

   ========== =================================================================
   Stage      Work
   ========== =================================================================
   90         drop decision, output sequence count of a written word
   91         CRC-8 over bits 127:8
   92         FIFO write, or drop pulse and credit return
   93         FIFO read issued while the read register is free or taken
   94         word presented on m_axis_event from the RAM read register
   ========== =================================================================

The FIFO is ``ao_ram_1r1w`` of 128 words with a read latency of one. Its read
register holds the word presented on the output until the transfer, and the
next read is issued in the cycle of the transfer, so a stalled output holds
129 words before the input closes. A read and a drop return their entries
through fmt_credit one cycle later. The unit counts the words between stage 0
and stage 92 for fmt_idle.

5.4 Registers
-------------

The registers use ``ao_axil_slave`` with a read latency of one and follow the
counter and latch scheme of the sorter. Counter k of the register map is the
48-bit flop ``u_regs.g_counter[k].count_q`` of ``ao_motion``, which a
testbench can deposit to reach the top of a counter. Every counter adds its amount in one
cycle and saturates, so WORDS_LOST and POSES_LOST add up to 255 at once. irq
is a flop loaded with the next STICKY and IRQ_ENABLE values, so it follows
them without a cycle of delay. The block is idle when scr_idle, pose_idle and
fmt_idle are all high, and each of them is low while a counter pulse of its
unit is still in its register, so the counters balance whenever the block is
idle.

5.5 Control choices
-------------------

The specification leaves the points below to the design, and the block
behaves as stated.

.. table:: Control choices

   ================================ =====================================================
   Point                            Choice
   ================================ =====================================================
   cycles of the pose wait          POSE_WAIT counts the cycles of one selection in
                                    which the queue is empty, summed over the
                                    selection, so a pose that arrives and is popped
                                    does not restart the count
   pose input after the selection   with RUN at zero the pose input closes once the
                                    selection ends, also while the mark still waits
                                    for its bank (section 8.6 of the specification)
   words behind a waiting mark      no word is taken while a mark waits, and one word
                                    taken before the mark was checked waits in stage 1
   counter points                   WORDS_RECEIVED at the transfer, screen classes in
                                    stage 1, MISS, AXIAL and TOF in stage 92,
                                    EVENTS_WRITTEN and MARKERS_WRITTEN at the output
                                    transfer, pose classes in intake stage 6,
                                    POSES_APPLIED and the pose registers when the mark
                                    leaves, POSE_LATE when the selection ends
   bank of a waiting mark           a time mark carries the bank in force before it,
                                    and the words behind it carry the new bank
   ================================ =====================================================
