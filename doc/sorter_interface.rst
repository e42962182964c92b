.. ============================================================================
.. sorter_interface.rst : ports, words, rules and registers of the sorter
.. ============================================================================

=================================================
Anchoveta-OSEM Coincidence Sorter Specification
=================================================

1 Overview
==========

The coincidence sorter takes singles from several detector streams, merges
them into one time-ordered stream, groups the singles that fall within a
programmed coincidence window and writes prompt coincidences on one output
stream. A delayed window, opened a programmed delay after each prompt window,
finds delayed coincidences, which estimate the randoms and leave on a second
output stream. Both outputs use the event word of the Anchoveta-OSEM Interface
Specification (section 4), so the prompt stream can feed the kernel directly.

Every word read is checked, and every discarded word or group is counted. The
output words, their order and every counter are a function of the input
streams and the registers alone, never of the cycles in which words arrive or
leave, with the two exceptions of section 5.4 (timeouts) and section 10.2
(counter reads beside increments).

The block has one clock (aclk) and one active-low asynchronous reset
(aresetn). Times are in units of 1/64 ns (15.625 ps).

2 Parameters
============

The top module ``ao_sorter`` takes the parameters below.

.. table:: Top-level parameters

   ============== =============================================== ========= ==========
   Parameter      Meaning                                         Default   Range
   ============== =============================================== ========= ==========
   INPUTS         single streams                                  4         2, 4, 8
   MULT_MAX       singles held in one group                       4         2 to 15
   OPENER_DEPTH   openers held by the delayed window              32        4 to 255
   ============== =============================================== ========= ==========

3 Ports
=======

The ports are listed below. Every stream is AXI4-Stream with tdata, tvalid and
tready only. Stream N of the singles is the slice N of the packed single ports.

.. table:: Ports

   ======================== ===== ============ ==============================================
   Port                     Dir   Width        Meaning
   ======================== ===== ============ ==============================================
   aclk                     in    1            clock, 384 MHz
   aresetn                  in    1            asynchronous reset, active low
   s_axis_single_tdata      in    64 INPUTS    single and time words, stream N in bits 64N+63:64N
   s_axis_single_tvalid     in    INPUTS       word valid, bit N for stream N
   s_axis_single_tready     out   INPUTS       word taken, bit N for stream N
   m_axis_prompt_tdata      out   128          prompt coincidences and time marks
   m_axis_prompt_tvalid     out   1
   m_axis_prompt_tready     in    1
   m_axis_delayed_tdata     out   128          delayed coincidences
   m_axis_delayed_tvalid    out   1
   m_axis_delayed_tready    in    1
   s_axil_*                 \-    32 data      AXI4-Lite slave, 12-bit address, no prot signals
   irq                      out   1            level, any enabled STICKY bit set
   ======================== ===== ============ ==============================================

3.1 Reset
---------

aresetn is released through a two-flop synchronizer. While the synchronized
reset is asserted, and in the first cycle after it is released, every tready
of the block and the AXI4-Lite awready, wready and arready are low, so no port
takes a transfer while the logic behind it is in reset. A reset ends every
window, empties every FIFO and queue, clears every counter and register to its
reset value, sets both sequence counts to zero and returns every input, merge
node and window to its unseeded state. Words in flight are lost, and nothing
of them is counted. The partners of each port are reset with the block, or
hold their own valid and ready on that port low from before aresetn is
asserted until the block has left reset.

3.2 Stream conventions
----------------------

A transfer takes place on an edge where tvalid and tready are both high. An
output holds tvalid and tdata until the transfer. A stalled output never drops
a word: it fills the FIFOs behind it and finally holds tready low on the
inputs.

4 Words
=======

4.1 Single word
---------------

A single word has the fields below.

.. table:: Single word

   ======== ========== =========================================================
   Bits     Field      Meaning
   ======== ========== =========================================================
   63:62    kind       00 single, 01 time word, 10 and 11 reserved
   61:55    ring       ring of the crystal
   54:45    index      in-ring index of the crystal
   44:35    energy     energy in keV
   34:8     time       time in 1/64 ns, modulo 2^27
   7:0      crc        CRC-8 over bits 63:8
   ======== ========== =========================================================

The CRC-8 is the kernel's (polynomial 0x07, initial value 0xFF, no final
inversion, most significant bit first, no reflection), computed over bits
63:8. A time word carries only its time. Its ring, index and energy are
ignored, and it states that its stream will send nothing earlier.

4.2 Time comparison
-------------------

Times wrap every 2^27 units (2.1 ms). The difference of two times a and b is
d(a, b) = (a - b) mod 2^27, read as a signed 27-bit number, and a is later
than b when d(a, b) > 0. Any two times compared must therefore be within 2^26
units of each other. The streams must meet this bound: at any moment, the
times of the words that the inputs offer or hold, and of the elements held in
the block, and of the last element that the merge emitted, must lie within
2^26 - 1 units of each other, and DELAY + WINDOW + JUMP_MAX must stay below
2^26.

4.3 Output words
----------------

The sorter writes two kinds of word. An event word carries one coincidence in
the kernel's layout.

.. table:: Output event word

   ======== ========== =========================================================
   Bits     Field      Value
   ======== ========== =========================================================
   127:126  kind       00
   125:119  ring A     ring of crystal A
   118:109  index A    index of crystal A
   108:102  ring B     ring of crystal B
   101:92   index B    index of crystal B
   91:82    tof        signed TOF bin, positive towards crystal B (section 7.4)
   81:58    mult       MULT register
   57:34    add        ADD register
   33:30    gate       GATE register
   29:16    reserved   zero
   15:8     seq        sequence count of the stream
   7:0      crc        CRC-8 over bits 127:8, the kernel's
   ======== ========== =========================================================

A time mark is a marker word of the kernel, written on the prompt stream only.

.. table:: Time mark word

   ======== ========== =========================================================
   Bits     Field      Value
   ======== ========== =========================================================
   127:126  kind       01
   125:122  code       1
   121:64   reserved   zero
   63:16    time       48-bit time of the mark (section 6.3)
   15:8     seq        sequence count of the stream
   7:0      crc        CRC-8 over bits 127:8
   ======== ========== =========================================================

Each output stream has its own 8-bit sequence count. It is zero after reset,
goes into the word written and then advances by one (modulo 256) with every
word written on that stream. FLUSH does not change it.

5 Input Screen and Merge
========================

5.1 Screen
----------

Each input takes at most one word a cycle, and only while CTRL.RUN is one. A
word taken is checked in the order of the table below and counted in the
first class that fails, or as a single or a time word when none fails.

.. table:: Input checks

   ====== ========== ==================================================================
   Order  Counter    Failure
   ====== ========== ==================================================================
   1      CRC        CRC-8 mismatch
   2      KIND       kind 10 or 11
   3      RANGE      a single with ring >= RING_COUNT or index >= CRYSTALS_PER_RING
   4      ORDER      time order (section 5.2)
   5      ENERGY     a single with energy < E_LOW or energy > E_HIGH
   ====== ========== ==================================================================

Every word taken is counted exactly once, so for each input the words taken
equal SINGLES + TIME_WORDS + CRC + KIND + RANGE + ORDER + ENERGY. A word
rejected for CRC, kind or range changes nothing else. Singles and time words
that pass go on to the merge.

5.2 Time order
--------------

Each input keeps the time T of its last word in order and a seeded flag, both
cleared by reset and by FLUSH. A word that reaches check 4 while the flag is
clear is in order, seeds T with its time and sets the flag. Otherwise, with
d = d(time, T), the word is in order when 0 <= d <= JUMP_MAX, and T takes its
time. A word in order goes on to check 5. A single rejected for energy still
sets T.

A word with d < 0 or d > JUMP_MAX is an order failure. It is counted as ORDER
and T is kept, except as follows. The input counts the consecutive order
failures among the words that reach check 4 (a word rejected at checks 1 to 3
neither extends nor ends the run, and a word in order ends it). When a failure
makes the run RESYNC_LENGTH long, the input resynchronizes: the word is still
counted as ORDER, T takes its time, RESYNCS is incremented and the run starts
again from zero. RESYNC_LENGTH = 0 turns resynchronization off.

5.3 Merge order
---------------

Every element on the merged stream carries its input index, and the merge
emits elements in the order of the key {time, input index}, comparing times
by section 4.2 and the input index as an unsigned tie-break. Elements of one
input with equal times keep their stream order. The merged order is a function
of the streams alone and never of the cycle in which a word arrives.

The merge is a binary tree of two-way nodes. A node emits the head with the
smaller key when both sides hold one. When one side is empty and not quiet,
the node emits the other side's head only if no later element of the empty
side can have a smaller key: a head from the lower-index side passes an empty
higher-index side when its time is not later than the last time taken from
that side (the time of its last element, single or time word), and a head from
the higher-index side passes an empty lower-index side only when its time is
strictly earlier than the last time taken from that side. A side that has
taken nothing since reset or FLUSH blocks the other side.

5.4 Timeouts and late elements
------------------------------

A dead link must not stall the sorter, so every input has a timeout timer. The
timer counts the cycles in which CTRL.RUN is one, the input holds no element
and has none in its pipeline, and the merge cannot emit an element because of
that input (the merge waits on it). It holds while RUN is zero, and it is
cleared when the input delivers an element to the merge. When it reaches
TIMEOUT the input is marked quiet, TIMEOUTS is incremented, STICKY.TIMEOUT is
set and the timer is cleared. TIMEOUT = 0 turns timeouts off.

Every node treats a quiet side as later than any element, and a node whose
both sides are quiet and empty is quiet itself. The next element that a quiet
input delivers clears its mark. An element of an input is late when its key
is below the key of the last element emitted by any node on the path from
that input to the root. A late single is dropped at the input's leaf node,
LATE of its input is incremented and STICKY.LATE is set. A late time word is
dropped uncounted, because it carries no single. Elements of an input that
has never been quiet are never late, because their times never go back (a
resynchronization to an earlier time excepted, section 5.2).

A late element still clears the quiet mark and the timer of its input, but
it is not taken from its side, so the last time of that side (section 5.3)
stays as it was.

A node waits on an input only through the empty side that keeps it from
emitting, down to the input that side is waiting for, or to every input below
it that is empty and not quiet. When every input has stopped sending while
RUN is one, the merge still holds the element with the largest key, so it
waits on the inputs one after another. Every input but one is then marked
quiet exactly once, in an order that depends on cycles, and the merge ends up
holding nothing. The input left unmarked is the one whose last element has
the largest key, because the merge never waits on it. An input that has sent
nothing since reset or FLUSH counts as the smallest.

Timeouts depend on cycles. A directed case that causes one must therefore
leave the merge idle and waiting long enough that every timeout above has
certainly happened before a quiet input sends again. The quiet input must
then be the only one sending until its first element that is not late, so
that its late drops do not depend on cycles. Random cases keep TIMEOUT above
every gap that they make.

5.5 Balance
-----------

For each input, SINGLES - LATE singles reach the windows. The sum over all
inputs equals WINDOW_SINGLES once the block is empty.

6 Windows
=========

6.1 Prompt window
-----------------

The prompt window is non-paralyzable. A single that arrives while no group is
open opens one at its time t0 and becomes the opener. Every following single
with d(time, t0) <= WINDOW joins the group, so a single at exactly t0 + WINDOW
joins. The first element with d(time, t0) > WINDOW closes the group. A single
that closes a group opens the next one. A time word closes a group the same
way but opens none. The END element of a flush closes the open group. Every
single that reaches the window lies in exactly one group and increments
WINDOW_SINGLES.

A group holds its first MULT_MAX singles in merged order and a count. A
group with more than MULT_MAX singles is marked as overflowed, and the singles
past MULT_MAX are counted in WINDOW_SINGLES but not held.

Every opener is written into the opener queue of the delayed window when its
group opens. While the queue is full, a single that would open a group is
held (the merged stream stalls) until the queue has room. The queue is never
overwritten.

6.2 Delayed window
------------------

For each opener at time t0, the delayed window collects the singles of the
merged stream whose times t satisfy DELAY <= d(t, t0) <= DELAY + WINDOW, both
ends included. These singles are the opener's partners. The interval closes at
the first element (single, time word or END) with d(time, t0) > DELAY +
WINDOW, and the delayed group (the opener and its partners) goes to the
delayed pair former. Openers are more than WINDOW apart and DELAY > WINDOW, so
intervals never overlap, at most one interval is open at a time and delayed
groups leave in opener order. A delayed group holds the opener and the first
MULT_MAX - 1 partners, and more partners mark it as overflowed.

The delayed window takes the merged stream through its own FIFO, so it lags
the prompt window. The registers must hold WINDOW < DELAY <= (OPENER_DEPTH -
2) x WINDOW while RUN is one (section 8.3). Under this limit a full queue
always ends: the newest opener is later than the oldest interval's end, and
it has already entered the delayed FIFO, where it closes that interval.

END closes every interval still open or pending, in opener order, each with
the partners found so far.

6.3 Time marks
--------------

The merged stream carries a 48-bit time: the 27-bit time extended by a wrap
count. The wrap count is zero after reset and FLUSH and is incremented on
every merged element whose time, read as an unsigned number, is below that of
the element before it.

While MARK_SHIFT is not zero, the prompt window keeps the mark period index
B = floor(T48 / 2^MARK_SHIFT) of the last opener that it marked. The first
opener after reset, after FLUSH, or after MARK_SHIFT has been written with a
value other than the one in force when B was seeded, seeds B without a mark.
Writing MARK_SHIFT with its current value keeps B. Every later opener whose index differs from B writes
one time mark carrying B_new x 2^MARK_SHIFT into the prompt group stream
ahead of its own group, and B takes B_new. A mark therefore follows every
prompt whose opener is earlier and precedes every later one, and one mark is
written however many periods the gap spans. While MARK_SHIFT is zero no mark
is written and B stays unseeded.

7 Pairs
=======

7.1 Prompt groups
-----------------

A pair former takes one group and writes at most one pair a cycle. Each group
increments GROUPS and is handled by the first rule that applies.

.. table:: Prompt group outcomes

   ============================ ================ ===============================================
   Group                        Counter          Pairs
   ============================ ================ ===============================================
   overflowed                   OVERFLOWS        none
   one single                   LONE             none
   two singles                  none             the pair
   more, POLICY = 0 (discard)   MULT_DISCARD     none
   more, POLICY = 1 (all)       MULT_PAIRED      every pair (i, j), i < j, in the order
                                                 (0,1), (0,2), ..., (1,2), ... of the members
   more, POLICY = 2 (energy)    MULT_PAIRED      the two highest energies: first the highest,
                                                 then the highest of the rest, the earlier
                                                 member winning each tie
   ============================ ================ ===============================================

7.2 Delayed groups
------------------

Two singles inside one delayed interval are a prompt pair of each other, so a
delayed group is judged by its partners and every delayed pair contains the
opener. Each delayed group increments the delayed block's GROUPS and is
handled by the first rule that applies.

.. table:: Delayed group outcomes

   ============================ ================ ===============================================
   Group                        Counter          Pairs
   ============================ ================ ===============================================
   overflowed                   OVERFLOWS        none
   no partner                   LONE             none
   one partner                  none             opener with the partner
   more, POLICY = 0             MULT_DISCARD     none
   more, POLICY = 1             MULT_PAIRED      opener with each partner, in merged order
   more, POLICY = 2             MULT_PAIRED      opener with the highest-energy partner, the
                                                 earlier partner winning a tie
   ============================ ================ ===============================================

7.3 Geometry
------------

Each pair is checked alone, first against geometry and then against the TOF
range, and counted in the first that fails (GEOMETRY or TOF of its stream). A
pair fails geometry when its circular in-ring distance min(abs(index1 -
index2), CRYSTALS_PER_RING - abs(index1 - index2)) is below NEAR_MIN, or when
abs(ring1 - ring2) is above RING_DIFF_MAX.

7.4 Crystal order and TOF bin
-----------------------------

Crystal A is the single of the pair with the smaller value of {ring, index}
(ring in the upper bits). With equal crystals, A is the earlier member of the
group. For a delayed pair, the time of the partner is first reduced by DELAY
(modulo 2^27). With tA and tB the times of A and B after that, the time
difference is dt = d(tA, tB), and the TOF bin is

   bin = floor((dt x TOF_RECIP + 2^15) / 2^16)

with TOF_RECIP an unsigned Q4.16 number of bins per time unit, so the bin is
rounded to the nearest and halves go up. A bin outside [-512, 511] fails the
TOF range. The bin is positive when B is the earlier photon, that is towards
crystal B.

7.5 Order of the outputs
------------------------

Groups and pairs leave in opener order. The pairs of one group leave in the
order of the tables above. A time mark on the prompt stream sits between the
pairs of the groups on either side of it.

8 Control
=========

8.1 Run and flush
-----------------

CTRL.RUN opens the inputs. While RUN is zero the inputs are not ready, and the
elements already taken go on through the block. Clearing and setting RUN in
mid-stream loses and adds nothing, and causes no timeout, because the timers
hold while RUN is zero.

CTRL.FLUSH (write one to set) ends an acquisition and is taken only while RUN
is zero. While FLUSH is pending, every input returns to its unseeded state,
clears its quiet mark and its timeout timer, and ends its run of order
failures (section 5.2). While FLUSH is pending, the merge treats every input
that holds nothing as if it had sent a time word later than any other, so it
emits everything it holds, and one END element follows once the inputs and
the merge hold nothing. END closes the open prompt group and every pending
delayed interval, drains every FIFO and pair former to the outputs, and
returns every node and window to its unseeded state (the wrap count and the
mark index included). END itself writes no output word. When both formatters
have taken END, FLUSH clears itself and STICKY.FLUSH_DONE is set.

8.2 Counter clear
-----------------

CTRL.COUNTER_CLEAR (write one, reads zero) clears every counter and the high
word latch in one cycle. It is taken only while RUN is zero, no FLUSH is
pending and the block is empty (STATUS.EMPTY), so that the counters balance
across a clear.

8.3 Refused writes
------------------

A write that is refused changes nothing, answers SLVERR and sets
STICKY.CONFIG_ERROR. The writes below are refused.

.. table:: Refused writes

   ============================== ================================================================
   Register                       Refused when
   ============================== ================================================================
   CTRL with FLUSH = 1            the written RUN bit is one, or RUN is one
   CTRL with COUNTER_CLEAR = 1    the written RUN bit is one, RUN is one, FLUSH is pending or the
                                  block is not empty
   CTRL with RUN = 1              FLUSH is pending, or RUN is zero and the limit WINDOW < DELAY <=
                                  (OPENER_DEPTH - 2) x WINDOW fails
   configuration (0x020 to 0x060) RUN is one, FLUSH is pending or the block is not empty
   POLICY                         the value is 3
   unmapped address               always (reads also answer SLVERR with zero data)
   ============================== ================================================================

The conditions are those before the write, and a CTRL write that fails
one of them is refused as a whole. A CTRL write with RUN = 0 and neither
FLUSH nor COUNTER_CLEAR set is always taken. Writes to read-only registers
and counters are ignored and answer OKAY. The block is empty when every input,
node, window, queue, FIFO, pair former and formatter holds nothing, which
includes an open prompt group. After a run without FLUSH the block is
therefore not empty, and FLUSH must come before a configuration write or a
counter clear.

8.4 Requests that meet
----------------------

The outcomes below hold wherever requests meet on one resource.

.. table:: Requests that meet

   ================================================ =========================================================
   Case                                             Outcome
   ================================================ =========================================================
   equal times on several inputs, in any cycles     merged in input index order (section 5.3)
   equal times within one input                     merged in stream order
   a single at exactly t0 + WINDOW                  joins the group
   a single at exactly t0 + DELAY or + DELAY +      is a partner
   WINDOW
   a quiet input's late word                        dropped at its leaf, LATE if a single (section 5.4)
   FLUSH with work in flight                        everything taken is processed and written, then END
   COUNTER_CLEAR or a configuration write while     refused (section 8.3)
   busy
   counter increment on the edge of a low-word read the read returns the value before or after it, either
   register write and read of it on the same edge   the read returns the old value (section 10.1)
   reset in mid-stream                              section 3.1, and no transfer in the release cycle
   ================================================ =========================================================

9 Interrupt
===========

irq is high while any bit of STICKY & IRQ_ENABLE is set. STICKY bits are set
by the events below and cleared by writing one to them.

.. table:: STICKY bits

   ===== ============== ==========================================================
   Bit   Name           Set by
   ===== ============== ==========================================================
   0     FLUSH_DONE     a FLUSH that has ended
   1     TIMEOUT        any input marked quiet
   2     LATE           any late single dropped
   3     SATURATED      an increment that brings a counter to 2^48 - 1
   4     CONFIG_ERROR   any refused write (section 8.3)
   ===== ============== ==========================================================

10 Registers
============

10.1 Register map
-----------------

The registers are 32 bits wide at the addresses below. Bits not listed read
zero and are ignored on write, and address bits 1:0 are ignored. Byte strobes
apply to every writable register: a byte whose strobe is low keeps its value,
and its write-one bits (FLUSH, COUNTER_CLEAR and STICKY) are written as zero.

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
   0x000   ID                 RO     0x414F5343   "AOSC"
   0x004   VERSION            RO     0x00010001   [31:16] major 1, [15:0] minor 1
   0x008   HW_CONFIG          RO                  [3:0] INPUTS, [7:4] MULT_MAX, [15:8] OPENER_DEPTH
   0x00C   CTRL               RW     0            [0] RUN, [1] FLUSH (W1S, reads 1 while pending),
                                                  [2] COUNTER_CLEAR (W1S, reads 0)
   0x010   STATUS             RO                  [0] EMPTY, [1] FLUSHING, [15:8] quiet mark of input N
                                                  in bit 8 + N
   0x014   STICKY             W1C    0            section 9
   0x018   IRQ_ENABLE         RW     0            [4:0] one bit for each STICKY bit
   0x020   WINDOW             cfg    301          [15:0] coincidence window, time units (4.7 ns)
   0x024   DELAY              cfg    6400         [19:0] delayed window offset, time units (100 ns)
   0x028   E_LOW              cfg    350          [9:0] lowest energy taken, keV
   0x02C   E_HIGH             cfg    650          [9:0] highest energy taken, keV
   0x030   RING_COUNT         cfg    128          [7:0] rings in use
   0x034   CRYSTALS_PER_RING  cfg    1024         [10:0] crystals in each ring
   0x038   NEAR_MIN           cfg    0            [9:0] smallest circular in-ring distance of a pair
   0x03C   RING_DIFF_MAX      cfg    127          [6:0] largest ring difference of a pair
   0x040   POLICY             cfg    0            [1:0] 0 discard, 1 every pair, 2 best energy
   0x044   TOF_RECIP          cfg    0x10000      [19:0] TOF bins per time unit, unsigned Q4.16
   0x048   MULT               cfg    0x100000     [23:0] mult field of every event word
   0x04C   ADD                cfg    0            [23:0] add field of every event word
   0x050   GATE               cfg    0            [3:0] gate field of every event word
   0x054   MARK_SHIFT         cfg    0            [4:0] time mark period 2^MARK_SHIFT, 0 for none
   0x058   TIMEOUT            cfg    65536        [23:0] input timeout in cycles, 0 for none
   0x05C   JUMP_MAX           cfg    0x100000     [25:0] largest forward step of an input's time
   0x060   RESYNC_LENGTH      cfg    4            [7:0] order failures that resynchronize, 0 for none
   0x400   counters           RO                  section 10.2
   ======= ================== ====== ============ =====================================================

"cfg" registers are read-write under the rules of section 8.3.

10.2 Counters
-------------

Every counter is 48 bits wide, counts up by one on each event and saturates
at 2^48 - 1. Counter k has its low word at 0x400 + 8k and its high word at
0x404 + 8k. A read of a low word returns bits 31:0 and latches bits 47:32 of
the same counter. A read of the high word of counter k returns the latched
bits when the last low-word read was of counter k, and the live bits 47:32
otherwise. A counter read on the edge of an increment returns either value.

Input N owns counters k = 16N + c for the classes c below. Counters of inputs
at or above INPUTS, and classes 10 to 15, are unmapped.

.. table:: Input counters

   ===== ============ =============================================================
   c     Name         Counts
   ===== ============ =============================================================
   0     SINGLES      singles that passed the screen
   1     TIME_WORDS   time words that passed the screen
   2     CRC          words rejected for CRC
   3     KIND         words rejected for a reserved kind
   4     RANGE        singles rejected for crystal range
   5     ORDER        words rejected for time order
   6     ENERGY       singles rejected for energy
   7     TIMEOUTS     times the input was marked quiet
   8     RESYNCS      resynchronizations
   9     LATE         late singles dropped at the merge
   ===== ============ =============================================================

The global counters are k = 128 + g. Counters 146 and up are unmapped.

.. table:: Global counters

   ===== ======================= ======================================================
   g     Name                    Counts
   ===== ======================= ======================================================
   0     PROMPT_GROUPS           prompt groups closed
   1     PROMPT_LONE             prompt groups of one single
   2     PROMPT_MULT_DISCARD     prompt multiples discarded by POLICY
   3     PROMPT_MULT_PAIRED      prompt multiples that gave pairs by POLICY
   4     PROMPT_OVERFLOWS        prompt groups over MULT_MAX
   5     PROMPT_GEOMETRY         prompt pairs rejected for geometry
   6     PROMPT_TOF              prompt pairs rejected for the TOF range
   7     PROMPTS                 prompt event words written
   8     DELAYED_GROUPS          delayed groups closed
   9     DELAYED_LONE            delayed groups with no partner
   10    DELAYED_MULT_DISCARD    delayed multiples discarded by POLICY
   11    DELAYED_MULT_PAIRED     delayed multiples that gave pairs by POLICY
   12    DELAYED_OVERFLOWS       delayed groups over MULT_MAX - 1 partners
   13    DELAYED_GEOMETRY        delayed pairs rejected for geometry
   14    DELAYED_TOF             delayed pairs rejected for the TOF range
   15    DELAYEDS                delayed event words written
   16    TIME_MARKS              time marks written
   17    WINDOW_SINGLES          singles that reached the prompt window
   ===== ======================= ======================================================
