.. ============================================================================
.. testbench.rst : top-level testbench and its script format
.. ============================================================================

================================
Anchoveta-OSEM Top Testbench
================================

1 Structure
===========

The top-level testbench ``tb_top`` drives the recon top ``ao_recon`` through
its ports only. It replays a script written by the transaction-level model and
compares every register read, every host memory beat and every image stream
beat with the values in the script and its data files. Expected values never
come from the design.

The testbench is built from plain SystemVerilog classes in the package
``ao_tb_pkg``, each connected to one port group by a virtual interface.

.. table:: Testbench components

   ====================== ======================================================
   Class                  Job
   ====================== ======================================================
   ``ao_axil_master``     AXI4-Lite writes and reads, AW and W offered apart
   ``ao_axi_master``      AXI4 INCR bursts with random W gaps
   ``ao_stream_driver``   event stream and inverse sensitivity stream, in the
                          background with random tvalid gaps
   ``ao_stream_sink``     image stream with random tready back-pressure,
                          compares tdata and tlast of each beat in order
   ``ao_script``          reads the script and runs its commands in order
   ``ao_scoreboard``      counts passed checks and errors
   ====================== ======================================================

Random delays are drawn with ``$urandom``, so a run is repeated exactly by its
seed. A transaction that sees ``aresetn`` low ends at once and is reported as
lost. A stream beat that is on the bus when reset is asserted is dropped with
its transfer, and the rest of the queue is sent after reset.

The checker ``ao_recon_port_checker`` is bound to ``ao_recon``. It holds the
protocol rules at the ports: valid held until ready with a stable payload on
every channel, no ready or valid output in reset and in the first cycle after
it, one register access of each kind and one memory burst at a time, B only
after every W beat, RLAST on beat AxLEN + 1, BID and RID equal to the
request's ID, and zero read data on error beats.

2 Running
=========

The testbench is compiled after the design's file list with ``dv/tb/tb.f``.
The size is pnr unless ``AO_CFG_FULL`` or ``AO_CFG_FORMAL`` is defined, and
``AO_TB_LANES`` overrides the number of lanes, so one case can run with one
lane and with four. Both the simulator and Verilator 5 run it. Verilator
stops at the first failed assertion unless ``+verilator+error+limit+N`` is
given.

.. table:: Run-time options

   ======================== ============ ==========================================
   Option                   Default      Meaning
   ======================== ============ ==========================================
   ``+case=DIR/script.txt`` (required)   script, data file paths relative to DIR
   ``+seed=N``              simulator's  seed of the random delays
   ``+max_cycles=N``        20000000     watchdog limit in clock cycles
   ``+gap_pct=N``           25           percent of cycles with a valid gap
   ``+stall_pct=N``         25           percent of cycles with ready low
   ======================== ============ ==========================================

The run ends with a line ``N passed, N failed`` and then ``TEST PASSED: CASE
(N checks)`` or ``TEST FAILED: CASE (N errors)``, where CASE is the name of
the script's folder. A failed run ends with ``$fatal``, so the simulator exits
with a nonzero status. A run fails on any error, on a failed port assertion,
on a script or data file that cannot be read or parsed, on a script without
``end``, on expected image beats that never arrived, when the watchdog
expires, and when no check ran at all.

3 Script Format
===============

A script holds one command a line. A ``#`` starts a comment. Numbers are
hexadecimal without a prefix, except CYCLES, STATE and INDEX, which are
decimal.

.. table:: Script commands

   ============================= ===============================================
   Command                       Action
   ============================= ===============================================
   ``reset CYCLES``              hold ``aresetn`` low for CYCLES cycles, release
                                 it and wait 2 cycles
   ``wr ADDR DATA [STRB]``       AXI4-Lite write, expect OKAY
   ``wr_err ADDR DATA [STRB]``   AXI4-Lite write, expect SLVERR
   ``rd ADDR DATA [MASK]``       AXI4-Lite read, expect OKAY and equal data
                                 under MASK (default ffffffff)
   ``rd_err ADDR``               AXI4-Lite read, expect SLVERR and zero data
   ``mem_wr ADDR FILE``          write FILE from byte address ADDR in INCR
                                 bursts of 1 to 16 beats, expect OKAY
   ``mem_rd ADDR FILE``          read from ADDR in bursts of 1 to 16 beats,
                                 compare every beat with FILE, expect OKAY
   ``mem_wr_err ADDR BEATS``     one write burst of BEATS random beats, expect
   ``[SIZE BURST]``              SLVERR
   ``mem_rd_err ADDR BEATS``     one read burst, expect SLVERR, zero data on
   ``[SIZE BURST]``              every beat and RLAST on the last
   ``events FILE``               queue FILE on the event stream
   ``invsens FILE``              queue FILE on the inverse sensitivity stream
   ``expect FILE``               queue FILE as expected image stream beats
   ``wait_events``               wait until every queued event word was taken
   ``wait_out``                  wait until every expected beat was received
   ``wait_state STATE``          poll STATUS until STATE is reached
   ``wait CYCLES``               wait CYCLES cycles
   ``counter INDEX VALUE``       read counter INDEX and compare with VALUE
   ``irq LEVEL``                 compare ``irq`` with LEVEL (0 or 1)
   ``end``                       end of the script
   ============================= ===============================================

The memory bursts never cross a 4 KB boundary, and each takes a random ID
that B and R must return. SIZE and BURST default to 5 and INCR (1), so the
optional arguments of the error commands give bursts that break the port's
rules. BEATS is 1 to 100 (hex). The script must begin with ``reset``,
because ``aresetn`` is low from time zero.

Data files hold one value a line, most significant digit first, with exactly
the number of digits given below.

.. table:: Data files

   ==================== ============================================
   File                 Line
   ==================== ============================================
   events               32 hex digits (one 128-bit word)
   invsens, expect      64 hex digits, a space, tlast 0 or 1
   memory               64 hex digits (one 256-bit beat)
   ==================== ============================================

A new command is added as one task in ``ao_script`` and one line of its
command table.
