.. ============================================================================
.. testbench.rst : top-level testbench and its script format
.. ============================================================================

================================
Anchoveta-OSEM Top Testbench
================================

1 Structure
===========

The top-level testbench ``tb_top`` drives the recon top ``ao_recon``, or the
sens top ``ao_sens`` when ``AO_SENS`` is defined, through its ports only. It
replays a script written by the transaction-level model and compares every
register read, every host memory beat and every image stream beat with the
values in the script and its data files. Expected values never come from the
design.

The testbench is built from plain SystemVerilog classes in the package
``ao_tb_pkg``, each connected to one port group by a virtual interface. The
components are listed below.

.. table:: Testbench components

   ====================== ======================================================
   Class                  Job
   ====================== ======================================================
   ``ao_axil_master``     AXI4-Lite writes and reads, AW and W offered apart,
                          one write and one read at a time, which can overlap
   ``ao_axi_master``      AXI4 INCR bursts with random W gaps, one write and
                          one read burst at a time, which can overlap, and the
                          monitor of the burst order
   ``ao_stream_driver``   event stream and inverse sensitivity stream, in the
                          background with random tvalid gaps
   ``ao_stream_sink``     image stream with random tready back-pressure,
                          compares tdata and tlast of each beat in order
   ``ao_script``          reads the script and runs its commands in order
   ``ao_scoreboard``      counts passed checks and errors
   ====================== ======================================================

The sens build has no inverse sensitivity stream, so its driver is not
created and the ``invsens`` command is a script error there. Random delays
are drawn with ``$urandom``, so a run is repeated exactly by its seed.

The checker ``ao_recon_port_checker`` is bound to the top in use. It holds
the protocol rules at the ports: valid held until ready with a stable payload
on every channel, no ready or valid output in reset and in the first cycle
after it, one register access of each kind and one memory burst at a time, B
only after every W beat, RLAST on beat AxLEN + 1, BID and RID equal to the
request's ID, and zero read data on error beats. Because every ready output
is low in reset, no port can take a transfer there. In the sens build the
inverse sensitivity inputs of the checker are tied low.

The AXI4 master's monitor checks the order of bursts that meet
(Anchoveta-OSEM Interface Specification, section 7.6). A burst is contended when AWVALID and ARVALID are
both high in the cycle its address is taken. The first contended burst after
reset must be the write, and a contended burst that follows a contended burst
must be of the other kind. After an uncontended burst the next contended one is
not checked, because the specification does not say whether a lone burst
passes the turn. Two addresses taken in one cycle are an error.

Every assertion is switched off until the first falling clock edge. From a
random start state the synchronized reset can already be low, and the flops
then clear at the first rising edge instead of at a reset edge.

2 Reset Behavior
================

``aresetn`` is low from time zero. The ``reset`` command drives it low right
after a rising edge, and ``reset_at`` drives it low at a falling edge, so the
asynchronous assertion is seen between two edges. Both release it right after
a rising edge. The components act on reset as given below, from the first
rising edge at which they see ``aresetn`` low.

.. table:: Component behavior at reset

   ====================== ======================================================
   Component              Action
   ====================== ======================================================
   stream drivers         the word or beat on the bus (tvalid high) is dropped
                          and counted, tvalid goes low, and the rest of the
                          queue is sent after reset in order
   image sink             tready keeps its random pattern, expected beats are
                          kept and the beat count of the frame restarts at 0
   AXI4-Lite master       the access in progress ends at once as lost, and
                          every valid and ready goes low
   AXI4 master            the burst in progress ends at once as lost, and
                          every valid and ready goes low
   ====================== ======================================================

With the ``drop`` option of ``reset`` and ``reset_at``, every word and beat
still queued on both drivers and every expected image beat not yet received
is dropped while ``aresetn`` is low, just before it is released. The counts
are printed as a note. A queue is never dropped outside reset, because a word
already offered on the bus must stay there until it is taken.

Note that CTRL reads zero after reset, so the block takes no event word and
no inverse sensitivity beat until the script writes RUN or FLUSH again. A
word left in a queue by a reset without ``drop`` is therefore sent only
after that write.

A foreground command that is cut by a reset fails, except a background burst
that expects the outcome ``lost``.

The ``reset`` command returns on the second rising edge after ``aresetn``
rises, so the next command offers its transfer in the first cycle after the
synchronized reset is released, when every ready output is still low. After
``reset_at``, ``wait_bg`` returns on that same edge, because it waits on the
level of the pending flags and not for a further clock edge. The masters draw
a random gap before the first valid, so a case that must hit that cycle runs
with ``+gap_pct=0``.

The script watches every reset. From the edge at which ``aresetn`` is seen low
up to and including the third edge after it rises, which samples the first
cycle out of reset, every ready output of the block must be low. At that
third edge the valid of every port is recorded for ``first_offer``.

3 Running
=========

The testbench is compiled after the design's file list (``rtl/recon.f``, or
``rtl/sens.f`` with ``AO_SENS``) and ``dv/checkers/checkers.f`` with
``dv/tb/tb.f``. The size is pnr unless ``AO_CFG_FULL`` or ``AO_CFG_FORMAL``
is defined. ``AO_TB_LANES`` overrides the number of lanes, so one case can
run with one lane and with four, and ``AO_TB_RAM_LATENCY`` overrides the bank
read latency, so a pnr-size case can also run with the full size's latency
of 2. A case run with another latency must expect it in HW_UNITS. With
``AO_USE_MACROS`` the RAM wrapper is built from register-file macros, and the
runner adds the macros' simulation models in ``dv/macros``. Both the
simulator and Verilator 5 run it.

The three macros (128 x 64, 64 x 64 and 32 x 46) share one model,
``ao_regfile_model``, with WIDTH, DEPTH and ADDR_W as parameters. Each macro
has a shell of its own that carries the name of its Liberty cell
(``fakeregfile_128x64`` and so on), so the RTL and a netlist instantiate the
shell, and every file list that names a shell must also name the model. The
model follows the behavior below in every macro case, for the cases that the
macro's Liberty leaves undefined. A write with an unknown
enable or address corrupts only the bits whose mask is one or unknown
(written bits), because a write changes no other bit. A read of a row
written on the same edge returns X in every bit, whatever the mask.

.. table:: Macro model behavior

   ====================================== =========================================
   Condition at a rising clock edge       Result
   ====================================== =========================================
   write enable unknown, address known    written bits of the addressed row become X
   write enable one or unknown, address   written bits of every row that the
   unknown                                address can select become X
   read enable or read address unknown    read data becomes X
   one row read and written on one edge   read data is X, the row is written
                                          normally
   clock unknown                          ``$error``, and a port whose enable is
                                          not zero acts as with its enable unknown
   ====================================== =========================================

Each model prints a note with its instance, the time, the row and the mask
for the first 20 of these events, apart from an unknown clock, which is
always an error. An X that reaches a checked result fails the run through
the testbench's four-state compares, and the RAM wrapper's checker fails on
unknown read data in any bit that was written before. Verilator has two
states only, so these checks are meaningful in the simulator alone.

The run-time options are listed below.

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

3.1 Random start state
----------------------

The same testbench runs from a random two-state start state of the design.
It needs no define or plus argument of its own. The simulator's option for
it, with the design top as its scope, is kept with the simulator's other
commands under ``tools/``. In Verilator the design is built with
``--x-initial unique`` and run with ``+verilator+rand+reset+2``.

3.2 Verilator and coverage
--------------------------

Line, branch and user coverage are collected in Verilator with the commands
below. ``-Wno-fatal`` is needed because the checkers carry width warnings.

.. code-block:: text

   verilator --binary --timing --assert --coverage-line --coverage-user \
       -Wno-fatal --top-module tb_top -Mdir build/cov \
       -f rtl/recon.f -f dv/checkers/checkers.f -f dv/tb/tb.f
   build/cov/Vtb_top +case=build/cases/smoke_4lane/script.txt \
       +seed=1 +verilator+seed+1 +verilator+error+limit+100

The sens build adds ``+define+AO_SENS`` and takes ``rtl/sens.f``. With
``+verilator+error+limit+N`` a failed assertion prints its error and the run
goes on to the summary. The port checker counts its own failures into the
summary, but an assertion without an action block in a unit checker does
not, and the run then ends with a zero exit status. A run under this option
therefore fails when its log holds a line starting with ``%Error``. The
coverage file ``coverage.dat`` is written in the working folder by a run that
ends with ``$finish``, and a failed run writes none.

4 Script Format
===============

A script holds one command a line. A ``#`` starts a comment. Numbers are
hexadecimal without a prefix, except CYCLES, DELAY, HOLD, STATE and INDEX,
which are decimal. The commands are listed below.

.. table:: Script commands

   ================================= ===========================================
   Command                           Action
   ================================= ===========================================
   ``reset CYCLES [drop]``           hold ``aresetn`` low for CYCLES cycles,
                                     release it and wait 2 cycles
   ``reset_at CYCLES DELAY [drop]``  in the background, after DELAY rising
                                     edges, drive ``aresetn`` low at the next
                                     falling edge, hold it for CYCLES rising
                                     edges, release it and wait 2 cycles
   ``wr ADDR DATA [STRB]``           AXI4-Lite write, expect OKAY
   ``wr_err ADDR DATA [STRB]``       AXI4-Lite write, expect SLVERR
   ``rd ADDR DATA [MASK]``           AXI4-Lite read, expect OKAY and equal
                                     data under MASK (default ffffffff)
   ``rd_err ADDR``                   AXI4-Lite read, expect SLVERR and zero
                                     data
   ``mem_wr ADDR FILE``              write FILE from byte address ADDR in INCR
                                     bursts of 1 to 16 beats, expect OKAY
   ``mem_rd ADDR FILE``              read from ADDR in bursts of 1 to 16
                                     beats, compare every beat with FILE,
                                     expect OKAY
   ``mem_wr_err ADDR BEATS``         one write burst of BEATS random beats,
   ``[SIZE BURST]``                  expect SLVERR
   ``mem_rd_err ADDR BEATS``         one read burst, expect SLVERR, zero data
   ``[SIZE BURST]``                  on every beat and RLAST on the last
   ``bg_mem_wr ADDR FILE``           in the background, one write burst of
   ``[HOLD [OUTCOME]]``              every beat of FILE, W beats offered from
                                     HOLD cycles after AW was taken
   ``bg_mem_rd ADDR FILE``           in the background, one read burst over
   ``[HOLD [OUTCOME]]``              FILE, RREADY low for HOLD cycles after AR
                                     was taken
   ``wait_bg``                       wait until every background burst and
                                     scheduled reset has ended
   ``mem_mix WADDR WFILE RADDR``     write WFILE from WADDR and read RFILE
   ``RFILE``                         from RADDR at once, each in its own
                                     bursts of 1 to 16 beats, expect OKAY
   ``mem_rw ADDR NEW OLD``           one write burst of NEW and one read
                                     burst over the same beats at once,
                                     expect OLD when AR was taken first and
                                     NEW otherwise
   ``rw WADDR WDATA RADDR OLD NEW``  AXI4-Lite write and read at once, expect
   ``[MASK]``                        OKAY, and OLD if AR was taken no later
                                     than the last of AW and W, NEW if AR was
                                     taken on any later edge
   ``rw_err WADDR WDATA RADDR OLD``  as ``rw``, with the write answered
   ``NEW [MASK]``                    SLVERR
   ``contended COUNT``               at least COUNT bursts were contended so
                                     far
   ``first_offer [GROUP...]``        every port of the groups (``axil``,
                                     ``axi``, ``event``, ``invsens``, default
                                     all) offered a transfer in the first
                                     cycle after the last reset
   ``events FILE``                   queue FILE on the event stream
   ``invsens FILE``                  queue FILE on the inverse sensitivity
                                     stream (recon build only)
   ``expect FILE``                   queue FILE as expected image stream beats
   ``wait_events``                   wait until every queued event word was
                                     taken, then 16 cycles
   ``wait_out``                      wait until every expected beat was
                                     received
   ``wait_state STATE``              poll STATUS until STATE is reached
   ``wait CYCLES``                   wait CYCLES cycles
   ``pace GAP STALL``                from now on, valid gaps of GAP percent on
                                     the event and inverse sensitivity
                                     streams and ready stalls of STALL
                                     percent on the image stream (0 to 90)
   ``deposit INDEX VALUE``           overwrite counter INDEX with VALUE for
                                     one cycle from the testbench, to reach
                                     its saturation
   ``counter INDEX VALUE``           read counter INDEX and compare with VALUE
   ``irq LEVEL``                     compare ``irq`` with LEVEL (0 or 1)
   ``end``                           wait for background work, end the script
   ================================= ===========================================

The memory bursts never cross a 4 KB boundary, and each takes a random ID
that B and R must return. SIZE and BURST default to 5 and INCR (1), so the
optional arguments of the error commands give bursts that break the port's
rules. BEATS is 1 to 100 (hex). The script must begin with ``reset``,
because ``aresetn`` is low from time zero.

The 16 cycles at the end of ``wait_events`` cover the counter latency given
in the interface specification (Counters), so a ``counter`` command right
after it sees every word taken.

4.1 Background commands
-----------------------

A background burst is one INCR burst of 32-byte beats with a random ID. Its
FILE holds 1 to 128 beats and must not cross a 4 KB boundary. HOLD defaults
to 0, which gives the usual random gaps. A HOLD above zero keeps the burst
open for at least HOLD cycles after its address was taken, so a reset or a
register write can land while it is open. OUTCOME is one of the values
below, and the result is checked when the burst ends.

.. table:: Background burst outcomes

   ========== ==================================================================
   Outcome    Check
   ========== ==================================================================
   ``okay``   (default) B is OKAY, or every R beat is OKAY and equal to FILE,
              with the burst's ID and RLAST on the last beat
   ``slverr`` B is SLVERR, or every R beat is SLVERR with zero data, with the
              burst's ID and RLAST on the last beat
   ``lost``   a reset ends the burst before B or the last R beat
   ========== ==================================================================

The script goes on while a background burst runs. One background write and
one background read can be open at once, and a further background burst waits
for the one of its own kind. ``mem_wr``, ``mem_rd``, ``mem_mix``, ``mem_rw``
and the error bursts wait until both have ended. Only one
reset is scheduled at a time, and ``reset`` or ``reset_at`` while a
scheduled reset has not ended is a script error.

4.2 Data files
--------------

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

5 Sorter Testbench
==================

5.1 Structure
-------------

The sorter testbench ``tb_sorter`` drives the sorter top ``ao_sorter``
through its ports only. It replays a case written by the model and compares
every word of both output streams, in order, with the model's expected lists,
and every register and counter read with the value in the script. Expected
values never come from the design.

The testbench is built from plain classes in the package
``ao_sorter_tb_pkg``. The scoreboard and the AXI4-Lite master are those of the
kernel's testbench. The components are listed below.

.. table:: Sorter testbench components

   ====================== ======================================================
   Class                  Job
   ====================== ======================================================
   ``ao_sorter_driver``   one single stream each, in the background with random
                          tvalid gaps, a word held on the bus until it is taken
   ``ao_sorter_sink``     prompt and delayed streams with random tready
                          back-pressure, compare each word with its list
   ``ao_axil_master``     AXI4-Lite writes and reads with random delays
   ``ao_sorter_script``   reads the case script and runs its commands in order
   ``ao_scoreboard``      counts passed checks and errors
   ====================== ======================================================

Besides the list compare, each sink checks two rules of the specification on
every word it takes, whatever the list holds: the CRC-8 over bits 127:8, and
the sequence count, which starts at zero after reset and advances by one with
every word of its stream.

The checker ``ao_sorter_port_checker`` is bound to ``ao_sorter``. It holds the
protocol rules at the ports: no ready and no valid output in reset and in the
release cycle after it, no unknown handshake output or output word, valid held
with a stable payload until ready on every stream and on B and R, B only
after a write whose AW and W were taken, R only after a read whose AR was
taken, and zero read data with SLVERR. It also follows IRQ_ENABLE through the
writes answered OKAY, and checks that ``irq`` is low while IRQ_ENABLE is zero
and high when a STICKY read, with no write open, shows an enabled bit. Its
failures count into the summary.

5.2 Case Format
---------------

A sorter case is a folder written by the model from a JSON file of
``dv/tests/cases`` (``sorter_<name>.json``) with the command below. The
folder holds the script ``script.txt``, its data files and ``summary.json``,
the model's counts for reports.

.. code-block:: text

   PYTHONPATH=dv/model python3 -m ao_model.sorter.gen_case \
       dv/tests/cases/sorter_<name>.json OUTDIR --seed N

The script holds one command a line. Blank lines are ignored, and a ``#``
starts a comment. ADDR, DATA, MASK and VALUE are hexadecimal without a
prefix, RESP is 0 (OKAY) or 2 (SLVERR), and the other numbers are decimal.
The commands are listed below.

.. table:: Sorter script commands

   =============================== =============================================
   Command                         Action
   =============================== =============================================
   ``write ADDR DATA RESP [STRB]`` AXI4-Lite write with byte strobes STRB
                                   (one hex digit, every strobe set when
                                   left out), expect BRESP = RESP
   ``read ADDR DATA MASK RESP``    AXI4-Lite read, expect (RDATA & MASK) = DATA
                                   and RRESP = RESP
   ``poll ADDR DATA MASK LIMIT``   read until (RDATA & MASK) = DATA with OKAY,
                                   error after LIMIT cycles
   ``feed SEG [nogap]``            queue ``in<N>_<SEG>.hex`` on input N, for
                                   every input, and go on at once; with
                                   ``nogap`` these words are offered without
                                   gaps
   ``wait_fed``                    wait until every queued single word was
                                   taken
   ``wait_cycles N``               wait N cycles
   ``expect SEG``                  append ``prompt_<SEG>.hex`` and
                                   ``delayed_<SEG>.hex`` to the expected lists
   ``expect_done LIMIT``           wait until both lists were received, error
                                   after LIMIT cycles
   ``stall PROMPT DELAYED``        percent of cycles with tready low on each
                                   output (100 holds it low)
   ``reset N``                     hold ``aresetn`` low for N cycles, drop
                                   every queued single word and what is left
                                   of both lists, release it and wait 2 cycles
   ``deposit K VALUE``             write VALUE (48 bits) into the flops of
                                   counter K at the next falling edge
   ``split N STEM``                run ``STEM_<K>.txt`` in place of the line,
                                   K being the words that input N has taken of
                                   its last feed, an error when it is missing
   ``measure_start``               start counting single words taken and
                                   cycles
   ``measure_stop MIN``            print words taken a cycle since
                                   ``measure_start``, error below MIN (a
                                   decimal such as 0.95)
   ``end``                         expect both lists received, wait 64 cycles
                                   for stray words and finish
   =============================== =============================================

Input files hold one 16-digit word a line. A missing or empty file means no
words, and a file for an input that the sorter does not have is an error
unless it is empty. Expected files hold one 32-digit word a line, and a
missing one means no words and prints a note. Each sink compares every word
it takes with the head of its list, and a word beyond the list is an error.

The specification leaves open how many words an input takes before it
stalls, so a case that clears RUN while words are offered writes one script
for every count it allows. Each holds the expected lists and reads of that
split, and the case goes on after the ``split`` line once that script ends.

Counters are read with ``read`` commands, the low word first and then the
high word, as the latch rule of the counters requires. A deposit writes the
counter's flops under the name that the sorter microarchitecture gives
(Registers and Counters), and a deposit into an unmapped counter, which has
no flops, fails. A word taken on the
edge at which ``aresetn`` falls is still compared, because the lists and
queues are dropped only just before the release. What a sink took before a
reset was compared in order, so it is a prefix of its list.

5.3 Running
-----------

The testbench is compiled after ``rtl/sorter.f`` and the sorter's bound
checkers ``dv/checkers/sorter_checkers.f``, with ``dv/sorter/tb_sorter.f``. The top parameters default to INPUTS = 4,
MULT_MAX = 4 and OPENER_DEPTH = 32, and the defines ``AO_TB_INPUTS``,
``AO_TB_MULT_MAX`` and ``AO_TB_OPENER_DEPTH`` override them. The testbench
holds ``aresetn`` low for 8 cycles at the start and runs the script from the
second cycle after the release.

The runner's test kind ``sorter`` writes the case named by ``case=`` with the
command of section 5.2 on the test's seed and runs it, for example:

.. code-block:: text

   make sim-test ONLY=sorter_smoke

A sorter test takes the settings of the kernel's tests (``defines=``,
``plusargs=``, ``seed=`` and ``init=random``), and its random start state is
taken in ``ao_sorter``. The run-time options below add to the kernel's.

.. table:: Sorter run-time options

   ======================== ============ ==========================================
   Option                   Default      Meaning
   ======================== ============ ==========================================
   ``+case=DIR/script.txt`` (required)   script, data files in DIR
   ``+seed=N``              simulator's  seed of the random gaps and stalls
   ``+max_cycles=N``        5000000      watchdog limit in clock cycles
   ``+gap_pct=N``           20           percent of cycles with a tvalid gap
   ``+stall_pct=N``         20           percent of cycles with tready low
   ======================== ============ ==========================================

A run ends as a kernel run does, with ``N passed, N failed`` and ``TEST
PASSED`` or ``TEST FAILED``. It fails on any error, on a failed port
assertion, on a script or data file that cannot be read or parsed, on a script
without ``end``, when the watchdog expires, and when no check ran.

5.4 Unit Testbenches
--------------------

The merge node and the pair former have unit testbenches in
``dv/unit/sorter_merge_node`` and ``dv/unit/sorter_pair``. Each draws its own
stimulus from ``TB_SEED``, computes the expected results with a reference
written from the specification, and ends with the same summary lines as the
top-level testbench. Their defines are listed below.

.. table:: Sorter unit testbench defines

   ===================== ============ ========= ==========================================
   Testbench             Define       Default   Meaning
   ===================== ============ ========= ==========================================
   tb_sorter_merge_node  TB_LEAF      1         node is a leaf (one input on each side)
   tb_sorter_merge_node  TB_DEPTH     3         side FIFO depth (3, 5 or 9)
   tb_sorter_merge_node  TB_ELEMENTS  3000      elements over six phases
   tb_sorter_merge_node  TB_SETTLE    0         SETTLE parameter of the node
   tb_sorter_pair        TB_DELAYED   0         delayed pair former
   tb_sorter_pair        TB_MULT_MAX  4         singles held in a group
   tb_sorter_pair        TB_GROUPS    600       group items over twelve phases
   both                  TB_SEED      1         seed of the stimulus
   ===================== ============ ========= ==========================================

The merge node testbench feeds each side a key-ordered stream, one input on
each side of a leaf and two merged inputs on each side of an inner node, with
equal times across the sides and within one input, singles and time words,
and random valid gaps and ready stalls. The output must equal the stable
merge of the two streams by {time, input index}, element for element. A side
is marked quiet once its stream has been taken, so that the other side's last
heads can pass, and the node must then be idle and quiet. Each phase ends
with ``node_unseed``.

The pair former testbench sends random group items: groups of one to
MULT_MAX members with times inside a window of up to 65,535 units (shifted by
DELAY for delayed partners), energies drawn from three values or the full
range so that ties occur, equal crystals now and then, overflowed groups,
time marks (prompt only) and END. Each of twelve phases draws POLICY,
CRYSTALS_PER_RING, NEAR_MIN, RING_DIFF_MAX, TOF_RECIP and DELAY, and changes
them only while the unit is idle. Every pair item is compared in the fields
that its kind defines, and the counter pulses of each class are summed and
compared at the end of every phase.

6 Motion Corrector Testbench
============================

6.1 Structure
-------------

The motion corrector testbench ``tb_motion`` drives ``ao_motion`` through its
ports only. It replays a case written by the motion model and compares every
output word in order, every register and counter read, the latency of the
words it is asked to time and the words taken while the output is held, all
against values in the case. Expected values never come from the design.

The testbench is built from plain classes in the package
``ao_motion_tb_pkg``. The scoreboard and the AXI4-Lite master are those of the
kernel's testbench. The components are listed below.

.. table:: Motion testbench components

   ====================== ======================================================
   Class                  Job
   ====================== ======================================================
   ``ao_motion_driver``   one each for ``s_axis_event`` and ``s_axis_pose``, in
                          the background with random tvalid gaps, a word held
                          on the bus until it is taken
   ``ao_motion_sink``     ``m_axis_event`` with random or scripted tready
                          back-pressure, compares each word with its list
   ``ao_axil_master``     AXI4-Lite writes and reads with random delays
   ``ao_motion_script``   reads the case script and runs its commands in order
   ``ao_scoreboard``      counts passed checks and errors
   ====================== ======================================================

Besides the list compare, the sink checks the CRC-8 over bits 127:8 and the
sequence count of every word it takes, which starts at zero after reset and
advances by one with every word.

The checker ``ao_motion_port_checker`` is bound to ``ao_motion``. It holds the
rules of the sorter's port checker (section 5.1) for the three streams and the
register port, and adds one: two pose words are taken at least four cycles
apart. Its failures count into the summary.

Each driver drops tvalid as soon as ``aresetn`` falls, because a reset of a
single cycle would otherwise leave a word offered across the release edge.

The first register access of a script, and the first after every ``reset``,
is offered without a gap, so that it lands in the release cycle after the
reset, when every ready output must still be low.

6.2 Case Format
---------------

A motion case is a folder written by the model from a JSON file of
``dv/tests/cases`` (``motion_<name>.json``) with the command below. It holds
the script ``script.txt``, its data files and ``summary.json`` with the
model's counts and, for the precision case, its figures.

.. code-block:: text

   PYTHONPATH=dv/model python3 -m ao_model.motion.gen_case \
       dv/tests/cases/motion_<name>.json OUTDIR --seed N

The script follows the rules of section 5.2. The commands are listed below.

.. table:: Motion script commands

   =============================== =============================================
   Command                         Action
   =============================== =============================================
   ``write ADDR DATA STRB RESP``   AXI4-Lite write with byte strobes STRB (one
                                   hex digit), expect BRESP = RESP
   ``read ADDR DATA MASK RESP``    AXI4-Lite read, expect (RDATA & MASK) = DATA
                                   and RRESP = RESP
   ``poll ADDR DATA MASK LIMIT``   read until (RDATA & MASK) = DATA with OKAY,
                                   error after LIMIT cycles
   ``rw WADDR WDATA STRB RADDR``   AXI4-Lite write and read offered at once,
   ``OLD NEW``                     expect OKAY on both and OLD when the read's
                                   address was taken no later than the edge of
                                   the write's later transfer, NEW otherwise
   ``irq LEVEL``                   compare ``irq`` with LEVEL after one edge
   ``events SEG [nogap]``          queue ``events_<SEG>.hex`` on
                                   ``s_axis_event`` and go on at once
   ``poses SEG [nogap]``           queue ``poses_<SEG>.hex`` on ``s_axis_pose``
                                   and go on at once
   ``wait_events``                 wait until every queued event word was taken
   ``wait_poses``                  wait until every queued pose word was taken
   ``wait_cycles N``               wait N cycles
   ``expect SEG``                  append ``out_<SEG>.hex`` to the expected list
   ``expect_done LIMIT``           wait until the list was received, error after
                                   LIMIT cycles
   ``stall PERCENT``               percent of cycles with tready low (100 holds
                                   it low), and the start of the count that
                                   ``held`` checks
   ``held WORDS LIMIT``            wait until an event word has been held on the
                                   bus for 256 cycles, then expect at least
                                   WORDS words taken since ``stall``
   ``latency CYCLES``              from now to the next ``expect_done``, every
                                   event word taken must show its output word
                                   with tvalid exactly CYCLES cycles later
   ``reset N``                     hold ``aresetn`` low for N cycles, drop the
                                   queued words and the rest of the list,
                                   release it and wait 2 cycles
   ``deposit K VALUE``             write VALUE (48 bits) into the flops of
                                   counter K at the next falling edge
   ``measure_start``               start counting event words taken and cycles
   ``measure_stop MIN``            print event words taken a cycle since
                                   ``measure_start``, error below MIN
   ``end``                         expect the list received and both queues
                                   taken, wait 64 cycles for stray words and
                                   finish
   =============================== =============================================

Event and output files hold one 32-digit word a line and pose files one
64-digit word a line. Every file named by a command must exist. ``held``
checks a lower bound because the specification fixes the FIFO's size but
not the stage that holds a word once it is read. The count is printed, so
that a run shows how far past the bound the input stops. A latency pair is
the cycle of the input transfer and the first cycle in which the output word
shows tvalid, and the number of pairs must match.

A deposit writes the counter's flops under the name that the motion
microarchitecture gives them (Registers), so it is the one place where the
testbench reaches inside the block.

6.3 Running
-----------

The testbench is compiled after ``rtl/motion.f`` and the block's bound
checkers ``dv/checkers/motion_checkers.f`` where they exist, with
``dv/motion/tb_motion.f``. It holds ``aresetn`` low for 8 cycles at the start
and runs the script from the second cycle after the release. The runner's
test kind ``motion`` writes the case named by ``case=`` on the test's seed and
runs it, with the settings and run-time options of a sorter test (section
5.3). Its random start state is taken in ``ao_motion``.

7 Motion Corrector Unit Testbenches
===================================

7.1 Structure
-------------

The intersection unit ``ao_motion_intersect`` and the re-binning unit
``ao_motion_rebin`` have testbenches of their own in
``dv/unit/motion_intersect`` and ``dv/unit/motion_rebin``. Each drives the
unit's boundary signals of the Motion Corrector Microarchitecture (sections
3.4 to 3.6) and its configuration registers, and replays a case written by
the model (Anchoveta-OSEM Reference Model, section 7.4). The expected values
come from the model's step functions alone.

A word is driven for one cycle at a falling edge. Words follow each other
in consecutive cycles unless the case puts bubbles between them, and the
testbench compares the outputs at every falling edge. The output of a word
must be valid exactly AO_MC_INTERSECT_LATENCY (32) or AO_MC_REBIN_LATENCY
(28) cycles after its input, and valid must be low in every cycle in which no
word is due. The fields compared are listed below.

.. table:: Fields compared

   ============ ======================= ==========================================
   Unit         Word                    Fields
   ============ ======================= ==========================================
   intersect    every word              int_marker, int_miss, int_word, P1, P2
                                        and int_offset
   rebin        marker, written event   reb_marker, reb_drop, reb_word
   rebin        dropped event           reb_marker, reb_drop
   ============ ======================= ==========================================

The word of a written event holds the new crystal pair and TOF bin. P1, P2
and the offset of a marker and of a MISS must be zero, int_miss of a marker
must be zero and reb_drop of a marker must be AO_MC_DROP_NONE, which are
choices of the design (Motion Corrector Microarchitecture, section 4.5). A
marker enters either unit with zero numbers and no MISS, as the unit ahead
of it gives. The registers change only after the unit has drained, and the
next word follows 32 cycles later, because in the block a word needs longer
than that to reach either unit after a register write.

A reset drops the words in flight. Valid must stay low while reset is
asserted and until the first word driven after it is due. The case drives a
word in the first cycle after each release.

7.2 Case files
--------------

The case folder holds ``stimulus.txt`` and ``expected.txt``. Each stimulus
line is one command, listed below, with numbers in hex without a prefix
except cycle counts, which are decimal. Signed values are written in two's
complement at the width of their port.

.. table:: Unit stimulus commands

   ========= ==========================================================
   Command   Action
   ========= ==========================================================
   ``g ...`` registers of the unit, then 32 idle cycles
   ``w ...`` one word for one cycle
   ``b N``   N idle cycles
   ``d``     idle until every word is out
   ``r N``   reset for N + 1 cycles
   ``e``     end of the case
   ========= ==========================================================

The values of ``g`` and ``w`` follow in the order below.

.. table:: Unit stimulus values

   ========= ======= ==============================================================
   Unit      Command Values
   ========= ======= ==============================================================
   intersect ``g``   RADIUS, FOV_RADIUS, TOF_BIN_WIDTH
   intersect ``w``   marker flag, word, A' (x, y, z), B' (x, y, z), L^2
   rebin     ``g``   PHI0, CRYSTALS_PER_RING, RING_COUNT, RING_PITCH_RECIP,
                     TOF_BIN_RECIP, TOF_LIMIT
   rebin     ``w``   marker flag, MISS flag, word, P1 (x, y, z), P2 (x, y, z),
                     offset
   ========= ======= ==============================================================

``expected.txt`` holds one line for each ``w``, in order. An intersect line
is ``KIND WORD P1X P1Y P1Z P2X P2Y P2Z OFFSET`` and a rebin line is ``KIND
DROP WORD``, with KIND 0 for an event that is kept or written, 1 for a
dropped event and 2 for a marker.

7.3 Running
-----------

A row of kind ``unit`` names the case writer with ``gen=motion_unit`` and its
case with ``case=``. The runner writes the case before the run and passes its
folder as ``+case=DIR``. ``init=random`` starts the module named by ``dut=``
from a random state, for example:

.. code-block:: text

   make sim-test ONLY=unit_motion_rebin_s2_xinit

A run ends with ``N passed, N failed`` and a count of failures by field. It
fails on any mismatch, on a stimulus or expected file that cannot be read or
parsed, and on a stimulus without ``e``.
