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
   ao_sorter_queue        first-word-fall-through queue, flops or RAM       one word a cycle
   ao_sorter_pair         policy, geometry, TOF bin, crystal order          one pair a cycle
   ao_sorter_format       event and mark words, sequence count, CRC         one word a cycle
   ao_sorter_regs         AXI4-Lite registers, counters, run and flush      one access at a time
   ====================== ================================================= ===================

2 Input Screen
==============

3 Merge Tree
============

4 Registers and Counters
========================

5 Prompt Window
===============

The prompt window (``ao_sorter_window``, prefix ``win_``) has two stages. The
element register (stage 0) takes one merged element a cycle and computes the
two values that the decision needs from it: the end time t + WINDOW that the
element would give a group it opens, and its 48-bit time. The wrap count and
its successor are both held, so that the stage only selects between them. The
decision stage (stage 1) compares the element with the end time of the open
group by one 27-bit subtraction, opens, joins or closes the group, and pushes
the closed group, a time mark or END into a two-entry group buffer.

.. table:: Prompt window stages

   ========= ============================================ ==========================
   Stage     Work                                         Registers
   ========= ============================================ ==========================
   0         element, t + WINDOW, wrap count              ``win_elem_s0``, ``win_end_s0``, ``win_wrap_s0``
   1         close, open or join, mark test, opener out   open group, mark index
   buffer    two group items                              ``win_out_item``
   ========= ============================================ ==========================

An element waits in stage 0 when the group buffer cannot take the items it
pushes (a closed group and a mark, or a closed group and END), or when it would
open a group and the opener queue is full. Because the element is held in
stage 0 and not at the fork, it has already entered the delayed window's
element FIFO when it waits for the queue, which is what ends the wait
(section 6). The opener is offered on ``op_valid`` only when the element can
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
   group buffer   2              group item   one item a cycle at full rate
   ============== ============== ============ ==========================================

A queue entry holds the opener and both ends of its interval, t0 + DELAY and
t0 + DELAY + WINDOW, computed when the opener is written (DELAY + WINDOW is
registered). Every interval test is therefore one subtraction. With the
default OPENER_DEPTH of 32 the queue holds 3,456 bits in flops. A queue over
4,096 bits (OPENER_DEPTH of 38 or more) goes behind ``ao_ram_1r1w``, and a
three-entry prefetch buffer in flops hides the RAM's read cycle, so the head
is offered at most two cycles after it is written.

Each cycle the element at the FIFO head is tested against the open interval
and against the queue head. The table below gives the step taken.

.. table:: Delayed window step

   ================================ ==============================================================
   Case                             Step
   ================================ ==============================================================
   open interval, element not past  element taken, a partner if it lies in the interval
   element past the open interval   group written, queue head loaded, element taken unless it is
                                    also past the head's interval
   no open interval, queue head     head loaded, element taken unless past the head's interval
   no open interval, queue empty    element taken, END writes the END item
   ================================ ==============================================================

END is past every interval, so it closes the open one and every pending one,
one a cycle, before the END item. An opener that follows an END waits
(``op_ready`` low) until the delayed side has taken that END, so END closes
only the intervals of its own acquisition.

The opener of a group is written into the queue in the cycle the prompt window
decides it, and the element after it enters the delayed FIFO at the end of
that cycle at the earliest. The delayed side reads the FIFO a cycle later, so
every opener is in the queue before any element of its interval is tested.

A full queue stalls the prompt window with the new opener in its stage 0 and
already in the element FIFO. Under the register limit, that opener lies past
the oldest interval. Each cycle in which the delayed group buffer has room,
the delayed side either takes an element or loads the queue head, which frees
an entry. The stall therefore ends within ELEM_DEPTH + 3 such cycles (19 at
the default sizes), one for each element ahead of the opener, one for the
load, one for ``op_ready`` and one for a prefetch refill. Cycles in which the
delayed pair former holds the buffer full extend the stall by their number.
The bound is asserted in the delayed window's checker and proved at the formal
size by the delayed window proof.

The loop of this unit runs from the FIFO head and the held interval through
four parallel 27-bit subtractions (two against the open interval, two against
the queue head), the step select, and back to the interval registers, the
queue read pointer and the FIFO read pointer. With the flop queue the head is
a 32-to-1 read multiplexer ahead of the subtractions.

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
is built at elaboration from the serial register, as in the kernel's event
screen), and loads the output register in the same cycle. The sequence count
advances with every word loaded, and ``fmt_word`` or ``fmt_mark`` pulses as
the word is transferred. END is taken only when the output register is empty,
so ``fmt_end`` marks a stream that has drained.

The loop is the sequence count into the CRC tree and back to the output
register: eight bits of an 8-bit incrementer and seven levels of XOR.

9 Timing
========
