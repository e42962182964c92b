.. ============================================================================
.. microarchitecture.rst : units, their boundaries and their pipelines
.. ============================================================================

==================================
Anchoveta-OSEM Microarchitecture
==================================

1 Units
=======

The kernel is built from the units below, each a module with the prefix ``ao_``
in a file of its own. Formats and codes shared between units live in
``rtl/include/ao_defs.vh`` and the size configurations in
``rtl/include/ao_size_*.vh``. The numerics that every unit implements are
those of the interface specification, section 6.

.. table:: Units

   ================== ============== ====================================================
   Module             Signal prefix  Job
   ================== ============== ====================================================
   ao_recon           (top)          recon build top, bank RAMs and port muxes
   ao_sens            (top)          sens build top
   ao_screen          scr\_          CRC, sequence, reject classes, markers
   ao_crc8            crc\_          CRC-8 leaf, one XOR tree a bit, any data width
   ao_setup           set\_          intake, carried fields and output FIFO of the setup
   ao_setup_endpoint  ept\_          crystal tables and endpoint lookup
   ao_setup_axis      dir\_          direction, dominant axis, normalization
   ao_setup_recip     inv\_          reciprocals of the direction and K factors
   ao_setup_clip      clp\_          slope estimates and field-of-view clip
   ao_setup_slope     slp\_          slope residuals and corrected slopes
   ao_setup_length    len\_          length factor and its inverse
   ao_setup_window    win\_          TOF window clip and step range
   ao_setup_record    rec\_          start positions, TOF argument, ray record
   ao_setup_carry     cb\_           circular buffer of carried fields
   ao_setup_mul       mul\_          three-stage multiply from unsigned pieces
   ao_control         ctl\_          state machine, barrier, dispatch, drain
   ao_lane            lan\_          slots, step order, ratio offer, lane idle
   ao_stepper         stp\_          one Joseph stepper (forward or backward)
   ao_tof_table       tof\_          the lane's copy of the TOF table
   ao_lane_issue      iss\_          step buffer and corner pushes
   ao_lane_fsum       fsum\_         per-slot forward sums and read counts
   ao_lane_inc        inc\_          increment multiply and rounding
   ao_lane_scale      scale\_        sens build scale from mult x L
   ao_lane_fifo       fifo\_         small flop FIFO
   ao_arbiter         arb\_          per-lane per-bank queues, matching, request crossbar
   ao_return          ret\_          image read return crossbar
   ao_ratio           rat\_          expected count, floor, reciprocal, scale
   ao_rmw             rmw\_          accumulator bank with read-modify-write
   ao_sweep           swp\_          update sweep, clear and flush
   ao_sweep_update    swu\_          update of one voxel
   ao_sweep_sens      sws\_          sens output of one voxel
   ao_hostmem         hm\_           AXI4 image and accumulator access
   ao_regs            reg\_          AXI4-Lite registers, counters, table writes
   ao_axil_slave      axl\_          AXI4-Lite handshakes and responses
   ao_recip           rcp\_          table-seeded Newton reciprocal
   ao_fnorm           fn\_           float normalization
   ao_fmul            fm\_           float multiply
   ao_ram_1r1w        ram\_          1R1W RAM wrapper
   ao_reset_sync      rst\_          reset synchronizer
   ================== ============== ====================================================

2 Conventions
=============

* Clock ``clk`` and synchronized active-low reset ``rst_n`` on every unit. The
  top's ``aresetn`` only feeds ``ao_reset_sync``. Flops are reset
  asynchronously: ``always @(posedge clk or negedge rst_n)``.
* Every valid, state and counter flop is reset. Data flops that are qualified
  by a valid are not.
* Ports between units carry the prefix of the driving unit. Registers inside a
  pipeline carry a stage suffix (``_s1``, ``_s2``) counted from the unit's
  input.
* Per-lane and per-bank buses are flattened, element k in bits
  (k+1)W-1:kW.
* A pipeline that cannot stall takes input only when its output buffer has
  room for everything already in flight (credit counting), so arithmetic
  blocks have no enable.
* Parameters: NX, NY, NZ, LANES, BANKS, RAM_LATENCY, QUEUE_DEPTH, MATCH_ITER,
  SENS (0 recon, 1 sens). Derived: NVOX = NX NY NZ, BANK_AW =
  clog2(NVOX / BANKS), LANE_W = clog2(LANES), BANK_W = clog2(BANKS).

3 Memory organization
=====================

Voxel (x, y, z) with linear index v = x + NX (y + NY z) lives in bank
(x + 2y + 4z) mod BANKS at word v / BANKS. The four corners of a step then
fall in four different banks when BANKS is 16. Sixteen voxels consecutive in
x starting at a multiple of 16 share word v / 16 in all sixteen banks, so a
stream beat is one word address in every bank, with voxel j of the beat in
bank (j + 2y + 4z) mod 16. Image banks are 16 bits wide and accumulator banks
32 bits wide, both NVOX / BANKS deep.

The image banks are read by the arbiter in RUN and DRAIN, by the sweep in
SWEEP and by the host port in IDLE, and written by the sweep and the host
port. The accumulator banks sit inside ``ao_rmw``, which owns them in RUN and
DRAIN and hands its direct port to the sweep in SWEEP and CLEAR and to the
host port in IDLE. The top selects each bank port by ``ctl_state``.

4 Unit boundaries
=================

4.1 Screen to setup
-------------------

.. table:: ao_screen outputs

   ======================= ======= =================================================
   Signal                  Width   Meaning
   ======================= ======= =================================================
   scr_valid               1       word for setup (accepted event or subset marker)
   set_ready (in)          1       setup takes it
   scr_marker              1       subset-end marker
   scr_marker_bad          1       marker index differs from SUBSET_NEXT
   scr_ring_a, scr_ring_b  7       rings
   scr_index_a, _b         10      in-ring indices
   scr_tof                 10      signed TOF bin
   scr_mult, scr_add       24      event factors
   scr_time_valid          1       time mark taken
   scr_time                48      its time
   scr_cnt_add             8 x 12  counter increments, counters 0 to 11 and 20
   scr_seeded              1       STATUS.SEQ_SEEDED
   scr_busy                1       a word is in the pipeline or output buffer
   ======================= ======= =================================================

Inputs: ``s_axis_event_*``, ``ctl_take`` (state is RUN and CTRL.RUN is one),
``ctl_barrier_open`` (pulse, reopens after a sweep), and the registers
RING_COUNT, CRYSTALS_PER_RING, NEAR_MIN, TOF_LIMIT, GATE_MASK, RESYNC_LENGTH,
SUBSET_NEXT and the RESYNC pulse. tready is ``ctl_take`` and not barrier and
room in the output register.

4.2 Setup to control
--------------------

The setup reads the in-ring table (a 1R1W RAM, two reads an event) and the
ring table (flops), takes one event every two cycles and emits one record
for each event with a non-empty range and each marker, in order. Events with
an empty range are dropped and counted. The pipeline cannot stall. It ends in
a 32-entry output FIFO, and ``set_ready`` comes from a flop that counts the
events in flight against the free FIFO entries.

.. table:: ao_setup outputs

   ======================= ========== ==============================================
   Signal                  Width      Meaning
   ======================= ========== ==============================================
   set_ready               1          takes scr_* this cycle
   set_valid               1          record or marker valid
   ctl_ready (in)          1          dispatch takes it
   set_marker              1          the entry is a subset-end marker
   set_marker_bad          1          with a wrong subset index
   set_rec                 AO_REC_W   ray record (ao_defs.vh AO_REC_*)
   set_empty_pulse         1          EMPTY_RANGE increment
   set_busy                1          anything in the pipeline or output buffer
   ======================= ========== ==============================================

Table write bus (from ao_regs, also to the lanes): ``reg_tbl_wr``,
``reg_tbl_sel`` (AO_TBL_*), ``reg_tbl_addr`` (10 bits, entry index),
``reg_tbl_data`` (32 bits).

The setup pipeline has 44 stages, counted from the cycle after the second
table read, and the record enters the output FIFO at the end of stage 44. It
is split into the units below. ``ao_setup`` holds the intake and credits, the
stage valids, the carried-field buffers and the output FIFO, and wires the
units together.

.. table:: Setup units

   ================== ========== ===============================================
   Module             Stages     Job
   ================== ========== ===============================================
   ao_setup_endpoint  intake, 1  ring table, two in-ring reads, endpoints A, B
   ao_setup_axis      2 to 4     differences, dominant axis, renaming, norm() of
                                 the direction, midpoint, TOF center
   ao_setup_recip     5 to 18    recip() of the direction, K factors for the clip
   ao_setup_clip      17 to 27   slope estimates and the field-of-view plane range
   ao_setup_slope     21 to 29   residuals, corrections, slopes at Q.40 and Q.32
   ao_setup_length    21 to 36   L0 and IL from the estimates, Newton step to LF
   ao_setup_window    28 to 35   TOF window clip, step range, empty test
   ao_setup_record    36 to 44   start positions, TOF argument and step, record
   ================== ========== ===============================================

Each unit's ports carry the stage at which they are valid as their suffix.
Fields that are produced early and used later are not shifted down the
pipeline. They are written once an event into a circular buffer
(``ao_setup_carry``) at the slot of the buffer's write pointer, and that slot
travels with the event's valid to every stage that reads the buffer. A read
is registered, so the field is used in the stage after the read. Events
enter at most every second cycle, so a buffer written into stage W and read
last at stage R needs (R - W + 1) / 2 entries, rounded up. The buffers are
listed in the next table.

.. table:: Setup carried-field buffers

   ============= ======= ============= ======= =====================================
   Buffer        Written Read at       Entries Fields
   ============= ======= ============= ======= =====================================
   early         5       15            6       norm(\|du\|), \|du\|, xv, xw, NV, NW
   flips         5       21            11      direction flips of v and w
   zeros         5       23            11      dv and dw zero
   nu            5       25            11      NU - 1
   tof_cn        5       26            11      signed TOF center
   plane         5       15, 38        20      va, wa
   ua            5       21, 34        20      ua
   um2           5       29, 34        20      2 ua + du
   neg           5       34            20      du negative
   empty         5       33            20      degenerate direction
   tof_c         5       38            20      TOF center
   tail          5       43            20      marker flags, mult, add, axis
   slope         29      35, 43        8       corrected slopes sv40, sw40
   length        36      43            4       L
   ============= ======= ============= ======= =====================================

No stage holds more than one level of multiplication.
Products wider than about 16 x 16 bits are formed by ``ao_setup_mul`` in three
stages. It cuts each signed operand into low and high halves and multiplies
the unsigned pieces, so that no multiplier sees a sign extension. A negative
operand instead subtracts the other operand from the upper half of the
product. The second stage adds the pieces into the low and high halves of
a x b, and the third stage joins the halves.

4.3 Control
-----------

.. table:: ao_control outputs

   ======================= ========== ==============================================
   Signal                  Width      Meaning
   ======================= ========== ==============================================
   ctl_state               3          AO_ST_*
   ctl_take                1          screen may take words
   ctl_barrier_open        1          pulse on entry to RUN
   ctl_ready               1          to setup
   ctl_rec_valid           LANES      one-hot, record offered to lane l
   ctl_rec                 AO_REC_W   record, shared by all lanes
   ctl_sweep_start         1          pulse, with ctl_sweep_mode
   ctl_sweep_mode          2          AO_SWEEP_UPDATE, _PASS or _CLEAR
   ctl_flush_go            1          a pending flush may be served
   ctl_clear_ack           1          pulse, CLEAR_ACC taken
   ctl_run_clear           1          pulse, hardware clears CTRL.RUN
   ctl_subset_next         1          pulse, SUBSET_NEXT advances
   ctl_subset_err          1          pulse, subset index error
   ctl_cmd_pending         1          a command waits in IDLE, no new host burst
   ctl_acc_dirty           1          STATUS.ACC_DIRTY
   ctl_sticky_set          7          sticky set pulses
   ctl_cnt_add             21 x 8     counter increments
   ======================= ========== ==============================================

Inputs: ``reg_run``, ``reg_clear_pending``, ``reg_flush_pending``,
``hm_burst_open``, ``set_*``, ``lan_rec_ready``, ``lan_idle``, ``arb_idle``
(both sides), ``rat_idle``, ``rmw_idle`` (all banks), ``scr_busy``,
``set_busy``, ``swp_done``, ``swp_frame_err``, ``swp_flush_done``,
``rmw_inc_pulse`` (any bank) and ``hm_acc_write_nonzero``. DRAIN ends only
after every idle input has been high for four cycles in a row, which covers
the cycle in which a record or a result passes between two units.

4.4 Lanes and arbiter
---------------------

A lane has four ports on each side, port p serving the banks with b mod 4 =
p. It pushes at most four corners a cycle, never two into one bank. Push
slot k carries corner k, whatever its bank, and the arbiter steers it by its
bank number. Entries are listed from the most significant field, so the
word address is always in the low bits of a push. A push
into a queue is allowed when that queue's registered full flag is low, and
the arbiter takes every push it is offered.

.. table:: ao_lane ports

   ======================= ===================== ===================================
   Signal                  Width                 Meaning
   ======================= ===================== ===================================
   lan_rec_ready           1                     a slot is free
   lan_idle                1                     no slot in use, pipelines empty
   lan_img_valid           4                     forward corner pushes
   lan_img_bank            4 x BANK_W            bank of each push
   lan_img_entry           4 x (BANK_AW+25+2)    {addr, weight, tag}
   arb_img_full (in)       BANKS                 this lane's image queues full
   ret_valid (in)          4                     image return per port
   ret_entry (in)          4 x (25+2+16)         {weight, tag, voxel}
   lan_rat_valid           1                     forward sum complete
   rat_grant (in)          1                     ratio unit took it
   lan_rat_entry           2+48+24+24+17         {tag, fsum, mult, add, len}
   rat_ret_valid (in)      1                     scale for this lane
   rat_ret_entry (in)      2+25+6                {tag, mant, shift}
   lan_acc_valid           4                     backward increment pushes
   lan_acc_bank            4 x BANK_W
   lan_acc_entry           4 x (BANK_AW+32)      {addr, inc}
   arb_acc_full (in)       BANKS                 this lane's accumulator queues full
   ======================= ===================== ===================================

Other lane inputs: ``ctl_rec_valid[l]``, ``ctl_rec``, the table write bus
(TOF table), ``reg_tof_en`` and, in the sens build, ``reg_acc_frac``.

A stepper takes AO_STEP_LATENCY = 10 stages from a step to its corner
weights, listed below. The two positions and the TOF argument are
accumulated in two halves each, with the carry between the halves
registered, and stage 1 joins them, so the step loop holds no add wider than
23 bits. Each product of the weights is cut into two pieces
of at most 25 x 17 bits, and the sum of the pieces and the rounding half
take the next stage. The increment adds AO_INC_LATENCY = 4 stages on the
backward side, and the step buffers hold AO_STEP_LATENCY + 3 and
AO_STEP_LATENCY + AO_INC_LATENCY + 3 steps, so a stepper can issue every
cycle.

.. table:: Stepper stages

   ===== ====================================================================
   Stage Work
   ===== ====================================================================
   1     position and TOF argument halves joined, integer and fraction split
   2     TOF distance and table index
   3     TOF table read of the entry and the next one
   4     chord, bilinear complements
   5     chord times the two halves of the interpolation fraction
   6     TOF weight with rounding and clamp, bounds, banks, addresses
   7     pieces of cw x t and fw x t
   8     T0 and T1, rounded
   9     pieces of the four corner products
   10    corner weights, rounded
   ===== ====================================================================

In the sens build ``ao_lane_scale`` forms the scale of each accepted record
in five stages. Three stages take mult x L from piece products in
``ao_setup_mul``, one stage normalizes the product, and the last registers
the exponent sum, the clamps and the selected mantissa and shift. The slot
stays QUEUED until the scale is written, and its tag enters the backward
queue in the same cycle.

``ao_arbiter`` is instantiated once per side with a payload width. Its inputs
are every lane's pushes (LANES x 4 valid, bank and payload) and its outputs
are the full flags (LANES x BANKS), one matched request per bank
(``arb_bank_valid``, ``arb_bank_lane``, ``arb_bank_payload``) and
``arb_idle``. The payload starts with the word address in its low BANK_AW
bits. ``ao_return`` delays the image side's matches by RAM_LATENCY and steers
each bank's read data, weight and tag to port (b mod 4) of the matched lane.
Its outputs are registered, so ``ret_valid`` follows ``arb_bank_valid`` by
RAM_LATENCY + 1 cycles.

With N = LANES and M = BANKS / 4, the head of a queue that keeps requesting
is popped within W = N + M - 1 + (M - 1)(N - 1)(N + 2) / 2 cycles, which is
34 at the pnr and full sizes and 2 at the formal size, and any entry within
QUEUE_DEPTH x W cycles. The bound follows from the pointer rules of
iterative round-robin matching ("Design of a Scheduling Mechanism for an ATM
Switch", section 4.6.3). The arbiter's checker and testbench check it.

4.5 Ratio unit
--------------

``ao_ratio`` takes ``lan_rat_valid`` and ``lan_rat_entry`` of every lane,
grants one a cycle in rotating order (``rat_grant``), and after a fixed
latency broadcasts ``rat_ret_valid``, ``rat_ret_lane`` and ``rat_ret_entry``.
It is never stalled. It also drives ``rat_clamp_pulse`` and ``rat_idle``.
Registers: IMG_FRAC, ACC_FRAC, FLOOR.

4.6 Accumulator banks
---------------------

An increment is read in s0, added in s(RAM_LATENCY + 1) and written
RAM_LATENCY + 2 cycles after ``arb_bank_valid``. The RAM word is registered
once before the add. The base of the add is chosen one stage ahead from the
RAM word and the results of the last RAM_LATENCY + 2 adds, so an increment
that directly follows one to the same word takes that result and the adder
stage holds only a two-way select and the add.

The bank RAM is organized as NVOX / (2 BANKS) rows of two words, word w in
half w mod 2 of row w / 2. Every write-back writes its whole row, the
updated word beside the value of its neighbour that travelled with it, and
forwarding compares rows, so an increment that follows one to either word of
its row takes the row from that result. A register-file row that is read on
the edge that writes it returns undefined data, in the unwritten columns too,
and the row organization makes every such read one that forwarding replaces.
The RAM wrapper is read with two words a row (WORDS = 2), so the addressed
word of an increment or a direct read arrives in the low half and its
neighbour in the high half.
Direct writes keep a 32-bit mask on their half of the row. ``rmw_inc_pulse`` and
``rmw_sat_pulse`` follow the write by one cycle, and ``rmw_idle`` stays low
until they have been issued. The ports are listed below.

.. table:: ao_rmw ports

   ======================= ========== ==============================================
   Signal                  Width      Meaning
   ======================= ========== ==============================================
   arb_bank_valid (in)     1          increment
   arb_bank_payload (in)   BANK_AW+32 increment above the address
   dir_sel (in)            1          direct port owns the RAM
   dir_rd_en, dir_rd_addr  1, BANK_AW direct read
   dir_wr_en, dir_wr_addr  1, BANK_AW direct write
   dir_wr_data, _mask      32, 32     data and bit mask
   rmw_rd_data             32         read data, RAM_LATENCY after dir_rd_en
   rmw_sat_pulse           1          a voxel reached 2^32 - 1, one cycle after
                                      its write
   rmw_inc_pulse           1          an increment was written, one cycle after
                                      the write
   rmw_idle                1          pipeline empty
   ======================= ========== ==============================================

4.7 Sweep and host port
-----------------------

``ao_sweep`` and ``ao_hostmem`` each drive sixteen image bank ports
(``*_img_rd_en``, ``_rd_addr``, ``_wr_en``, ``_wr_addr``, ``_wr_data``,
``_wr_mask``) and sixteen accumulator direct ports (the same, 32 bits wide)
and read ``img_rd_data`` and ``acc_rd_data`` (the banks' ``rmw_rd_data``). The sweep is started by
``ctl_sweep_start`` and answers ``swp_done``, ``swp_frame_err``,
``swp_update_sat_add`` (0 to 16 a cycle), ``swp_flush_done`` and
``swp_flushing``. The host port serves bursts when ``ctl_state`` is IDLE and
no command is pending (``ctl_cmd_pending``), and drives ``hm_burst_open``
and ``hm_acc_write_nonzero``.

The sweep reads each accumulator word and clears it after its data has
returned. It clears a row of two words once the odd word's data is back, the
even word in that cycle and the odd word in the next, so no clear meets a
read of its own row. The image write of a beat trails its read by
PIPE_LATENCY cycles, and a read is held back for a cycle when the image write
of that cycle falls in the four-word macro row it would read. That can only
happen after reads were held back by the output buffer or the invsens stream.

The sweep's output buffer holds PIPE_LATENCY + 4 beats in a RAM behind
``ao_ram_1r1w`` (read latency 1), with a two-beat head queue that drives the
image stream. A flop array of that depth would pass the 4,096-bit limit of
the RAM wrapper in the sens build.

4.8 Registers
-------------

``ao_regs`` takes ``cnt_add`` (AO_CNT_COUNT x 8 bits, counter n in bits
8n+7:8n), the status inputs and the sticky set pulses, and drives every
configuration register (``reg_*``), the commands (``reg_run``,
``reg_clear_pending``, ``reg_flush_pending``, ``reg_cnt_clear``,
``reg_resync``), the table write bus and ``irq``.

The AXI4-Lite handshakes are placed in ``ao_axil_slave``, which the sorter
shares. It takes one write and one read at a time and holds every ready low
in reset and in the release cycle. AW and W are held apart until both have
arrived, and the write strobe is then high for one cycle with the registered
word address, data and byte strobes. The decode returns its error flag in
that cycle, and B follows on the next edge. A read strobe is high in the
cycle after the AR transfer, with the registered word address. The decode
data and error flag are sampled READ_LATENCY cycles later and R follows on
the next edge, with zero data when the flag is set. ``ao_regs`` decodes
reads without a stage (READ_LATENCY 0), so R follows AR by two cycles. The
decode side of the front end is listed below.

.. table:: AXI4-Lite front end decode ports

   ============== ===== ============ ==============================================
   Port           Dir   Width        Description
   ============== ===== ============ ==============================================
   write_strobe   out   1            AW and W both held, one cycle
   write_word     out   ADDR_W - 2   word address of the write
   write_data     out   DATA_W       write data
   write_strb     out   DATA_W / 8   byte strobes of the write
   write_error    in    1            answer SLVERR, sampled with write_strobe
   read_strobe    out   1            cycle after the AR transfer
   read_word      out   ADDR_W - 2   word address of the read, held until the
                                     next AR transfer
   read_data      in    DATA_W       sampled READ_LATENCY cycles after
                                     read_strobe
   read_error     in    1            answer SLVERR, sampled with read_data
   ============== ===== ============ ==============================================

5 Shared arithmetic
===================

.. table:: Shared arithmetic blocks

   ============ ================ ========= ===========================================
   Module       Latency          Ports     Function
   ============ ================ ========= ===========================================
   ao_fnorm     AO_FNORM_LATENCY fn_value  norm() of an IN_W-bit unsigned value, out
                                           fn_mant (25), fn_exp (10, signed), fn_zero
   ao_fmul      AO_FMUL_LATENCY  a, b      mul() of two floats, out mant, exp, zero
   ao_recip     AO_RECIP_LATENCY mant, exp recip() of a nonzero float
   ============ ================ ========= ===========================================

All three are pure pipelines without valid or enable. The caller delays its
own valid and sideband by the stated latency.

``ao_recip`` looks up a 10-bit seed in one stage, runs two Newton iterations of
five stages each and normalizes the estimate in a final stage. Each
iteration forms mant x est and est x (2 - check) from four piece products of
at most 14 x 14 bits, one stage for the pieces and one for their sum.

6 RAM wrapper
=============

``ao_ram_1r1w`` has parameters WIDTH, DEPTH, LATENCY (1 or 2) and WORDS
(a power of two, 1 by default) and ports ``ram_rd_en``, ``ram_rd_addr``,
``ram_rd_data``, ``ram_wr_en``, ``ram_wr_addr``, ``ram_wr_data`` and
``ram_wr_mask`` (one bit per data bit). Read data appears LATENCY cycles after
``ram_rd_en`` and holds until the next read. With WORDS above 1 a row holds
WORDS words, and the read address carries the word below the row address.
The read port then returns the row rotated so that the addressed word is in
the low bits and the following words sit above it. The wrapper holds this
select beside its own tile and slot selects, so its user keeps no held
select. Writes always address rows. Arrays of 4,096 bits or less are flops. Larger arrays are tiled from
the PDK's 1R1W register-file macros when ``AO_USE_MACROS`` is defined, and
are a behavioral array otherwise. Words narrower than 64 bits are packed
into a macro row (two 32-bit or four 16-bit words).

The register-file Liberty gives no outcome for a row that is read and
written on one edge, so a read of a word written in the same cycle is
undefined, and with macros so is a read of any word that shares a macro row
with the written one. Flops and the behavioral array return the old data in
both cases. Every user of the wrapper either never reads such a row or
discards the data: the accumulator banks forward by rows (section 4.6), the
sweep orders its clears and image writes (section 4.7), and the host port
never overlaps a read burst with a write burst. The strict simulation models
of the macros return X for such reads, and the RAM wrapper checker fails on
an X read of a written word.
