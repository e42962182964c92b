.. ============================================================================
.. motion_interface.rst : ports, words, numerics and registers of the motion corrector
.. ============================================================================

===============================================
Anchoveta-OSEM Motion Corrector Specification
===============================================

1 Overview
==========

The motion corrector sits in the event stream between the coincidence
processor and the kernel and corrects each event for rigid motion of the
patient measured by an external tracker. For every event it places the two
crystals of the LOR on the detector cylinder, moves both endpoints by the
rigid transform in force, intersects the moved line with the cylinder,
re-bins the two intersection points to the nearest crystals and shifts the
TOF bin by the distance that the midpoint of the LOR moved along the line.
The event leaves with its new crystal pair and TOF bin and its other fields
unchanged. Markers pass in order. A time mark selects the pose in force for
the words behind it from a second input stream of time-stamped poses.

Every word read is checked, and every dropped word or event is counted. A
corrupted word is never re-encoded with a fresh CRC. The output words, their
order and every counter are a function of the two input streams and the
registers, with the two exceptions of section 7.3 (the pose wait) and section
10.2 (counter reads beside increments).

The block has one clock (aclk, 384 MHz) and one active-low asynchronous reset
(aresetn). The top module is ``ao_motion`` and has no parameters. Its fixed
sizes are listed below.

.. table:: Fixed sizes

   ==================== ======= ===================================================
   Size                 Value   Meaning
   ==================== ======= ===================================================
   CRYSTALS_PER_RING    1024    largest number of crystals in a ring
   RING_COUNT           128     largest number of rings
   POSE_DEPTH           8       entries of the pose queue
   FIFO_DEPTH           128     entries of the output FIFO
   LATENCY              96      cycles from an input transfer to output valid
   ==================== ======= ===================================================

2 Ports
=======

The ports are listed below. Every stream is AXI4-Stream with tdata, tvalid and
tready only.

.. table:: Ports

   ======================== ===== ======= ==============================================
   Port                     Dir   Width   Meaning
   ======================== ===== ======= ==============================================
   aclk                     in    1       clock, 384 MHz
   aresetn                  in    1       asynchronous reset, active low
   s_axis_event_tdata       in    128     event and marker words, the kernel's
   s_axis_event_tvalid      in    1
   s_axis_event_tready      out   1
   s_axis_pose_tdata        in    256     pose words (section 3.3)
   s_axis_pose_tvalid       in    1
   s_axis_pose_tready       out   1
   m_axis_event_tdata       out   128     corrected events and markers
   m_axis_event_tvalid      out   1
   m_axis_event_tready      in    1
   s_axil_*                 \-    32 data AXI4-Lite slave, 12-bit address, no prot signals
   irq                      out   1       level, any enabled STICKY bit set
   ======================== ===== ======= ==============================================

2.1 Reset
---------

aresetn is released through ``ao_reset_sync``, so the block leaves reset on
the second rising edge of aclk after aresetn rises. While the synchronized
reset is asserted, and in the first cycle after it is released,
s_axis_event_tready, s_axis_pose_tready, m_axis_event_tvalid and the
AXI4-Lite awready, wready and arready are low, so no port takes a transfer
while the logic behind it is in reset or in the first cycle after it. A
transfer offered in that cycle is taken in a later cycle. The partners of each
port are reset with the block, or hold their own valid and ready on that port
low from before aresetn is asserted until the block has left reset.

A reset ends every wait, empties the pipeline, the output FIFO and the pose
queue, returns both pose banks to the identity, clears every counter and
register to its reset value, sets the output sequence count to zero and
clears the seeded flags of both input streams. Words in flight are lost and
not counted.

2.2 Stream conventions
----------------------

A transfer takes place on an edge where tvalid and tready are both high. The
output holds tvalid and tdata until the transfer. A stalled output never
drops a word. It fills the output FIFO and then holds s_axis_event_tready low.

3 Words
=======

3.1 Event and marker words
--------------------------

The event and marker words are those of the Anchoveta-OSEM Interface
Specification (section 4), with the same fields, CRC-8 and TOF sign (positive
towards crystal B). The block uses the fields below.

.. table:: Fields used

   ======== ========== =========================================================
   Bits     Field      Use
   ======== ========== =========================================================
   127:126  kind       00 event, 01 marker, 10 and 11 rejected as FORMAT
   125:122  code       of a marker: 0 subset end, 1 time mark, 2 to 15 FORMAT
   125:119  ring A     replaced by the new ring of crystal A
   118:109  index A    replaced by the new in-ring index of crystal A
   108:102  ring B     replaced by the new ring of crystal B
   101:92   index B    replaced by the new in-ring index of crystal B
   91:82    tof        replaced by the new signed TOF bin
   63:16    time       of a time mark, 48 bits
   15:8     seq        checked on input, replaced on output
   7:0      crc        checked on input, replaced on output
   ======== ========== =========================================================

3.2 Output words
----------------

An output event keeps bits 81:16 of its input word (MULT, ADD, GATE and the
reserved bits) and its crystal order: the new crystal A is the re-binned
endpoint of the old crystal A. A marker leaves with bits 127:16 unchanged.
Every output word carries the sequence count of the output stream and a CRC-8
computed over its bits 127:8 by the kernel's rule. The sequence count is zero
after reset, goes into the word written and then advances by one (modulo 256)
with every word written.

The attenuation part of MULT belongs to the LOR before the move. A later
stage or the host must account for the attenuation along the moved LOR.

3.3 Pose word
-------------

A pose word holds one rigid transform and the time from which it holds. The
transform maps scanner coordinates of a measured LOR into the reference frame,
so the tracker software sends the inverse of the measured head pose. It has
the fields below.

.. table:: Pose word

   ======== ========== =========================================================
   Bits     Field      Meaning
   ======== ========== =========================================================
   255:254  kind       00 pose, 01 to 11 reserved
   253:238  reserved   ignored
   237:214  w          quaternion w, signed Q1.22
   213:190  x          quaternion x, signed Q1.22
   189:166  y          quaternion y, signed Q1.22
   165:142  z          quaternion z, signed Q1.22
   141:116  tx         translation x, signed Q9.16 mm
   115:90   ty         translation y, signed Q9.16 mm
   89:64    tz         translation z, signed Q9.16 mm
   63:16    time       48-bit time from which the pose holds
   15:8     seq        sequence count of the pose stream
   7:0      crc        CRC-8 over bits 255:8
   ======== ========== =========================================================

The CRC-8 is the kernel's (polynomial 0x07, initial value 0xFF, no final
inversion, most significant bit first, no reflection), computed over bits
255:8. The translation covers -512 mm to 512 mm in steps of 2^-16 mm. The time
is in the time base of the time marks. Two times t1 and t2 compare by their
difference (t1 - t2) modulo 2^48 read as a signed 48-bit number, so t1 is
later than t2 when that number is above zero.

4 Event Screen
==============

The screen takes at most one word a cycle, only while CTRL.RUN is one, the
output FIFO has room (section 8.1) and no time mark waits (section 7.3).
Every word taken increments WORDS_RECEIVED.

4.1 Sequence rules
------------------

The screen applies the sequence rules of the Anchoveta-OSEM Interface
Specification (section 5.1) to the event stream: the CRC check first, the
expected count E with its seeded flag, the gap count into WORDS_LOST, stale
runs, and resynchronization once a stale run would exceed RESYNC_LENGTH,
which increments RESYNCS.

4.2 Reject classes
------------------

A word that is not rejected by the sequence rules is checked in the order of
the table and rejected by the first class that applies. Markers are checked
for classes 1 to 3 only. A rejected word is counted in its class and changes
nothing else.

.. table:: Reject classes

   ========= ============= ==============================================================
   Priority  Class         Condition
   ========= ============= ==============================================================
   1         CRC           CRC-8 mismatch
   2         STALE         stale sequence count
   3         FORMAT        kind 10 or 11, or a marker with a code from 2 to 15
   4         CRYSTAL       ring A or ring B at or above RING_COUNT, or index A or index B
                           at or above CRYSTALS_PER_RING
   ========= ============= ==============================================================

4.3 Accepted words
------------------

Every accepted word enters the pipeline in order. A time mark increments
TIME_MARKS, loads MARK_TIME with its time and first waits at the screen for
the pose selection of section 7.3. Events and subset-end markers go on at
once. Each word carries the pose bank in force when it leaves the screen.

Each accepted event ends in exactly one of the outcomes below, checked in
this order once the arithmetic of section 6 is done.

.. table:: Event outcomes

   ========= ============= ==============================================================
   Priority  Outcome       Condition
   ========= ============= ==============================================================
   1         MISS          the moved line misses the field of view (section 6.6)
   2         AXIAL         a new ring outside 0 to RING_COUNT - 1 (section 6.8)
   3         TOF           the new TOF bin above TOF_LIMIT in absolute value
   4         written       the corrected event is written, EVENTS_WRITTEN
   ========= ============= ==============================================================

A marker is always written and increments MARKERS_WRITTEN.

5 Geometry
==========

The scanner is an ideal cylinder given by registers. Crystal (r, k), with r
the ring and k the in-ring index, sits at

   (RADIUS cos phi, RADIUS sin phi, (r - (RING_COUNT - 1) / 2) RING_PITCH)

with phi = PHI0 + k / CRYSTALS_PER_RING turns. The same geometry must be
loaded into the crystal tables of the kernel. Angles are carried in turns, so
the in-ring index of an angle is found by a multiply by CRYSTALS_PER_RING.

The host programs three rounded reciprocals by the rules below, so that the
block divides by nothing. Values are the integers written to the registers
(section 10.1).

.. table:: Host rules

   ================== ==========================================================
   Register           Value
   ================== ==========================================================
   ANGLE_STEP         round(2^32 / CRYSTALS_PER_RING)
   RING_PITCH_RECIP   round(2^44 / RING_PITCH)
   TOF_BIN_RECIP      round(2^44 / TOF_BIN_WIDTH)
   ================== ==========================================================

The results of section 6.9 hold only for registers within the limits below.
Outside them the block still behaves exactly as section 6 says, but the
precision target is not claimed.

.. table:: Geometry limits

   ================== ==========================================================
   Register           Limit
   ================== ==========================================================
   RADIUS             128 mm to below 512 mm
   FOV_RADIUS         at most 0.95 RADIUS (section 6.9)
   RING_PITCH         1 mm to 8 mm
   TOF_BIN_WIDTH      1 mm to 64 mm
   NORM_TOL           at most 2^-8 (the register's range)
   ================== ==========================================================

6 Numerics
==========

Every quantity below is an integer, held in the format named beside it. A
format Qm.f has m integer bits and f fraction bits, and a position in Q12.16
mm is the integer 2^16 times the length in millimetres. ``x >> s`` is an
arithmetic shift right, which rounds towards minus infinity, and ``msb(x)`` is
the index of the highest set bit of x > 0. ``rnd(x, s)`` is (x + 2^(s-1)) >>
s, rounding half up. ``sat(x, W)`` limits x to the range of a signed W-bit
number. Intermediate values are exact unless a rounding or a saturation is
written.

6.1 Tables
----------

The constant tables below are built into the block. Round means round half up
in every table.

.. table:: Constant tables

   ============ =========== ===================================================================
   Table        Entries     Value
   ============ =========== ===================================================================
   ATAN[i]      i = 0..23   round(2^32 atan(2^-i) / (2 pi)), turns in Q0.32
   KINV         1           round(2^32 / prod over i = 0..23 of sqrt(1 + 2^-2i))
   RCP[j]       j = 0..63   round(2^38 / (129 + 2j)), reciprocal seed in Q1.31
   RSQ[j]       j = 32..127 round(2^34 / sqrt(2j + 1)), inverse square root seed in Q1.31
   ============ =========== ===================================================================

RCP[j] is 1 / m at the middle of the step of m from 1 + j/64 to 1 + (j+1)/64,
and RSQ[j] is 1 / sqrt(m) at the middle of the step from j/32 to (j+1)/32.

6.2 Arithmetic leaves
---------------------

The four procedures below are exact integer procedures. Each CORDIC
iteration updates x, y and z together from their values before the
iteration.

.. code-block:: text

   rotate(phi, x0), phi in Q0.32 turns, x0 in Q14.22:
       q = ((phi + 2^29) >> 30) mod 4           nearest quarter turn
       z = (phi - q 2^30) as a signed 32-bit number
       x = x0 ;  y = 0
       for i = 0 .. 23:
           if z >= 0: x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
           else:      x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
       (x, y) = (x, y), (-y, x), (-x, -y) or (y, -x) for q = 0, 1, 2 or 3
       return (rnd(x, 6), rnd(y, 6))                     Q12.16

   angle(px, py), px and py in Q12.16:
       x = px << 6 ;  y = py << 6 ;  z = 0
       if x < 0: x = -x ;  y = -y ;  z = 2^31
       for i = 0 .. 23:
           if y >= 0: x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
           else:      x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
       return z mod 2^32                                 Q0.32 turns

   recip(a), integer 1 <= a < 2^31:
       p = msb(a) ;  m = a << (31 - p)                   m in [2^31, 2^32)
       y = RCP[(m >> 25) mod 64]
       repeat twice:
           t = (m y) >> 31
           y = (y (2^32 - t)) >> 31
       return (y, p)                                     1/a = y 2^-(31 + p)

   sqrt(X), integer 0 <= X < 2^62:
       if X == 0: return 0
       p = msb(X) ;  k = (p - 30) >> 1
       m = X >> 2k if k >= 0, else X << -2k             m in [2^30, 2^32)
       y = RSQ[m >> 25]
       repeat twice:
           t = (y y) >> 31
           t = (m t) >> 31
           y = (y (3 2^30 - t)) >> 31
       r = (m y) >> 31                                   sqrt(m) 2^15
       return r << (k - 15) if k >= 15, else rnd(r, 15 - k)

The CORDIC variables x and y fit a signed Q14.22 number and z a signed 32-bit
number. sqrt returns the square root of X in the units of the square root of
X's units, so the square root of a Q.16 number is a Q.8 number.

6.3 Crystal positions and length
--------------------------------

For each crystal (r, k) of the event, with N = CRYSTALS_PER_RING and RC =
RING_COUNT:

.. code-block:: text

   x0  = rnd(RADIUS KINV, 26)                                 Q14.22, fixed per run
   phi = (PHI0 + k ANGLE_STEP) mod 2^32                       Q0.32
   (x, y) = rotate(phi, x0)                                   Q12.16
   z   = ((2r + 1 - RC) RING_PITCH + 1) >> 1                  Q12.16

With A the position of crystal A and B that of crystal B, the length of the
LOR before the move is

.. code-block:: text

   L2 = (xB - xA)^2 + (yB - yA)^2 + (zB - zA)^2               Q21.32
   L  = sqrt(L2)                                              Q11.16

6.4 Pose matrix
---------------

A pose with quaternion (w, x, y, z) in Q1.22 gives the matrix M below in
Q1.24 without normalization. Each element is formed exactly in Q.44 and then
rounded.

.. code-block:: text

   M00 = rnd(2^44 - 2 (y y + z z), 20)   M01 = rnd(2 (x y - w z), 20)   M02 = rnd(2 (x z + w y), 20)
   M10 = rnd(2 (x y + w z), 20)          M11 = rnd(2^44 - 2 (x x + z z), 20)   M12 = rnd(2 (y z - w x), 20)
   M20 = rnd(2 (x z - w y), 20)          M21 = rnd(2 (y z + w x), 20)   M22 = rnd(2^44 - 2 (x x + y y), 20)

The identity pose (w = 2^22, x = y = z = 0, translation zero) gives M = 2^24
on the diagonal and zero elsewhere.

6.5 Rigid transform
-------------------

Each endpoint P = (P0, P1, P2) of the two crystals is moved by the pose of
the bank that the word names, with T the translation in Q9.16:

.. code-block:: text

   P'i = rnd(Mi0 P0 + Mi1 P1 + Mi2 P2 + (Ti << 24), 24)       Q12.16, i = 0, 1, 2

A' and B' are the moved endpoints of crystals A and B. Under the limits of
section 5 every coordinate fits Q12.16.

6.6 Line, cylinder and field of view
------------------------------------

The moved line is written as C + u d with C the midpoint of A' and B' and d
= B' - A'. With R = RADIUS and F = FOV_RADIUS:

.. code-block:: text

   S = A' + B'                                                Q13.16, twice C
   d = B' - A'                                                Q12.16
   a  = rnd(dx^2 + dy^2, 24)                                  Q22.8
   h  = rnd(Sx dx + Sy dy, 25)                                Q21.8
   Q  = Sx^2 + Sy^2
   c  = rnd(Q - 4 R^2, 26)                                    Q21.8
   cF = rnd(Q - 4 F^2, 26)                                    Q21.8
   D  = h^2 - a c                                             Q43.16
   G  = h^2 - a cF                                            Q43.16

The event is dropped as MISS when a < 2^20 (4096 mm^2), when G < 0 or when D
<= 0. In real terms G = a (F^2 - rho^2), where rho is the distance of the
moved line from the scanner axis, so the line must pass within FOV_RADIUS of
the axis, and its transverse extent sqrt(a) must be at least 64 mm. A line
through the field of view crosses the cylinder at a steep angle. A line that
grazes the cylinder has its endpoints fixed by the small difference c, and a
short line is extrapolated many times its length to reach the cylinder, so
no fixed-point format meets the precision target for either. The 64 mm limit
never drops a line with the identity pose while FOV_RADIUS meets section 5,
because such a line has a transverse extent of at least 2 sqrt(R^2 - F^2),
and it drops a line otherwise kept only when the line is shorter than about
1.8 x 64 mm at the default geometry. A pair with equal in-ring indices is
decided by the same test on its moved line.

6.7 New endpoints and TOF offset
--------------------------------

For an event that is not a MISS, with the procedures of section 6.2:

.. code-block:: text

   s  = sqrt(D)                                               Q22.8
   (y, p) = recip(a)
   v  = sat(rnd(h y, 7 + p), 30)                              Q5.24, h / a
   w  = sat(rnd(s y, 7 + p), 30)                              Q5.24, sqrt(D) / a
   u1 = sat(-v - w, 30) ;  u2 = sat(w - v, 30)                Q5.24
   P1i = sat(rnd((Si << 23) + u1 di, 24), 29)                 Q12.16, i = x, y, z
   P2i = sat(rnd((Si << 23) + u2 di, 24), 29)                 Q12.16
   shift  = rnd(L v, 24)                                      Q15.16
   offset = sat(tof TOF_BIN_WIDTH + shift, 32)                Q15.16

P1 is the new endpoint of crystal A and P2 that of crystal B, so crystal A
keeps the end nearer its old one. The annihilation point lies tof x
TOF_BIN_WIDTH from the midpoint towards B. A rigid move keeps the length L
and the point's place on the line, and the new midpoint is C - (h / a) d, so
the point lies offset = tof x TOF_BIN_WIDTH + L h / a from the new midpoint.
L is that of the crystal pair before the move (section 6.3).

6.8 Re-binning and drops
------------------------

Each new endpoint P gives its in-ring index and ring as below, P1 those of
crystal A and P2 those of crystal B.

.. code-block:: text

   theta = angle(Px, Py)                                      Q0.32 turns
   k = rnd(((theta - PHI0) mod 2^32) N, 32) ;  if k == N: k = 0
   ring = rnd(Pz RING_PITCH_RECIP + (RC - 1) 2^43, 44)
   bin  = rnd(offset TOF_BIN_RECIP, 44)

The event is dropped as AXIAL when either ring is below zero or at or above
RING_COUNT, and otherwise as TOF when bin is above TOF_LIMIT or below
-TOF_LIMIT. A saturated endpoint or offset lies outside every ring or TOF
limit that the registers can hold, so a saturation never changes an outcome.
An event that is not dropped is written with ring A, index A, ring B and index
B from P1 and P2 and the TOF field set to bin.

6.9 Precision
-------------

The identity pose reproduces every event exactly. A' = A and B' = B are
exact, h is a few units of 2^-8 mm^2, and every rounding of section 6.8 lands
a fixed margin from its boundary. Over every pair of in-ring indices at 1,024
crystals, with the ring pairs cycled through all 128 x 128 combinations and
every TOF bin from -511 to 511, at the reset geometry, every event that is
not a MISS leaves with its crystal pair and TOF bin unchanged. The unrounded
index, ring and TOF values stay within 5.5 x 10^-5 of a unit of the integers
they came from.

Against a float64 path of the same steps (exact trigonometry, exact
reciprocals of the register values and the same quaternion without
normalization), every output crystal index, ring and TOF bin equals the
float64 value rounded, except where the float64 value lies within 1/256 of a
unit of a rounding boundary, where it may differ by one. The MISS, AXIAL and
TOF decisions agree except where the float64 quantity tested lies within
1/256 of a unit of its limit: rho or sqrt(a) in millimetres, the ring value
in rings and the TOF value in bins. The model's tests measure 240,000 random
crystal pairs with random TOF bins under 12 random poses of up to 15 degrees
about any axis and 30 mm along any axis for each geometry below. No event
fails in any of them, and 3.8% to 3.9% of the kept events have a value
within 1/256 of a boundary.

.. table:: Worst error of an unrounded index, ring or TOF value

   ========================================================= ==========================
   Geometry                                                  Worst error, units
   ========================================================= ==========================
   reset registers (400 mm, FOV_RADIUS 0.9 RADIUS)           7.5 x 10^-5
   reset registers with FOV_RADIUS 0.95 RADIUS               1.9 x 10^-4
   196 mm, 1.2 mm crystals, 1 mm pitch and TOF bins, 0.95    1.2 x 10^-4
   511.9 mm, 7.99 mm ring pitch, 1 mm TOF bins, 0.95         5.8 x 10^-4
   300 mm, 760 crystals, 77 rings, 5 mm TOF bins, 0.95       9.6 x 10^-5
   ========================================================= ==========================

The endpoint errors along the line are the errors of c and of the crystal
positions multiplied by R / sqrt(R^2 - rho^2), which grows without bound
towards tangency. FOV_RADIUS must therefore not exceed 0.95 RADIUS, where the
factor is 3.2 and the worst error stays below a sixth of the 1/256 band over
the geometries above. Up to that radius, with RADIUS of at least 128 mm, the
64 mm limit of section 6.6 keeps every line of the identity pose that passes
within FOV_RADIUS.

7 Poses
=======

7.1 Pose checks
---------------

The pose input takes at most one word in four cycles, while the queue and
the poses in the intake pipeline leave room in the queue. Every pose word
taken increments POSES_RECEIVED. The pose stream has its own expected count
E and seeded flag, cleared by reset, CTRL.RESYNC and CTRL.POSE_CLEAR, and
follows the sequence rules of section 4.1 without stale handling. A word
whose CRC fails advances E if the flag is set. Any other word sets E to seq +
1 and sets the flag, and if the flag was already set it first adds d = (seq -
E) mod 256 to POSES_LOST. The pose is then checked in the order below and
counted in the first class that fails, or accepted.

.. table:: Pose checks

   ====== ============= ==================================================================
   Order  Counter       Failure
   ====== ============= ==================================================================
   1      POSE_CRC      CRC-8 mismatch
   2      POSE_FORMAT   kind other than 00
   3      POSE_ORDER    time not later than that of the last accepted pose
   4      POSE_NORM     abs(w^2 + x^2 + y^2 + z^2 - 2^44) > NORM_TOL << 12, in Q.44
   ====== ============= ==================================================================

The first pose after reset or POSE_CLEAR passes check 3. An accepted pose
increments POSES_ACCEPTED and is converted to its matrix by section 6.4 and
written with its time, translation and quaternion to the tail of the pose
queue. A pose is in the queue AO_MC_POSE_LATENCY = 8 cycles after its
transfer.

7.2 Pose in force
-----------------

After reset and after POSE_CLEAR the pose in force is the identity with time
zero, both banks hold the identity, bank 0 is in force and the queue is
empty. The pose in force
is the one that the words leaving the screen are moved by, and the registers
of section 10.1 show its time, quaternion and translation.

7.3 Selection at time marks
---------------------------

When an accepted time mark with time t reaches the screen, it waits there and
the pose unit pops the queued poses with a time not later than t, one a
cycle, keeping the newest as the candidate. Poses that enter the queue while
the mark waits are popped the same way when they reach the head, so a full
queue never blocks the pose the mark needs. The selection ends in the first
cycle in which either

* the head of the queue is a pose later than t, or
* the queue is empty and the mark has waited POSE_WAIT cycles with it empty
  (POSE_WAIT = 0 ends the selection in the first cycle the queue is empty).

A selection that ends by the second rule with POSE_WAIT above zero
increments POSE_LATE and sets STICKY.POSE_LATE. Only then does the candidate,
if there is one, become the pose in force for every word behind the mark,
and POSES_APPLIED is incremented. A mark without a candidate leaves the pose
in force as it was. Poses that arrive after their mark has left are applied
at the next mark, if still the newest by then.

A mark leaves the screen at most POSE_WAIT + P + 28 cycles after it reaches
stage 0, where P is the number of poses that it pops. Every cycle of the
selection either pops a pose or, with the queue empty, counts towards
POSE_WAIT, and the bank wait of section 7.4 is over by the 28th cycle. P has
no fixed limit, because poses that arrive during the wait with a time not
later than the mark are popped as well.

Only the wait depends on cycles. A stream in which every pose arrives ahead
of the marks that need it, and the pose stream holds a pose later than every
mark, gives the same output for any timing while POSE_WAIT covers the intake
latency and the queue drain (POSE_WAIT of at least 64 cycles). A directed case
that makes a wait run out must state which poses were taken before the mark
left.

7.4 Pose banks
--------------

Two pose banks hold the matrix and translation. A word carries its bank bit
down the pipeline, and the endpoint unit reads the bank that the word names in
stage AO_MC_BANK_READ_STAGE = 27, so a word is never moved by a mix of two
poses. A mark that changes the pose writes the other bank and flips the bank
bit for the words behind it.

The pose unit counts, for each bank, the words that have left the screen but
not yet passed stage 27. A mark whose selection found a candidate waits at the
screen after its selection ends until the count of the other bank is zero, and
then writes that bank and leaves. This wait is at most 28 cycles, it changes
no outcome, and poses that enter the queue during it stay there for the next
mark.

8 Flow Control and Control
==========================

8.1 Credit and FIFO
-------------------

The pipeline from the screen to the output FIFO has a fixed latency and never
stalls. The screen issues a word only while the output FIFO has a free entry
for it and for every word already in flight, so a stalled output fills the
FIFO and then holds s_axis_event_tready low, and nothing is dropped for lack
of room. A dropped event returns its credit at the FIFO write stage. The FIFO
holds 128 words, which is more than the 96 that can be in flight with the
credit return delay and the FIFO's own write-to-read latency, so credit never
limits the rate.

8.2 Latency
-----------

A word taken on s_axis_event in cycle n, with no mark waiting ahead of it, the
output FIFO empty and m_axis_event_tready high, is presented on m_axis_event
with tvalid high in cycle n + 96. A time mark adds the cycles it waits at the
screen.

8.3 Run
-------

CTRL.RUN = 1 opens both inputs. RUN = 0 closes the event input at once, and
the pose input once no mark waits, so a pause never cuts a wait short. The
words in flight drain to the output. Clearing and setting RUN in mid-stream
loses and adds nothing.

8.4 Commands
------------

The CTRL command bits are write one, read zero, and act in the cycle of the
write.

.. table:: Commands

   ================ ===========================================================================
   Command          Action
   ================ ===========================================================================
   COUNTER_CLEAR    clears every counter and the high word latch
   RESYNC           clears the seeded flags and the stale run of the event stream and the
                    seeded flag of the pose stream
   POSE_CLEAR       empties the pose queue, returns both banks and the pose in force to the
                    identity with time zero and bank 0, forgets the last accepted pose
                    time and clears the seeded flag of the pose stream
   ================ ===========================================================================

8.5 Refused writes
------------------

A write that is refused changes nothing, answers SLVERR and sets
STICKY.CONFIG_ERROR. The block is idle when no word is in the screen, the
pipeline or the output FIFO, no mark waits and the pose intake pipeline is
empty. Poses in the queue do not make it busy. The writes below are refused.

.. table:: Refused writes

   ================================ ==============================================================
   Write                            Refused when
   ================================ ==============================================================
   CTRL with COUNTER_CLEAR = 1      the written RUN bit is one, RUN is one or the block is not idle
   CTRL with POSE_CLEAR = 1         the written RUN bit is one, RUN is one or the block is not idle
   configuration (0x020 to 0x054)   RUN is one or the block is not idle
   unmapped address                 always (reads also answer SLVERR with zero data)
   ================================ ==============================================================

The conditions are those before the write, and a CTRL write that fails one of
them is refused as a whole. Any other CTRL write is taken. Writes to read-only
registers and counters are ignored and answer OKAY. A configuration write of
RING_COUNT above 128 or CRYSTALS_PER_RING above 1024 stores the largest legal
value, one of zero stores one, and a RESYNC_LENGTH of zero stores one.

8.6 Requests that meet
----------------------

The outcomes below hold wherever requests meet on one resource.

.. table:: Requests that meet

   ================================================ =========================================================
   Case                                             Outcome
   ================================================ =========================================================
   a time mark and a pose taken on the same edge    the pose is seen by the mark if it is in the queue
                                                    (8 cycles later) before the selection ends, else
                                                    it waits for the next mark
   a pose at exactly the time of a mark             applied at that mark
   two marks back to back that both change the      the second writes the bank that the words ahead
   pose                                             of the first still name, so it waits until they
                                                    have passed stage 27 (section 7.4)
   a bank write and a word of that bank in flight   the mark waits until the word has passed stage 27
   RUN cleared while a mark waits                   the pose input stays open until the selection ends
   counter increment on the edge of a low-word read the read returns the value before or after it, either
   register write and read on the same edge         the read returns the value before the write
                                                    (section 10.1)
   sticky set and a W1C write of the same bit       the set wins and the bit stays one
   RESYNC with words in the screen                  the seeded flag clears, and the next good word after
                                                    the command seeds E again
   reset in mid-stream                              section 2.1
   ================================================ =========================================================

9 Interrupt
===========

irq is high while any bit of STICKY & IRQ_ENABLE is set, and comes from a
flop. STICKY bits are set by the events below and cleared by writing one to
them.

.. table:: STICKY bits

   ===== ============== ==========================================================
   Bit   Name           Set by
   ===== ============== ==========================================================
   0     EVENT_ERROR    a word rejected as CRC, STALE, FORMAT or CRYSTAL, or a gap
                        added to WORDS_LOST
   1     POSE_ERROR     a pose rejected by any check, or a gap added to POSES_LOST
   2     POSE_LATE      a mark whose wait ran out
   3     SATURATED      an increment that brings a counter to 2^48 - 1
   4     CONFIG_ERROR   any refused write (section 8.5)
   ===== ============== ==========================================================

10 Registers
============

10.1 Register map
-----------------

The registers are 32 bits wide at the addresses below. Bits not listed read
zero and are ignored on write, and address bits 1:0 are ignored. Byte strobes
apply to every writable register: a byte whose strobe is low keeps its value,
and its write-one bits are written as zero.

A write takes effect on the edge one cycle after the later of its address and
data transfers, and its response follows. A read samples the registers and
counters on the edge one cycle after its address transfer. A read whose
address is taken on the same edge as the later transfer of a write therefore
returns the value before the write, and a read taken on any later edge
returns the value after it.

.. table:: Registers

   ======= ================== ====== ============ =====================================================
   Offset  Name               Access Reset        Fields
   ======= ================== ====== ============ =====================================================
   0x000   ID                 RO     0x414F4D43   "AOMC"
   0x004   VERSION            RO     0x00010002   [31:16] major 1, [15:0] minor 2
   0x008   HW_CONFIG          RO     0x06008008   [7:0] POSE_DEPTH, [19:8] FIFO_DEPTH, [27:20]
                                                  LATENCY
   0x00C   CTRL               RW     0            [0] RUN, [1] COUNTER_CLEAR (W1), [2] RESYNC (W1),
                                                  [3] POSE_CLEAR (W1)
   0x010   STATUS             RO                  [0] IDLE, [1] WAITING (a mark waits at the screen),
                                                  [2] BANK (bank in force behind the last mark),
                                                  [3] EVENT_SEEDED, [4] POSE_SEEDED,
                                                  [11:8] entries in the pose queue
   0x014   STICKY             W1C    0            section 9
   0x018   IRQ_ENABLE         RW     0            [4:0] one bit for each STICKY bit
   0x020   RADIUS             cfg    0x1900000    [24:0] cylinder radius, Q9.16 mm (400 mm)
   0x024   FOV_RADIUS         cfg    0x1680000    [24:0] field of view radius, Q9.16 mm (360 mm)
   0x028   CRYSTALS_PER_RING  cfg    1024         [10:0] crystals in each ring, 1 to 1024
   0x02C   RING_COUNT         cfg    128          [7:0] rings in use, 1 to 128
   0x030   RING_PITCH         cfg    0x40000      [18:0] ring pitch, Q3.16 mm (4 mm)
   0x034   RING_PITCH_RECIP   cfg    0x4000000    [28:0] rings per mm, Q1.28
   0x038   PHI0               cfg    0            [31:0] angle of in-ring index 0, Q0.32 turns
   0x03C   ANGLE_STEP         cfg    0x400000     [31:0] turns per crystal, Q0.32
   0x040   TOF_BIN_WIDTH      cfg    0x20000      [21:0] TOF bin along the LOR, Q6.16 mm (2 mm)
   0x044   TOF_BIN_RECIP      cfg    0x8000000    [28:0] TOF bins per mm, Q1.28
   0x048   TOF_LIMIT          cfg    511          [8:0] largest abs(TOF bin) written
   0x04C   RESYNC_LENGTH      cfg    8            [7:0] stale run length, reads at least 1
   0x050   POSE_WAIT          cfg    4096         [23:0] mark wait in cycles, 0 for none
   0x054   NORM_TOL           cfg    0x10000      [23:0] quaternion norm tolerance, Q0.32
   0x080   MARK_TIME_LO       RO     0            time of the last accepted time mark, bits 31:0
   0x084   MARK_TIME_HI       RO     0            [15:0] bits 47:32
   0x088   POSE_TIME_LO       RO     0            time of the pose in force, bits 31:0
   0x08C   POSE_TIME_HI       RO     0            [15:0] bits 47:32
   0x090   POSE_W             RO     0x400000     quaternion w of the pose in force, sign extended
   0x094   POSE_X             RO     0            quaternion x, sign extended
   0x098   POSE_Y             RO     0            quaternion y, sign extended
   0x09C   POSE_Z             RO     0            quaternion z, sign extended
   0x0A0   POSE_TX            RO     0            translation x of the pose in force, sign extended
   0x0A4   POSE_TY            RO     0            translation y, sign extended
   0x0A8   POSE_TZ            RO     0            translation z, sign extended
   0x400   counters           RO                  section 10.2
   ======= ================== ====== ============ =====================================================

"cfg" registers are read-write under the rules of section 8.5. The pose
registers change when a mark applies a new pose, between the mark leaving the
screen and the first word behind it leaving the screen.

10.2 Counters
-------------

Every counter is 48 bits wide, counts up on each event by the amount stated
(one unless given) and saturates at 2^48 - 1. Counter k has its low word at
0x400 + 8k and its high word at 0x404 + 8k. A read of a low word returns bits
31:0 and latches bits 47:32 of the same counter. A read of the high word of
counter k returns the latched bits when the last low-word read was of counter
k, and the live bits 47:32 otherwise. A counter read on the edge of an
increment returns either value. Counters 22 and up are unmapped.

.. table:: Counters

   ===== ==================== ==================================================================
   k     Name                 Counts
   ===== ==================== ==================================================================
   0     WORDS_RECEIVED       words taken on s_axis_event
   1     EVENTS_WRITTEN       corrected event words written
   2     MARKERS_WRITTEN      marker words written
   3     CRC                  words rejected as CRC
   4     STALE                words rejected as stale
   5     FORMAT               words rejected for format
   6     CRYSTAL              events rejected for crystal range
   7     MISS                 events dropped as MISS
   8     AXIAL                events dropped as AXIAL
   9     TOF                  events dropped for the TOF limit
   10    WORDS_LOST           words missing from the event sequence, by the gap
   11    RESYNCS              resynchronizations of the event stream
   12    TIME_MARKS           time marks accepted
   13    POSES_RECEIVED       pose words taken
   14    POSES_ACCEPTED       poses written to the queue
   15    POSE_CRC             poses rejected as CRC
   16    POSE_FORMAT          poses rejected for kind
   17    POSE_ORDER           poses rejected for time order
   18    POSE_NORM            poses rejected for the quaternion norm
   19    POSES_LOST           poses missing from the pose sequence, by the gap
   20    POSES_APPLIED        marks that changed the pose in force
   21    POSE_LATE            marks whose wait ran out
   ===== ==================== ==================================================================

10.3 Balance
------------

Every word taken is written or counted once. Once the block is idle,

   WORDS_RECEIVED = EVENTS_WRITTEN + MARKERS_WRITTEN + CRC + STALE + FORMAT + CRYSTAL
   + MISS + AXIAL + TOF

and every pose taken is accepted or counted once,

   POSES_RECEIVED = POSES_ACCEPTED + POSE_CRC + POSE_FORMAT + POSE_ORDER + POSE_NORM.

A marker is written exactly once, so MARKERS_WRITTEN counts every accepted
marker and TIME_MARKS is at most MARKERS_WRITTEN.
