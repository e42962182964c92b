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

6 Delayed Window
================

7 Pair Former
=============

8 Output Formatter
==================

9 Timing
========
