# =============================================================================
# mutants.mk : mutation campaign on copies of the unit RTL
# =============================================================================
ifndef SIM_TEMPLATE
include tools/tools.mk
endif

PYTHON       ?= python3
MUTANT_JOBS  ?= 8
MUTANT_BUILD ?= build/mutants

# -----------------------------------------------------------------------------
# Waived survivors, at most two, each with its reason
# -----------------------------------------------------------------------------
# M04: a counter saturates only after 2^32 counted events, which no simulation
# reaches, and the counters cannot be preset.
MUTANT_WAIVERS := M04

# -----------------------------------------------------------------------------
# Survivors proved equivalent, as ID:MODULE:NETS with the nets left unpaired
# -----------------------------------------------------------------------------
# M34: the upper bits of beat_wide never reach the bank rotation, which uses
# bits below X_BITS + Y_BITS + 2 of the beat address only.
MUTANT_PROOFS := M34:ao_sweep:beat_wide+row_index+plane_index+row_in_plane

mutant_comma := ,
mutant_empty :=
mutant_space := $(mutant_empty) $(mutant_empty)

.PHONY: mutants mutants-draw

# -----------------------------------------------------------------------------
# Every row of the table against its test
# -----------------------------------------------------------------------------
mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(MUTANT_JOBS) --build $(MUTANT_BUILD) \
	  $(if $(strip $(MUTANT_WAIVERS)),--waive $(subst $(mutant_space),$(mutant_comma),$(strip $(MUTANT_WAIVERS)))) \
	  $(if $(strip $(MUTANT_PROOFS)),--prove $(subst $(mutant_space),$(mutant_comma),$(strip $(MUTANT_PROOFS))))

# -----------------------------------------------------------------------------
# Top the table up to fifteen rows a class, after rows have left it
# -----------------------------------------------------------------------------
mutants-draw:
	$(PYTHON) scripts/mutants.py draw
