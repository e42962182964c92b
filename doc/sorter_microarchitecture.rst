.. ============================================================================
.. sorter_microarchitecture.rst : units and pipelines of the sorter
.. ============================================================================

=====================================================
Anchoveta-OSEM Coincidence Sorter Microarchitecture
=====================================================

1 Units
=======

The sorter is built from the units below, each in its own file, wired by the
top ``ao_sorter``. It shares the reset synchronizer and the RAM wrapper with
the kernel and uses nothing else of it.

.. table:: Units

   ====================== ================================================= ===================
   Module                 Job                                               Rate
   ====================== ================================================= ===================
   ao_sorter_input        CRC, kind, range, order, energy, timeout          one word a cycle
   ao_sorter_merge        merge tree of two-way nodes, late drops           one element a cycle
   ao_sorter_merge_node   one two-way node with its side FIFOs              one element a cycle
   ao_sorter_window       prompt window, groups, openers, time marks        one element a cycle
   ao_sorter_delayed      opener queue, delayed intervals                   one element a cycle
   ao_sorter_queue        first-word-fall-through queue, flops or RAM       two words a cycle out
   ao_sorter_pair         policy, geometry, TOF bin, crystal order          one pair a cycle
   ao_sorter_format       event and mark words, sequence count, CRC         one word a cycle
   ao_sorter_regs         AXI4-Lite registers, counters, run and flush      one access at a time
   ao_axil_slave          AXI4-Lite handshakes and responses                one access at a time
   ====================== ================================================= ===================

2 Input Screen
==============

Each input has its own ``ao_sorter_input``, which screens one word a cycle in
two stages and holds the words that pass in a four-entry output buffer. The
stages are listed below. A word taken on one edge is offered to the merge
three cycles later and its counter pulse leaves in the same cycle.

.. table:: Input screen stages

   ======= ===========================================================================
   Stage   Work
   ======= ===========================================================================
   s1      CRC-8 over bits 63:8 (one XOR tree per CRC bit), kind, crystal range and
           energy window, and the upper end time + JUMP_MAX of the forward step
   s2      time order against the last time T and its step end, resynchronization
           run, class of the word, push into the output buffer
   s3      registered counter pulses, one per class, and the TIMEOUTS pulse
   ======= ===========================================================================

The order check is the only loop of the screen. The word is in order when
neither (time - T) nor (T + JUMP_MAX - time) is negative, so the loop is two
27-bit subtractions side by side and the load of T and of its step end, which
stage s1 has already computed for the word. The failure run counter saturates
at 255 so that it never wraps.

tready is high while RUN is one and the words in s1, s2 and the buffer leave
room in the buffer, so no stage ever stalls. The buffer needs four entries to
take a word every cycle, because tready looks at the registered occupancy: in
steady flow s1, s2 and the entry being delivered are all occupied. FLUSH
clears the seeded flag, T and the failure run only once s1 and s2 are empty,
so the words taken before RUN was cleared are screened against the state
they were sent under.

The timeout timer counts while RUN is one, the input is idle (s1, s2, the
buffer and the counter stage are empty), the merge waits on the input and the
input is not quiet. It is a 24-bit counter compared with TIMEOUT. Delivering
an element to the merge, and FLUSH, clear the timer and the quiet mark.

3 Merge Tree
============

3.1 Structure
-------------

The merge is a binary tree of INPUTS - 1 nodes of ``ao_sorter_merge_node``,
numbered as a heap from the root at 1. Child c = 2n + s of node n on side s is
node c when c is below INPUTS and input c - INPUTS otherwise, so the left side
of every node holds the lower input indices and a tie of times goes left.
The merge attaches the input index to every element at the leaf. The root
writes into a two-entry output buffer whose registered head drives the merged
stream.

Each side of a node has a FIFO of three entries: a registered head and a body
of two behind it. A side is ready when it is not full, read from registered
state only, so no ready signal runs through the tree. Two entries would keep a
side flowing, and the third absorbs the cycles in which the node takes the
other side. With four inputs offering elements every cycle, the root emits
one element a cycle.

An element delivered by an input on one edge is in the leaf head in the next
cycle and climbs one level a cycle, so it is offered on the merged stream
LEVELS + 1 cycles after its delivery (three at four inputs) when nothing
blocks it, and six cycles after its word was taken.

3.2 Node loop
-------------

Every cycle each node decides from its registered heads alone:

- both heads present: the smaller key, with the right head taken only when
  its time is strictly earlier;
- one head present and the other side empty and quiet: that head;
- one head present and the other side empty and not quiet: the left head when
  its time is not later than the last time taken from the right, and the
  right head when its time is strictly earlier than the last time taken from
  the left;
- a leaf head that is late: dropped.

The emitted head is popped and pushed into the parent side in the same cycle,
if the parent side is ready. The loop is therefore a 27-bit modular
subtraction of two registered heads (three of them side by side, for the
compare and both pass rules, plus the two late compares in a leaf, each one
30-bit subtraction of the keys), a few
gates of decision, and the select of the head register's next value from the
body or from the side input. The subtraction takes about 1.1 ns of the
2.6 ns period at the ASAP7 slow corner, which leaves room for the decision,
the fanout of the pop to the 59 head bits and the write into the parent.
Synthesis at the default parameters (``make synth-sorter``) estimates the
longest merge path, from a floor through a leaf's late check into its side
FIFO, at 149 ps inside the period before repair. Layout decides the timing.

A node is quiet when both of its sides are empty and quiet. The quiet flag of
a leaf side is the input's quiet mark while that input offers nothing, so a
node stops passing a quiet side in the same cycle as a word of that input
reaches its output buffer. The quiet flags run up the tree through two gates
a level and do not touch the compares. A head emitted over an empty quiet
side also counts as the last time taken from that side, so that after a long
quiet time the pass rule never compares times more than the tree depth apart.

3.3 Late elements and floors
----------------------------

Every node keeps the key of the last element it emitted, and a floor register
that holds the later of that key and the floor of its parent. Both are
compared from registers, one level a cycle. A leaf judges its head against
its own last key and against its parent's floor, and drops it when it is below
either. Between emissions a node's own key follows its floor, so every key a
node holds stays within a few cycles of the merged stream.

Without a quiet side, an element that is not below the leaf's own key is not
below the last key of any node above it, because every node emits in key
order and passes an empty side only below its last time. Only a pass over a
quiet side can raise a floor above an element still to come. An emission of
the root reaches a leaf's view LEVELS cycles later, and one of any lower node
sooner. A leaf side therefore holds its head until LEVELS cycles after the
last cycle in which its input was quiet, and only then judges it, so the late
check sees every pass that the quiet mark allowed.

A late single gives a registered LATE pulse of its input, one cycle after the
drop. A late time word is dropped without a count.

3.4 Waits, drain and END
------------------------

A side is waited on when it is empty and not quiet and either the other head
cannot pass it or the node itself is waited on and holds nothing else. The
wait runs down from the blocked node to the leaves and is registered once per
input (``mg_wait``), so the input timers see it one cycle late.

While FLUSH is pending, the leaf side of every input that is idle is taken as
quiet. An input that runs ahead of silent inputs can then pass on its
elements and empty in turn, and an idle input stays idle because the inputs
are not ready under FLUSH. The nodes drain in key order, because a side only
counts as quiet once its whole subtree is empty. When every input is idle,
the tree is empty and the output buffer has room, the merge writes one END element and returns every node to its
unseeded state (no last time, no last key, no floor). It writes nothing more
until FLUSH clears.

4 Registers and Counters
========================

4.1 Register port
-----------------

The AXI4-Lite port is the kernel's front end ``ao_axil_slave`` (Anchoveta-OSEM
Microarchitecture, section 4.8) at READ_LATENCY 1, with the register decode
of ``ao_sorter_regs`` behind it. It takes one write and one read at a time.
The write address and data are held apart until both have arrived, the write
takes effect on the next edge, and the response follows it. awready and wready stay low until
the response has been taken, so two writes take effect at least three cycles
apart. A read goes through three stages: the address is held, then the
register value and the counter selected by the address are registered, and
then the response is written with the high-word latch applied. R follows the
AR transfer by three cycles. Every ready output is held low in reset and in
the release cycle by a flop that sets one cycle after reset ends.

The write decision compares only registers and ``st_empty``. The delay limit
WINDOW < DELAY <= (OPENER_DEPTH - 2) x WINDOW is kept as a registered flag:
the product of WINDOW and the constant OPENER_DEPTH - 2 is registered, and the
flag is registered from it. Because writes are three cycles apart, a write of
RUN = 1 always sees the flag of the WINDOW and DELAY in force.

4.2 Counters
------------

Every mapped counter is a 48-bit flop register with its own incrementer, which
stops at 2^48 - 1. Each takes at most one increment pulse a cycle, from
``cnt_input_inc`` or ``cnt_global_inc``. The global pulses come from across
the block and are registered on arrival, and a pulse still in that register
keeps STATUS.EMPTY low, so that a clear never falls between an event and its
count. COUNTER_CLEAR clears every counter on the edge of its write. STICKY.SATURATED is set by an increment from 2^48 - 2. The
counters in use are listed below.

.. table:: Counter flops

   ===================== ============================ ==========================================
   Counters              Number                       Source
   ===================== ============================ ==========================================
   input classes 0 to 8  9 x INPUTS                   input screen, registered pulses
   input class 9 (LATE)  INPUTS                       merge leaves, registered pulses
   global                18                           windows, pair formers, formatters,
                                                      registered here
   ===================== ============================ ==========================================

Counter k of the register map is the flop ``u_regs.g_counter[k].g_flop.count_q``
under the top ``ao_sorter``. A testbench that needs a counter near saturation
deposits its value there while the block is idle. Unmapped slots have no
``g_flop`` block.

The read selects one of the 146 counter slots by a mux tree into a 48-bit
register in the second read stage, so the mux has a whole cycle. The
high-word latch keeps bits 47:32 and the slot of the last low-word read, and
COUNTER_CLEAR empties it.

4.3 Run and flush
-----------------

RUN and FLUSH are flops driven to the units as ``cfg_run`` and
``cfg_flush``. A flush ends when both formatters have pulsed END since it
started, in either order or on the same edge. That edge clears FLUSH and sets
STICKY.FLUSH_DONE. irq is the OR of STICKY and IRQ_ENABLE, taken from flops.

5 Prompt Window
===============

The prompt window (``ao_sorter_window``, prefix ``win_``) has two stages. The
element register (stage 0) takes one merged element a cycle and computes the
two values that the decision needs from it: the end time t + WINDOW that the
element would give a group it opens, and its 48-bit time. The wrap count and
its successor are both held, so that the stage only selects between them. The
decision stage (stage 1) compares the element with the end time of the open
group by one 27-bit subtraction, opens, joins or closes the group, and pushes
the closed group, a time mark or END into an eight-entry group buffer.

.. table:: Prompt window stages

   ========= ============================================ ==========================
   Stage     Work                                         Registers
   ========= ============================================ ==========================
   0         element, t + WINDOW, wrap count              ``win_elem_s0``, ``win_end_s0``, ``win_wrap_s0``
   1         close, open or join, mark test, opener out   open group, mark index
   buffer    eight group items                            ``win_out_item``
   ========= ============================================ ==========================

An element waits in stage 0 when the group buffer cannot take the items it
pushes (a closed group and a mark, or a closed group and END), or when it
would open a group and the opener queue is full. The buffer depth
(GROUP_DEPTH, a unit parameter) rides out the cycles that the pair former
spends on a multiple under the take-all policy, so that the window keeps
taking one element a cycle. Because the element is held in stage 0 and not at
the fork, it has already entered the delayed window's element FIFO when it
waits for the queue, which is what ends the wait (section 6). The opener is offered on ``op_valid`` only when the element can
otherwise advance, so it is written exactly once, in the cycle its group
opens.

A group item leaves the window one cycle after the element that closes the
group is decided, so a single reaches the pair former three cycles after it
is taken, plus the time its group stays open. The time mark index is kept as
the opener's 48-bit time with the bits below MARK_SHIFT cleared, so the mark
test is a masked 48-bit compare and needs no shifter.

The decision loop runs from the open group's end time and the stage 0
element through one 27-bit subtraction and the open, join and close select
back to the group registers and the buffer write enables. The mark compare
(a mask, an XOR and a 48-input OR) runs beside the subtraction. A 32-bit add
takes 1.1 ns at the slow corner, which leaves the selects and the fan-out to
the member registers about 1.5 ns of the 2.6 ns cycle.

6 Delayed Window
================

The delayed window (``ao_sorter_delayed``, prefix ``dly_``) takes the merged
stream through its own element FIFO and keeps the openers in the opener
queue. Both are first-word-fall-through queues (``ao_sorter_queue``). The
interval being filled is held in registers, and the queue head is tested in
the same cycle, so an element that closes one interval can join the next
without a lost cycle.

.. table:: Delayed window storage

   ============== ============== ============ ==========================================
   Storage        Depth          Width        Reason
   ============== ============== ============ ==========================================
   element FIFO   16             56 bits      absorbs delayed-side stalls and sets the
                                              stall bound below
   opener queue   OPENER_DEPTH   108 bits     opener, interval start and end, one entry
                                              per opener whose interval has not closed
   group buffer   8              group item   rides out the delayed pair former's
                                              multiples, two items a cycle in
   ============== ============== ============ ==========================================

A queue entry holds the opener and both ends of its interval, t0 + DELAY and
t0 + DELAY + WINDOW, computed by a two-input and a three-input adder when the
opener is written. Every interval test is therefore one subtraction. With the
default OPENER_DEPTH of 32 the queue holds 3,456 bits in flops. A queue over
4,096 bits (OPENER_DEPTH of 38 or more) goes behind ``ao_ram_1r1w``, and a
three-entry prefetch buffer in flops hides the RAM's read cycle, so the head
is offered at most two cycles after it is written.

Each cycle the element at the FIFO head is tested against the open interval
and against the two oldest queue entries (the head and the entry behind it).
Intervals are short beside the gaps between singles, so an element often
passes two interval ends at once. The head's interval then holds no element,
and its group (the opener alone) is written beside the open group. The table
below gives the step taken when the element is past the open interval or no
interval is open.

.. table:: Delayed window step

   ================================= ===========================================================
   Queue                             Step
   ================================= ===========================================================
   empty                             open group written, element taken (END writes the END
                                     item)
   element not past the head         open group written, head loaded, element taken, a partner
                                     if it lies in the head's interval
   element past the head, one entry  open group and the head's lone group written, element
                                     taken (END waits a cycle)
   element past the head, two or     open group and the head's lone group written, second entry
   more entries                      loaded, element taken unless also past it
   ================================= ===========================================================

An element that is not past the open interval is taken, as a partner if it
lies in it. END is past every interval, so it closes the open one and every
pending one, two a cycle, before the END item. Without the second entry the
delayed side would lose a cycle each time an element passed two interval
ends. An opener that follows an END waits
(``op_ready`` low) until the delayed side has taken that END, so END closes
only the intervals of its own acquisition.

The opener of a group is written into the queue in the cycle the prompt window
decides it, and the element after it enters the delayed FIFO at the end of
that cycle at the earliest. The delayed side reads the FIFO a cycle later, so
every opener is in the queue before any element of its interval is tested.

A full queue stalls the prompt window with the new opener in its stage 0 and
already in the element FIFO. Under the register limit, that opener lies past
the oldest interval. Each cycle in which the delayed group buffer has room for
two items, the delayed side either takes an element or pops the queue head,
which frees an entry. The stall therefore ends within ELEM_DEPTH + 3 such
cycles (19 at the default sizes), one for each element ahead of the opener,
one for the pop, one for ``op_ready`` and one for a prefetch refill. Cycles in which the
delayed pair former holds the buffer full extend the stall by their number.
The bound is asserted in the delayed window's checker and proved at the formal
size by the delayed window proof.

The loop of this unit runs from the FIFO head and the held interval through
six parallel 27-bit subtractions (two against the open interval and two
against each queue entry tested), the step select, and back to the interval
registers, the queue read pointer and the FIFO read pointer. With the flop
queue each tested entry is a 32-to-1 read multiplexer ahead of the
subtractions.

7 Pair Former
=============

The pair former (``ao_sorter_pair``, prefixes ``g_`` and ``p1_`` to ``p3_``) holds
one group in its group stage and issues at most one pair a cycle into a
three-stage pipeline that cannot stall. A group that gives no pair (a lone
single, an overflow, a discarded multiple) and a mark or END item leave the
group stage in one cycle, so the block keeps up with one single a cycle.

.. table:: Pair former stages

   ========= ================================================================
   Stage     Work
   ========= ================================================================
   group     energy ranks, outcome, pair enumeration, member select, pulses
   1         crystal order, time difference (less DELAY for a delayed pair),
             ring and index distances
   2         circular distance and ring limit, two 17 x 10 partial products
   3         sum and rounding, TOF range, outcome pulses, FIFO write
   ========= ================================================================

The energy ranks compare every pair of members once: a member is the highest
when no other member beats it and the runner-up when exactly one does, a tie
going to the earlier member. A delayed group ranks only its partners.

Members of one group lie within WINDOW of each other, and a delayed partner
less DELAY lies within WINDOW of its opener, so the time difference fits 17
signed bits. The 17 x 20 TOF multiply is split over the two 10-bit halves of
TOF_RECIP, each product about as deep as a 16 x 16 multiply (1.5 ns at the
slow corner), and the halves are added with the rounding constant in the next
stage. A pair enters the pipeline only when the six-entry output FIFO has room
for it and for everything in flight, so three stages in flight and a FIFO
drained every cycle keep the full rate. A pair appears at the output three
cycles after it is issued.

The only loop is the group stage's enumeration, a 4-bit index pair and its
compare with the group count, and the FIFO credit compare.

8 Output Formatter
==================

The formatter (``ao_sorter_format``, prefix ``fmt_``) builds the word from the
pair item, the MULT, ADD and GATE registers and the stream's sequence count,
computes the CRC-8 over bits 127:8 with one XOR tree per CRC bit (the matrix
is built at elaboration from the serial register in the shared leaf
``ao_crc8``, which the kernel's event screen and the input screens also
use), and loads the output register in the same cycle. The sequence count
advances with every word loaded, and ``fmt_word`` or ``fmt_mark`` pulses as
the word is transferred. END is taken only when the output register is empty,
so ``fmt_end`` marks a stream that has drained.

The loop is the sequence count into the CRC tree and back to the output
register: eight bits of an 8-bit incrementer and seven levels of XOR.

9 Timing
========
