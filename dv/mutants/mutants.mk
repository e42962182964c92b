# =============================================================================
# mutants.mk : mutation campaign on copies of the unit RTL
# =============================================================================
ifndef SIM_TEMPLATE
include tools/tools.mk
endif

PYTHON       ?= python3
MUTANT_JOBS  ?= 8
MUTANT_BUILD ?= build/mutants
MUTANT_ARGS  ?=

# -----------------------------------------------------------------------------
# Waived survivors, at most two, each with its reason
# -----------------------------------------------------------------------------
# M60: the exponent of a zero product is never read. The ratio unit and the
# sens sweep test the zero flag before the exponent, and the setup never
# multiplies by zero. A proof would need the whole ratio pipeline.
# M72: a carry buffer slot never reaches its depth, because every slot comes
# from a write pointer that wraps at the depth, so the zero read is unused.
MUTANT_WAIVERS := M60 M72

# -----------------------------------------------------------------------------
# Open survivors, listed in the known issues: reported, but no failure
# -----------------------------------------------------------------------------
# None at present
MUTANT_OPEN :=

# -----------------------------------------------------------------------------
# Survivors proved equivalent, as ID:MODULE:NETS[:PARAMETERS], with the nets
# left unpaired and the parameters set apart from the pnr size. A module
# marked MODULE@reset is proved on every run from reset, with the nets
# marked !NET cut to free inputs
# -----------------------------------------------------------------------------
# M34: the upper bits of beat_wide never reach the bank rotation, which uses
# bits below X_BITS + Y_BITS + 2 of the beat address only.
# M40: in the sens build the forward outstanding counts feed the checker and
# the lint sink only.
MUTANT_PROOFS := M34:ao_sweep:beat_wide+row_index+plane_index+row_in_plane
MUTANT_PROOFS += M40:ao_lane:fwd_outstanding:SENS=1
# M73, M104: both arms of the maximum are equal when the operands are equal.
MUTANT_PROOFS += M73:ao_setup_clip: M104:ao_setup_clip:
# M129, M130: the stage loop of the sens scale is empty at a normalize
# latency of one.
MUTANT_PROOFS += M129:ao_lane_scale: M130:ao_lane_scale:
# M134: a shift of exactly 63 already clears the 26-bit mantissa.
MUTANT_PROOFS += M134:ao_sweep_sens:force_zero_c1
# M167: the mark of a node output reaches only the parent's settle counter,
# which a parent above other nodes does not have, because the tree is complete
# at every allowed INPUTS. Proved here at the default of four inputs.
MUTANT_PROOFS += M167:ao_sorter_merge:ch_mark+g_node?1?.u_node.side_mark
# M223: the filler above the counters' read slots is truncated to the same
# zero width whatever its replication count.
MUTANT_PROOFS += M223:ao_motion_regs:
# M204: the pieces of the RADIUS square still hold every product, because the
# operand is 25 bits with a zero sign bit.
MUTANT_PROOFS += M204:ao_motion_intersect:
# M220: the pad of the reciprocal input is always shifted out, because the
# leading one sits at bit IN_W - 1 or below. Proved at the intersect's IN_W.
MUTANT_PROOFS += M220:ao_motion_recip:value_wide:IN_W=30
# M228, M229: RESYNC clears the seeded flag, and the run length and expected
# count are read only while it is set. The in-order word that sets it also
# loads both, so the value that RESYNC leaves is never read. Proved from reset.
MUTANT_PROOFS += M228:ao_motion_screen@reset:scr_run_len+scr_run_continues_s1
MUTANT_PROOFS += M229:ao_motion_screen@reset:scr_expected+scr_gap_s1+scr_behind_s1
# M65: the setup takes an event at most every other cycle, so the bubble
# ahead of an event carries its long slot, and the empty flag read one stage
# late differs only in bubbles, which the output valid masks. The carried
# flag and the step bounds are cut, because the proof needs no data.
MUTANT_PROOFS += M65:ao_setup@reset:early_empty_read+*empty_s3?+*empty_s44+u_record.empty_q*+u_carry_empty.cb_rd_*+u_carry_empty.g_read*+!u_carry_empty.cb_wr_data+!u_window.lo_s34+!u_window.hi_s34

mutant_comma := ,
mutant_empty :=
mutant_space := $(mutant_empty) $(mutant_empty)
mutant_list   = $(subst $(mutant_space),$(mutant_comma),$(strip $(1)))
mutant_run    = $(PYTHON) scripts/mutants.py run --jobs $(MUTANT_JOBS) --build $(MUTANT_BUILD) \
  $(if $(strip $(MUTANT_WAIVERS)),--waive $(call mutant_list,$(MUTANT_WAIVERS))) \
  $(if $(strip $(MUTANT_PROOFS)),--prove '$(call mutant_list,$(MUTANT_PROOFS))') \
  $(if $(strip $(MUTANT_OPEN)),--open $(call mutant_list,$(MUTANT_OPEN)))

.PHONY: mutants mutants-draw

# -----------------------------------------------------------------------------
# Every row of the table, or the rows that MUTANT_ARGS picks
# -----------------------------------------------------------------------------
# Marked recursive, so that the runner gets make's job server
mutants:
	+$(mutant_run) $(MUTANT_ARGS)

# -----------------------------------------------------------------------------
# Top every unit up to its minimum, after rows have left the table
# -----------------------------------------------------------------------------
mutants-draw:
	$(PYTHON) scripts/mutants.py draw
