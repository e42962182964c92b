.. ============================================================================
.. interface.rst : ports, words, registers and numerics of the kernel
.. ============================================================================

=========================================
Anchoveta-OSEM Interface Specification
=========================================

1 Overview
==========

Anchoveta-OSEM reconstructs a time-of-flight PET image from list-mode events
with ordered subsets. Event words arrive on a 128-bit stream and are screened.
Each accepted event is set up as a ray, projected forward through the current
image by one of the ray lanes, turned into a backprojection scale by the ratio
unit and projected back into a 32-bit accumulator. A subset-end marker drains
all work and starts the update sweep, which streams the inverse sensitivity
image in, writes the new image to the image banks and to the output stream and
clears the accumulator. All accumulation is in integers, so for a given event
set the image and the counters do not depend on the event order, the lane
that took an event or the arbitration.

Two builds exist. ``ao_recon`` is the full kernel. ``ao_sens`` backprojects
events weighted by their multiplicative factor only and ends with a sweep that
writes the inverse sensitivity image (section 9).

The block has one clock and one reset. Every value in this document that
verification needs is given once, in the section that defines it.

2 Parameters
============

The top modules take the parameters below. Three size configurations are used
and each exists as a localparam include file.

.. table:: Top-level parameters

   ============== ======================================== ======== ======= ========
   Parameter      Meaning                                  full     pnr     formal
   ============== ======================================== ======== ======= ========
   NX, NY, NZ     image size in voxels                     128,128, 32,32,  4,4,2
                                                           96       16
   LANES          ray lanes                                4        4       2
   BANKS          image and accumulator banks              16       16      4
   RAM_LATENCY    bank read latency in cycles              2        1       1
   QUEUE_DEPTH    entries in each per-bank queue           4        4       4
   MATCH_ITER     matching iterations per cycle            2        2       2
   ============== ======================================== ======== ======= ========

NX and NY are powers of two, NX is a multiple of BANKS and NX x NY x NZ is a
multiple of 16. The voxel count is NVOX = NX x NY x NZ.

3 Ports
=======

The recon top ``ao_recon`` has the ports below. The sens top ``ao_sens`` has
the same ports without the ``s_axis_invsens`` group. All ports are synchronous
to ``aclk``.

.. table:: Ports

   ========================== ===== ======= ==============================================
   Port                       Dir   Width   Description
   ========================== ===== ======= ==============================================
   aclk                       in    1       clock, 384 MHz
   aresetn                    in    1       asynchronous reset, active low
   s_axis_event_tdata         in    128     event or marker word
   s_axis_event_tvalid        in    1
   s_axis_event_tready        out   1
   s_axil_awaddr              in    16      register byte address
   s_axil_awvalid             in    1
   s_axil_awready             out   1
   s_axil_wdata               in    32
   s_axil_wstrb               in    4
   s_axil_wvalid              in    1
   s_axil_wready              out   1
   s_axil_bresp               out   2
   s_axil_bvalid              out   1
   s_axil_bready              in    1
   s_axil_araddr              in    16
   s_axil_arvalid             in    1
   s_axil_arready             out   1
   s_axil_rdata               out   32
   s_axil_rresp               out   2
   s_axil_rvalid              out   1
   s_axil_rready              in    1
   s_axi_awid                 in    4       image and accumulator port
   s_axi_awaddr               in    24
   s_axi_awlen                in    8
   s_axi_awsize               in    3
   s_axi_awburst              in    2
   s_axi_awvalid              in    1
   s_axi_awready              out   1
   s_axi_wdata                in    256
   s_axi_wstrb                in    32
   s_axi_wlast                in    1
   s_axi_wvalid               in    1
   s_axi_wready               out   1
   s_axi_bid                  out   4
   s_axi_bresp                out   2
   s_axi_bvalid               out   1
   s_axi_bready               in    1
   s_axi_arid                 in    4
   s_axi_araddr               in    24
   s_axi_arlen                in    8
   s_axi_arsize               in    3
   s_axi_arburst              in    2
   s_axi_arvalid              in    1
   s_axi_arready              out   1
   s_axi_rid                  out   4
   s_axi_rdata                out   256
   s_axi_rresp                out   2
   s_axi_rlast                out   1
   s_axi_rvalid               out   1
   s_axi_rready               in    1
   s_axis_invsens_tdata       in    256     sixteen inverse sensitivity voxels
   s_axis_invsens_tvalid      in    1
   s_axis_invsens_tready      out   1
   s_axis_invsens_tlast       in    1
   m_axis_image_tdata         out   256     sixteen new image voxels
   m_axis_image_tvalid        out   1
   m_axis_image_tready        in    1
   m_axis_image_tlast         out   1
   irq                        out   1       level, any enabled sticky bit
   ========================== ===== ======= ==============================================

3.1 Reset
---------

``aresetn`` is asserted asynchronously and released through a two-flop
synchronizer, so the block leaves reset on the second rising edge of ``aclk``
after ``aresetn`` rises. Reset returns every register, counter, queue and
pipeline to its reset value and the control state to IDLE. The contents of the
image banks, the accumulator banks and the crystal and TOF tables are not
reset and keep their values across a reset. CTRL reads zero after reset, so
the block never starts by itself.

Every ready output (``s_axis_event_tready``, ``s_axil_awready``,
``s_axil_wready``, ``s_axil_arready``, ``s_axi_awready``, ``s_axi_wready``,
``s_axi_arready``, ``s_axis_invsens_tready``) and every valid output is low
while the block is in reset and in the first cycle after the synchronized
reset is released. A transfer offered in that cycle is taken in a later cycle.
A transfer that was in progress when reset was asserted is lost, and the
testbench or host must restart it. The partners of each port are reset with
the block, or hold their own valid and ready on that port low from before
``aresetn`` is asserted until the block has left reset.

3.2 Stream conventions
----------------------

A 256-bit beat carries sixteen 16-bit voxels. Voxel j of beat k is bits
16j+15:16j and is voxel 16k+j in linear order, where the linear index of voxel
(x, y, z) is v = x + NX (y + NY z). A full frame has NVOX / 16 beats and
``tlast`` is set on the last one. The output stream keeps tdata, tlast and
tvalid stable while tvalid is high and tready is low.

4 Event and Marker Words
========================

An event word has the fields below. Bits are numbered from the least
significant.

.. table:: Event word

   ======== ============= ====================================================
   Bits     Field         Meaning
   ======== ============= ====================================================
   127:126  kind          00 event, 01 marker, 10 and 11 reserved
   125:119  ring A        ring of crystal A
   118:109  index A       in-ring index of crystal A
   108:102  ring B        ring of crystal B
   101:92   index B       in-ring index of crystal B
   91:82    tof           signed TOF bin, positive towards crystal B
   81:58    mult          attenuation times normalization, unsigned Q4.20
   57:34    add           randoms plus scatter, unsigned Q4.20 counts
   33:30    gate          gate tag
   29:16    reserved      ignored
   15:8     seq           sequence count
   7:0      crc           CRC-8
   ======== ============= ====================================================

A marker word has kind 01 and the fields below. Its other bits are ignored.

.. table:: Marker word

   ======== ============= ====================================================
   Bits     Field         Meaning
   ======== ============= ====================================================
   125:122  code          0 subset end, 1 time mark, 2 to 15 rejected
   31:16    subset        subset index of a subset-end marker
   63:16    time          48-bit time of a time mark
   15:8     seq           sequence count
   7:0      crc           CRC-8
   ======== ============= ====================================================

The CRC-8 has the polynomial x^8 + x^2 + x + 1 (0x07), an initial value of
0xFF and no final inversion. It is computed over bits 127:8, most significant
bit first, without reflection. A word of all zeros therefore fails the CRC.

5 Event Screen
==============

The screen takes at most one word a cycle and only while the control state is
RUN and its barrier is open (section 7). Every word taken increments
WORDS_RECEIVED. Every word is then either accepted, used as a marker, or
rejected into exactly one reject counter.

5.1 Sequence rules
------------------

The screen keeps an 8-bit expected count E and a seeded flag, both cleared by
reset and by CTRL.RESYNC. The rules are applied in this order.

1. A word whose CRC fails is rejected as CRC. If the flag is set, E advances
   by one, because the corrupted word took a slot on the link.
2. A word with a good CRC while the flag is clear is in order. E becomes
   seq + 1 and the flag is set.
3. Otherwise d = (seq - E) mod 256. For d = 0 the word is in order. For d from
   1 to 127 the word is in order and d is added to WORDS_LOST. In both cases E
   becomes seq + 1.
4. For d from 128 to 255 the word is stale and E is not changed. The screen
   keeps the length of the current run of stale words whose counts follow one
   another (each seq equal to the previous stale seq + 1). A stale word that
   does not continue the run starts a new run of length one. When a stale word
   would make the run longer than RESYNC_LENGTH, the screen resynchronizes: that
   word is treated as in order, E becomes seq + 1, the run ends and RESYNCS is
   incremented. Every other stale word is rejected as stale.

Any word that is in order ends a stale run. A CRC failure neither extends nor
ends a run.

5.2 Reject classes
------------------

A word that is not rejected by the sequence rules is checked in the order of
the table and rejected by the first class that applies. Markers are checked
for classes 1 to 3 only.

.. table:: Reject classes

   ========= ============= ==============================================================
   Priority  Class         Condition
   ========= ============= ==============================================================
   1         CRC           CRC-8 mismatch
   2         STALE         stale sequence count (section 5.1)
   3         FORMAT        kind 10 or 11, or a marker with a code from 2 to 15
   4         CRYSTAL       ring A or ring B at or above RING_COUNT, or index A or
                           index B at or above CRYSTALS_PER_RING
   5         TOF           abs(tof) above TOF_LIMIT (recon build only)
   6         NEAR          circular in-ring distance below NEAR_MIN
   7         GATE          bit ``gate`` of GATE_MASK is zero
   ========= ============= ==============================================================

The circular in-ring distance is min(abs(index A - index B), CRYSTALS_PER_RING -
abs(index A - index B)). It ignores the rings, so two crystals with equal
in-ring indices are always a near pair.

5.3 Accepted words
------------------

An accepted event increments EVENTS_ACCEPTED and is passed to the LOR setup. A
time mark increments TIME_MARKS and loads TIME_LO and TIME_HI with its 48-bit
time, and goes no further. A subset-end marker increments SUBSET_MARKERS, is
passed on in order behind the events ahead of it, and closes the barrier
(section 7). Its subset index is compared with SUBSET_NEXT as it passes the
screen.

6 Numerics
==========

Every quantity below is an integer. ``a >> s`` is an arithmetic shift right,
which rounds towards minus infinity. ``msb(x)`` is the index of the highest set
bit of x > 0. Widths are wide enough that no intermediate value overflows
unless a saturation is stated.

6.1 Tables
----------

The crystal tables hold coordinates in voxel units with 14 fraction bits,
signed, in the image frame in which voxel (x, y, z) has its center at (x, y,
z). Software writes the in-ring table (x and y of each of the 1,024 in-ring
indices) and the ring table (z of each of the 128 rings). A coordinate is
bits 25:0 of its table word, two's complement.

The TOF table has 128 entries over 0 to 3 sigma. Entry k holds VALUE[k], an
unsigned weight with 24 fraction bits of at most 2^24. The chord to the next
entry, VALUE[k+1] - VALUE[k], is formed by the lane from two reads, with
VALUE[128] taken as zero. Software fills the table with the Gaussian
exp(-a^2/2) lowered by its value at 3 sigma, clipped at zero and normalized to
one at the center, sampled at a = 3k/128 and rounded, so the weight falls to
zero at the window edge.

Two constant tables are built into the setup. For k from 0 to 64, LTAB[k] =
round(2^16 sqrt(1 + k/32)) and ILTAB[k] = round(2^16 / sqrt(1 + k/32)). The
reciprocal seed table has SEED[k] = round(2^17 / (129 + 2k)) for k from 0 to
63. Round means round half up in every table.

6.2 Floating-point operations
-----------------------------

The setup and the ratio unit use a floating-point value F = (m, e) that stands
for m x 2^e. The mantissa m has 25 bits with bit 24 set, or is zero, which
stands for zero whatever e is. The operations are exact integer procedures.

.. code-block:: text

   norm(x), integer x >= 0:
       if x == 0: return zero
       p = msb(x)
       if p >= 24: return (x >> (p - 24), p - 24)
       else:       return (x << (24 - p), p - 24)

   mul(a, b):
       if a or b is zero: return zero
       q = a.m * b.m
       if q >= 2^49: return (q >> 25, a.e + b.e + 25)
       else:         return (q >> 24, a.e + b.e + 24)

   add(a, b), both >= 0:
       if a is zero: return b
       if b is zero: return a
       if a.e < b.e: swap a and b
       k = a.e - b.e
       s = a.m + (b.m >> k)              (b.m >> k is 0 for k >= 25)
       if s >= 2^25: return (s >> 1, a.e + 1)
       else:         return (s, a.e)

   less(a, b): a < b as real numbers, zero below every nonzero value

   recip(a), a nonzero:
       y = SEED[(a.m >> 18) & 63] << 16
       repeat twice:
           t = (a.m * y) >> 24
           c = 2^27 - t
           y = (y * c) >> 26
       r = norm(y)
       return (r.m, r.e - 50 - a.e)

   mulfix(x, a, f), signed integer x, float a, result with f fraction bits:
       if a is zero: return 0
       s = a.e + f
       if s >= 0: return (x * a.m) << s
       else:      return (x * a.m) >> (-s)

6.3 LOR setup
-------------

The setup reads the endpoints A = (xa, ya, za) and B = (xb, yb, zb) from the
tables and forms dx = xb - xa, dy = yb - ya and dz = zb - za. The dominant
axis is X if abs(dx) >= abs(dy) and abs(dx) >= abs(dz), otherwise Y if
abs(dy) >= abs(dz), otherwise Z, so ties go to X and then to Y. The coordinates are renamed (u, v,
w) as (x, y, z) for X, (y, x, z) for Y and (z, x, y) for Z, with image sizes
(Nu, Nv, Nw) renamed the same way. The event's step range is a range of
integer planes i on the u axis.

.. code-block:: text

   D   = |du|
   neg = du < 0
   if D == 0: the range is empty
   rD  = recip(norm(D))
   for (s, dc) in (sv, dv) and (sw, dw):               slopes
       n   = neg ? -dc : dc
       est = mulfix(n, rD, 40)                        estimate, Q.40
       res = (n << 40) - est * D                      residual, exact
       s40 = est + mulfix(res, rD, 0)                 corrected, Q.40
       s   = (s40 + 2^7) >> 8                         record slope, Q.32

   q   = min(((sve >> 16)^2 + (swe >> 16)^2) >> 34, 32767)    L^2 - 1, Q.14
   k   = q >> 9 ;  f = q & 511
   L0  = LTAB[k]  + (((LTAB[k+1]  - LTAB[k])  * f) >> 9)      Q1.16
   IL  = ILTAB[k] + (((ILTAB[k+1] - ILTAB[k]) * f) >> 9)      Q0.16
   x   = 2^32 + ((sv*sv + sw*sw) >> 32)                        L^2, Q.32
   LF  = (L0 << 14) + (((x - L0*L0) * IL) >> 19)               Q1.30
   L   = (LF + 2^13) >> 14                                     Q1.16

   lo = 0 ;  hi = Nu - 1

   for (c, dc, N) in (v, dv, Nv) and (w, dw, Nw):      FOV clip
       if dc == 0:
           if ca <= -2^14 or ca >= N * 2^14: the range is empty
       else:
           K  = mul(norm(D), recip(norm(|dc|)))     |du / dc|
           for b in (-1, N):
               r = mulfix(b * 2^14 - ca, K, 0)     saturated to [-2^26, 2^26 - 1]
               if (du < 0) != (dc < 0): r = -r
               i_b = ua + r                       Q.14
           lo = max(lo, (min(i_-1, i_N) >> 14) - 1)
           hi = min(hi, (max(i_-1, i_N) >> 14) + 1)

   if TOF is enabled:                                  TOF window clip
       c   = tof * TOF_BIN                              Q.16, along the LOR
       um2 = ua + ub                                    Q.15 midpoint
       ci  = ((neg ? -c : c) * IL) >> 16
       hw  = (TOF_WINDOW * IL) >> 16
       ctr = (um2 << 1) + ci
       lo  = max(lo, ((ctr - hw) >> 16) - 1)
       hi  = min(hi, ((ctr + hw) >> 16) + 1)

   if lo > hi: the range is empty
   start = lo ;  steps = hi - lo + 1
   pv = (va << 18) + ((((start << 14) - ua) * sv40) >> 22) + 2^7     Q.32
   pw = (wa << 18) + ((((start << 14) - ua) * sw40) >> 22) + 2^7
   if TOF is enabled:
       s0    = ((neg ? um2 - (start << 15) : (start << 15) - um2) * LF) >> 15
       targ  = (((s0 - (c << 14)) * TOF_SCALE) + 2^21) >> 22     Q.24 table units
       tstep = (((neg ? -LF : LF) * TOF_SCALE) + 2^21) >> 22
   else:
       targ = 0 ;  tstep = 0

sve and swe are the estimates est of the two slopes, and sv40 and sw40 their
corrected values s40. The clip distance r saturates at 2^12 voxels. A table
coordinate lies within 2^11 voxels of the origin and an image has fewer than
256 planes a side, so a saturated crossing lies beyond the image on the same
side as the exact one, and the saturation never changes the range. The term
2^7 of pv and pw places the bilinear fraction of section 6.4 at the nearest
2^-24 voxel. TOF is enabled when OPTIONS.TOF_EN is one in the recon build, and
never in the sens build.

TOF_WINDOW must be at least 128 / TOF_SCALE voxels, so that the clip covers
every plane where the TOF weight is not zero, and at most 2^14 / TOF_SCALE
voxels. The record fields pv and pw (44 bits), targ (40 bits) and tstep (36
bits) are kept modulo their widths, but none of them wraps on an event whose
range is not empty. Every plane of the range lies within two planes of both
clips, so pv and pw stay within three voxels of the image, and the TOF
argument stays below TOF_WINDOW x TOF_SCALE + 1,000 table units in magnitude,
which targ holds exactly (up to 2^15 units). The upper limit of TOF_WINDOW is
needed because a wrapped argument near a multiple of 2^16 units would give a
plane far from the TOF center the weight of the center, or the reverse. An
event with an empty range increments EMPTY_RANGE and goes no further. It still
counts as accepted.

6.4 Steps and weights
---------------------

Step n of an event (n from 0 to steps - 1) is on plane i = start + n. The
positions advance by exact addition, pv_n = pv + n sv, pw_n = pw + n sw and
a_n = targ + n tstep, in the forward and in the backward pass alike.

.. code-block:: text

   iv = pv_n >> 32 ;  fv = (pv_n >> 8) & (2^24 - 1)
   iw = pw_n >> 32 ;  fw = (pw_n >> 8) & (2^24 - 1)

   if TOF is enabled:
       A = |a_n|
       if A >= 128 * 2^24: t = 0
       else:
           j  = A >> 24 ;  g = (A >> 4) & (2^20 - 1)
           t  = VALUE[j] + ((((VALUE[j+1] - VALUE[j]) * g) + 2^19) >> 20)
           t  = min(max(t, 0), 2^24)
   else:
       t = 2^24

   cv = 2^24 - fv ;  cw = 2^24 - fw
   T0 = (cw * t + 2^15) >> 16 ;  T1 = (fw * t + 2^15) >> 16      Q1.32
   corner 0 at (i, iv,     iw    ):  W0 = (cv * T0 + 2^31) >> 32
   corner 1 at (i, iv + 1, iw    ):  W1 = (fv * T0 + 2^31) >> 32
   corner 2 at (i, iv,     iw + 1):  W2 = (cv * T1 + 2^31) >> 32
   corner 3 at (i, iv + 1, iw + 1):  W3 = (fv * T1 + 2^31) >> 32

A corner (u, v, w) is used only if 0 <= v < Nv, 0 <= w < Nw and its weight is
not zero. It is renamed back to (x, y, z) by the dominant axis. A corner weight
is an unsigned value with 24 fraction bits and is at most 2^24.

The forward sum of an event is S = sum of x[voxel] x W over the used corners
of all its steps, exact in 48 bits.

6.5 Ratio and scale
-------------------

The ratio unit turns the forward sum into a backprojection scale. FLOOR reads
back as at least one, so the reciprocal never sees zero.

.. code-block:: text

   ml  = mult * L                         exact
   fml = norm(ml)
   fp  = mul(fml, norm(S)) ;  fp.e = fp.e - 40 - IMG_FRAC
   fp  = add(fp, norm(add))               expected count, units of 2^-20
   if less(fp, norm(FLOOR)):
       fp = norm(FLOOR) ;  RATIO_CLAMPS += 1
   sc  = mul(fml, recip(fp)) ;  sc.e = sc.e + ACC_FRAC - 40

   if sc is zero:        (M, s) = (0, 0)
   else if -sc.e < 0:    (M, s) = (2^25 - 1, 0)
   else if -sc.e > 63:   (M, s) = (0, 0)
   else:                 (M, s) = (sc.m, -sc.e)

The increment of a corner is

.. code-block:: text

   P   = W * M
   inc = (s == 0) ? P : (P + 2^(s-1)) >> s
   inc = min(inc, 2^32 - 1)

and a corner whose increment is zero is not written. In real terms the
expected count is fp = mult L S 2^-(40 + IMG_FRAC) + add, all in units of
2^-20, and the increment is 2^ACC_FRAC times the system matrix element over
fp.

6.6 Accumulator
---------------

An increment adds into the accumulator of its voxel and saturates at
2^32 - 1, where the voxel stays. ACC_SATURATED counts the adds that take a
voxel from below 2^32 - 1 to 2^32 - 1, which is the number of voxels that
reached saturation and does not depend on the order of the adds, and the same
condition sets STICKY.ACC_SAT. Any increment, and any host write of a nonzero
byte to the accumulator, sets STATUS.ACC_DIRTY. A completed sweep and a CLEAR
clear it, and so does reset.

6.7 Update
----------

For each voxel the sweep computes

.. code-block:: text

   if STATUS.ACC_DIRTY was clear when the sweep started:  x_new = x
   else if invsens == 0:                                     x_new = 0
   else:
       P = x * acc * invsens
       x_new = (UPDATE_SHIFT == 0) ? P : (P + 2^(UPDATE_SHIFT-1)) >> UPDATE_SHIFT
       if x_new > 65535: x_new = 65535 ;  UPDATE_SATURATIONS += 1

and writes x_new to the image bank and the output stream and zero to the
accumulator. A sweep that starts with ACC_DIRTY clear passes the image through
unchanged, because an update with an empty accumulator would set the image to
zero for good. EMPTY_SUBSETS and STICKY.EMPTY_SUBSET are raised when such a
sweep starts. The accumulator word is still cleared. Software chooses
UPDATE_SHIFT = ACC_FRAC + the fraction bits of the inverse sensitivity image.

6.8 Precision
-------------

The formats above bound the error of a forward sum against a float64
projector on the same tables, registers and kernel, in which positions,
fractions, L and the TOF argument are exact and the table is interpolated
linearly. The bound is worked out below for one step, as a multiple of the
largest voxel x_max of the image, in the units of section 6.4 with a corner
weight of one written as one.

The reciprocal recip() is within 2^-23 of 1/D in relative terms, so the
residual of a slope is at most (2^17 + 1) D in magnitude and the corrected
slope s40 is within 1.02 x 2^-40 of dv/du. The record slope adds at most
2^-33. Crystal coordinates lie within 2^11 voxels, so a start position is
within 4 x 10^-9 voxel and a position after at most 127 further steps within
1.9 x 10^-8. The term 2^7 rounds the bilinear fraction, which adds at most
2^-25. Bilinear interpolation changes by at most x_max per voxel of movement
on each axis.

The TOF table of section 6.1 changes by at most 0.0144 per table unit. LF is
within 10^-8 of L in relative terms, because L0 and IL are within 7.6 x 10^-5
and one Newton step squares that error. A TOF argument therefore drifts by
2^-25 + 2^-30 TOF_SCALE at the start, by 2^-25 a step from the rounded tstep,
and by 10^-8 times its distance from the LOR midpoint in table units, which is
at most 128 + TOF_LIMIT x TOF_BIN x TOF_SCALE (986 units for TOF_LIMIT = 511,
a TOF_BIN of a quarter voxel and the TOF_SCALE of 200 ps and 2 mm voxels). The
interpolation fraction g and the rounding of t add 1.4 x 10^-8 and 3 x 10^-8.

.. table:: Error of one step, in units of x_max

   ============================================ ===================
   Source                                       Bound
   ============================================ ===================
   positions and bilinear fractions, two axes   9.8 x 10^-8
   TOF weight, 200 ps and 2 mm voxels           2.4 x 10^-7
   rounding of the four corner weights          1.2 x 10^-7
   sum                                          4.6 x 10^-7
   ============================================ ===================

A forward sum over n steps is therefore within 4.6 x 10^-7 n x_max of its
float64 value, and within 2.2 x 10^-7 n x_max without TOF. The record's L is rounded to 2^-17, which adds that much in
relative terms to mult x L x S. The relative target of 2^-10 is met wherever

.. code-block:: text

   S >= 4.8 x 10^-4 n x_max

FLOOR must be set at or above the expected count of this bound, that is
mult x L x 4.8 x 10^-4 x n x x_max in counts for the largest factor, length
and step count in use, so that every event below it is clamped rather than
trusted. With mult up to 1.25, L up to the square root of 3 and n up to the
largest image dimension, the rule needs 1.0 x 10^-3 N x_max counts, where N
is that dimension. An image of 16-bit voxels with IMG_FRAC fraction bits has
x_max below 2^(16 - IMG_FRAC), so the rule stays within the largest FLOOR of
16 counts for every image at IMG_FRAC 8 or more at the pnr size (N = 32) and
at IMG_FRAC 10 or more at the full size (N = 128). A factor up to the field
maximum of 16 needs four more fraction bits.

7 Control, Ordering and Errors
==============================

7.1 States
----------

The control unit has five states, read in STATUS.STATE.

.. table:: Control states

   ====== ======= ==========================================================
   Code   State   What happens
   ====== ======= ==========================================================
   0      IDLE    host memory and table access, no event taken
   1      RUN     events are screened, set up and projected
   2      DRAIN   no new word is taken, work in flight completes
   3      SWEEP   update sweep
   4      CLEAR   every accumulator word is written with zero
   ====== ======= ==========================================================

In IDLE the block waits until no host burst is open (section 8.2) and then
takes the first of these that applies, in this order: a pending CLEAR_ACC
moves to CLEAR, a pending FLUSH is served in IDLE until it ends (section 7.4),
and CTRL.RUN = 1 moves to RUN. CLEAR_ACC therefore always goes before RUN,
also when both are written in one write. A RUN written during CLEAR is applied
when CLEAR ends. CLEAR takes NVOX / 16 cycles, sets STICKY.CLEAR_DONE and
returns to IDLE.

7.2 Barrier and drain
---------------------

The screen is the barrier of the event path. It stops taking words (tready
low) after it has taken a subset-end marker, or when CTRL.RUN reads zero, at
the word boundary. Every word taken before the barrier closed is processed
normally. The marker travels in order behind the events ahead of it, and when
it leaves the dispatch the state moves to DRAIN. DRAIN waits until every lane,
queue, the ratio unit and every read-modify-write pipeline is empty. It then
moves to SWEEP if the marker's subset index was equal to SUBSET_NEXT, and to
CLEAR otherwise (section 7.5).

A lane frees the slot of every record it accepts, after its forward pass, its
ratio and its backward pass, at most COMPLETE_BOUND cycles after the accept,
so DRAIN ends within a bounded time. The bound is given by the terms below,
where M = BANKS / 4 is the number of banks per class and RATIO_LATENCY is the
ratio unit's latency from grant to result.

.. table:: Completion bound

   ============== =============================================================== ======
   Term           Formula                                                         Formal
   ============== =============================================================== ======
   W              LANES + M - 1 + (M - 1)(LANES - 1)(LANES + 2) / 2               2
   STEPS_MAX      largest of NX, NY and NZ                                        4
   END_F          12 + STEPS_MAX (4 W + 5)                                        64
   END_B          16 + STEPS_MAX (4 W + 5)                                        68
   RATIO_LATENCY  8 + AO_FNORM_LATENCY + 2 AO_FMUL_LATENCY + AO_RECIP_LATENCY     25
   COMPLETE_BOUND 4 (END_F + 1) + QUEUE_DEPTH W + RAM_LATENCY + 7 + 4 LANES + 1   587
                  + RATIO_LATENCY + 1 + 4 (END_B + 1)
   ============== =============================================================== ======

The constants 12 and 16 are the stepper stages (10), and the stepper and
increment stages (14), plus two, and 7 is the return register and output
register of the read path plus the five cycles from the last image return to
the completed forward sum. The bound is 36,403 cycles at the pnr size and
144,692 cycles at the full size. It is proved at the formal size by the lane
proof (``make formal``) and checked in every simulation.

When CTRL.RUN is cleared and no marker has been taken, the state moves to
DRAIN once every event taken before has left the dispatch, and from DRAIN to
IDLE. A marker already taken wins over a RUN clear: the sweep runs and the
state then moves to IDLE.

SWEEP ends after the last beat has been taken by the output stream. The state
then moves to RUN if CTRL.RUN is one and no framing error occurred in the
sweep, and to IDLE otherwise. SUBSET_NEXT advances by one at the end of
every sweep and wraps to zero on reaching SUBSET_COUNT (0 standing for 65536)
or after 65535. SWEEPS and STICKY.SWEEP_DONE count and mark every completed
sweep, and the barrier reopens in RUN.

7.3 Inverse sensitivity framing
-------------------------------

In SWEEP the block takes exactly NVOX / 16 beats of the inverse sensitivity
stream, one for each output beat, unless a beat with tlast set arrives early.
A sweep that passes the image through takes and checks the frame in the same
way.

* If tlast is set on a beat before the last, input for this sweep ends with
  that beat. The remaining voxels keep x, their accumulator words are still
  cleared, and no further beat is taken.
* If tlast is clear on the last beat, the sweep still ends there and uses that
  beat.

Either case increments FRAME_ERRORS, sets STICKY.FRAME_ERR and clears CTRL.RUN
when the sweep ends, for an early tlast as well, and the state then moves to
IDLE, so software can realign the stream with FLUSH before the next run. Such
a sweep still counts as completed (section 7.2). The sweep output stream is
framed correctly in both cases.

7.4 Flush
---------

Writing CTRL.FLUSH = 1 makes a flush pending. It is served in IDLE. While it
is served, ``s_axis_invsens_tready`` is high and beats are discarded up to and
including the next beat with tlast set, and the flush then ends.
STATUS.FLUSHING and CTRL.FLUSH read one while it is pending. A RUN waits for
the flush to end. A FLUSH written while a flush is pending or served is merged
into it, so one flush runs.

7.5 Subset index check
----------------------

Each subset-end marker carries a subset index, which must equal SUBSET_NEXT.
A marker with another index still drains the work ahead of it, but then no
sweep runs. The image banks keep their contents, the state passes through
CLEAR to IDLE, CTRL.RUN is cleared, SUBSET_ERRORS is incremented and
STICKY.SUBSET_ERR and STICKY.CLEAR_DONE are set. SUBSET_NEXT is left
unchanged, and software writes it before the next run. CTRL.RUN is cleared
when the drain ends and CLEAR starts. A RUN written after that, while CLEAR
still runs, is held as any RUN written during CLEAR and starts a run when
CLEAR ends, with SUBSET_NEXT as it stands.

7.6 Requests that meet
----------------------

The outcome wherever two requests meet on one address or resource is given
below.

.. table:: Concurrent requests

   ===================================== ==============================================
   Requests                              Outcome
   ===================================== ==============================================
   increments to one voxel               all are added, in any order, with the same
                                         result and the same saturation count
   several lanes ready for one record    any one takes it; the image does not depend
                                         on which
   lanes asking the ratio unit together  served in rotating order, free to the user
   AXI4 write and read bursts waiting    served one burst at a time; every burst
                                         taken hands the turn to the other
                                         direction and the write holds it after
                                         reset, so bursts alternate while both
                                         wait
   AXI4 read after a write burst         sees the written data once B was sent
   AXI4-Lite read and write together     both are served; the write takes effect
                                         on the edge that takes the later of its
                                         AW and W; a read whose address is taken
                                         on that edge or before returns the value
                                         before the write, and a read taken on any
                                         later edge returns the written value,
                                         whether or not B has been sent
   counter event and COUNTER_CLEAR       the clear wins and the event is not counted
   sticky set and a W1C write            the set wins and the bit stays one
   CLEAR_ACC and RUN pending together    CLEAR first, RUN after it ends
   RUN or CLEAR_ACC and an open burst    the command waits until the burst ends;
                                         no new burst is taken while a command
                                         is pending in IDLE
   subset marker and a RUN clear         the marker's sweep runs, then IDLE
   RUN written as one in the cycle the   the hardware clear wins and RUN reads zero
   hardware clears it
   a command written in the cycle its    the new command stays pending and is served
   predecessor is taken                  after it
   CLEAR_ACC written while CLEAR runs    a second CLEAR follows the running one
   SUBSET_NEXT written in the cycle the  the write wins and the advance is lost
   end of a sweep advances it
   RESYNC with words in the screen       the seeded flag clears, words taken on or
                                         before the edge that takes the later of
                                         the write's AW and W are judged by the
                                         old state, and the first good word taken
                                         on a later edge seeds E again
   ===================================== ==============================================

8 Host Interfaces
=================

8.1 Registers
-------------

The AXI4-Lite port takes one write and one read at a time and answers each
with OKAY or SLVERR. Registers are 32 bits wide and word aligned, and address
bits 1:0 are ignored. Byte strobes apply to every writable register. An
address that is not listed is answered with SLVERR, reads return zero and
writes have no effect. Writes to the registers marked "idle" and to the
tables are served only in IDLE. In any other state they are answered with
SLVERR and change nothing. Every register can be read at any time.

.. table:: Register map

   ======= ================== ==== ======= ==========================================================
   Offset  Name               Acc  Reset   Fields
   ======= ================== ==== ======= ==========================================================
   0x0000  ID                 RO   AOSM    0x414F534D
   0x0004  VERSION            RO           [31:16] MAJOR = 1, [15:0] MINOR = 1 (0x00010001)
   0x0008  HW_SIZE            RO           [7:0] NX, [15:8] NY, [23:16] NZ
   0x000C  HW_UNITS           RO           [3:0] LANES, [12:8] BANKS, [17:16] RAM_LATENCY,
                                           [24] build (0 recon, 1 sens)
   0x0010  CTRL               RW   0       [0] RUN, [1] CLEAR_ACC (W1S), [2] COUNTER_CLEAR (W1),
                                           [3] RESYNC (W1), [4] FLUSH (W1S)
   0x0014  STATUS             RO   0       [2:0] STATE, [4] BURST_OPEN, [5] FLUSHING,
                                           [6] SEQ_SEEDED, [7] ACC_DIRTY
   0x0018  STICKY             W1C  0       [0] SWEEP_DONE, [1] ACC_SAT, [2] UPDATE_SAT,
                                           [3] FRAME_ERR, [4] SUBSET_ERR, [5] CLEAR_DONE,
                                           [6] EMPTY_SUBSET
   0x001C  IRQ_ENABLE         RW   0       same bits as STICKY
   0x0020  RING_COUNT         idle 128     [7:0] rings in use, 1 to 128
   0x0024  CRYSTALS_PER_RING  idle 1024    [10:0] crystals per ring, 1 to 1024
   0x0028  NEAR_MIN           idle 1       [9:0] minimum in-ring distance, reads at least 1
   0x002C  TOF_LIMIT          idle 511     [8:0] largest accepted abs(tof)
   0x0030  GATE_MASK          idle 0xFFFF  [15:0] enabled gate tags
   0x0034  RESYNC_LENGTH      idle 8       [7:0] stale run length, reads at least 1
   0x0038  SUBSET_NEXT        idle 0       [15:0] index the next subset-end marker carries
   0x003C  SUBSET_COUNT       idle 1       [15:0] number of subsets, 0 stands for 65536
   0x0040  OPTIONS            idle 1       [0] TOF_EN
   0x0044  TOF_BIN            idle 0       [23:0] voxels along the LOR per TOF bin, Q8.16
   0x0048  TOF_WINDOW         idle 0       [23:0] 3 sigma in voxels, Q8.16
   0x004C  TOF_SCALE          idle 0       [23:0] TOF table entries per voxel, Q8.16
   0x0050  IMG_FRAC           idle 0       [4:0] fraction bits of an image voxel
   0x0054  ACC_FRAC           idle 0       [5:0] fraction bits of the accumulator
   0x0058  UPDATE_SHIFT       idle 0       [5:0] right shift of the update product
   0x005C  FLOOR              idle 1       [23:0] expected count floor, Q4.20, reads at least 1
   0x0060  SENS_SCALE         idle 0       [31:0] sens sweep numerator, read and written in
                                           both builds and used by the sens build only
   0x0070  TIME_LO            RO   0       time of the last time mark, bits 31:0
   0x0074  TIME_HI            RO   0       [15:0] time bits 47:32
   0x0100  counters           RO   0       section 8.3
   0x1000  TOF table          WO           128 words, [24:0] VALUE
   0x2000  in-ring table      WO           1024 entries of two words, x at 0x2000 + 8k,
                                           y at 0x2004 + 8k, [25:0] Q.14
   0x4000  ring table         WO           128 words, z at 0x4000 + 4k, [25:0] Q.14
   ======= ================== ==== ======= ==========================================================

VERSION gives the release of the block as a major and a minor number, and
both builds of release 1.1 read it as listed.
A write-1 bit (W1) acts once and reads zero. A write-1-to-set bit (W1S) stays
one while its command is pending or running. COUNTER_CLEAR clears every
counter. RESYNC clears the screen's seeded flag and stale run. Tables are write
only, a table read is answered with OKAY and zero data, and a table write
stores the whole word whatever its byte strobes. A write to a read-only
register is answered with OKAY and has no effect. Bits outside a register's
fields are ignored on write and read as zero. A write to a register whose
value is limited (RING_COUNT above 128, CRYSTALS_PER_RING above 1024,
NEAR_MIN, RESYNC_LENGTH or FLOOR of zero, RING_COUNT or CRYSTALS_PER_RING of
zero) stores the nearest legal value, and the limit applies to the field
value (RING_COUNT written with 0x100 stores 1). ``irq`` is the OR of STICKY
AND IRQ_ENABLE, from a flop. STICKY and ``irq`` show an event at most 16
cycles after the state change or pulse that caused it.

8.2 Image and accumulator port
------------------------------

The AXI4 port serves INCR bursts of 32-byte beats (AxSIZE = 5) of up to 256
beats. Address bits 4:0 are ignored. The image window starts at 0x000000 and
holds sixteen voxels a beat, beat k at 0x000000 + 32k for k below NVOX / 16.
The accumulator window starts at 0x800000 and holds eight 32-bit voxels a beat
(voxel j of the beat in bits 32j+31:32j), beat k at 0x800000 + 32k for k
below NVOX / 8. Write strobes act on single bytes.

The port serves one burst at a time. A burst is open from its address
handshake until its B response or its last R beat. Bursts are served only in
IDLE. A burst whose address is taken in any other state, whose AxSIZE is not 5
or whose AxBURST is not INCR is answered with SLVERR on its B response or on
every R beat and changes nothing. Every AXI4 rule is kept for such a burst:
all W beats are taken before B, and AxLEN + 1 R beats are sent, the last with
RLAST. A beat whose address lies outside both windows is an error beat: a
write beat is dropped and makes the B response SLVERR, and a read beat
returns zero with SLVERR. Read data is zero on SLVERR. BID and RID return the
burst's ID.

8.3 Counters
------------

Counters are 32 bits, saturate at 2^32 - 1 and are cleared by reset and by
CTRL.COUNTER_CLEAR. Counter n is at 0x0100 + 4n. A counter shows an event
at most 16 cycles after the word that caused it was taken, after the
pass-through sweep that caused it started (EMPTY_SUBSETS), or after the sweep
or drain step that caused it ended. EMPTY_RANGE is the exception, because the
step range is known only at the end of the LOR setup. It shows an event at
most RAM_LATENCY + 50 cycles after the LOR setup takes the event.

.. table:: Counters

   ==== ===================== ===========================================================
   n    Name                  Counts
   ==== ===================== ===========================================================
   0    WORDS_RECEIVED        words taken from the event stream
   1    EVENTS_ACCEPTED       event words that passed every check
   2    REJECT_CRC            words rejected as CRC
   3    REJECT_STALE          words rejected as stale
   4    REJECT_FORMAT         words rejected as format
   5    REJECT_CRYSTAL        events rejected as crystal range
   6    REJECT_TOF            events rejected as TOF range
   7    REJECT_NEAR           events rejected as near pairs
   8    REJECT_GATE           events rejected as gated out
   9    WORDS_LOST            words missing from the sequence (section 5.1)
   10   SUBSET_MARKERS        subset-end markers taken
   11   TIME_MARKS            time marks taken
   12   EMPTY_RANGE           accepted events with an empty step range
   13   RATIO_CLAMPS          events whose expected count was raised to FLOOR
   14   ACC_SATURATED         accumulator voxels that reached 2^32 - 1
   15   UPDATE_SATURATIONS    voxels whose update was limited to 65535
   16   FRAME_ERRORS          inverse sensitivity framing errors
   17   EMPTY_SUBSETS         sweeps that passed the image through
   18   SWEEPS                completed sweeps
   19   SUBSET_ERRORS         subset-end markers with a wrong index
   20   RESYNCS               sequence resynchronizations
   ==== ===================== ===========================================================

9 Sens Build
============

The sens build computes the inverse sensitivity image from a stream of LORs.
It screens and sets up events as the recon build does, except that the TOF
class and the TOF clip and weights are absent (t = 2^24 for every step). It
has no image banks, no forward pass and no ratio unit. The backprojection
scale of an event is sc = norm(mult * L) with sc.e increased by ACC_FRAC - 60,
converted to (M, s) as in section 6.5, so the accumulator holds 2^ACC_FRAC
times the sum of the system matrix elements. The scale of a LOR is written
SCALE_LATENCY = 5 cycles after a lane accepts it, and its backward pass can
start in the next cycle. At a subset-end marker the sweep writes one output
voxel for each accumulator voxel and clears the accumulator. It takes no
inverse sensitivity stream and has no pass-through. STATUS.ACC_DIRTY is kept
as in the recon build but does not change the sweep. The sens sweep counts no
EMPTY_SUBSETS or UPDATE_SATURATIONS and never sets STICKY.EMPTY_SUBSET or
STICKY.UPDATE_SAT. Its host memory port serves the accumulator window only,
so a beat addressed to the image window is an error beat (section 8.2) and is
answered with SLVERR and zero data.

.. code-block:: text

   if acc == 0: out = 0
   else:
       r = mul(norm(SENS_SCALE), recip(norm(acc)))
       if r is zero:   out = 0
       else if r.e >= 0: out = 65535
       else if -r.e > 63: out = 0
       else: out = min((r.m + 2^(-r.e - 1)) >> (-r.e), 65535)
