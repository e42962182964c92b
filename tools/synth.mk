# =============================================================================
# synth.mk : synthesis and timing of the recon build
# =============================================================================

SYNTH_TOOL       ?= gatesyn
SYNTH_SCRIPT     := tools/synth.tcl
SYNTH_DIR        := build/synth
SYNTH_SDC        := syn/ao_recon.sdc

# Extra NAME=VALUE parameter overrides, such as MATCH_ITER=1
SYNTH_PARAMS     ?=

# $(1) output folder, $(2) size, $(3) top and file list (recon by default)
define synth_run
	mkdir -p $(SYNTH_DIR)/$(1)
	$(SYNTH_TOOL) $(SYNTH_SCRIPT) $(or $(3),ao_recon) rtl/$(or $(3:ao_%=%),recon).f \
	  rtl/include/ao_size_$(2).vh $(SYNTH_SDC) $(SYNTH_DIR)/$(1) $(SYNTH_PARAMS) \
	  > $(SYNTH_DIR)/$(1)/synth.log 2>&1 || \
	  { tail -n 20 $(SYNTH_DIR)/$(1)/synth.log; exit 1; }
	grep -E '\[FLOW-04[0-2]\]' $(SYNTH_DIR)/$(1)/synth.log >> $(SYNTH_DIR)/$(1)/summary.txt
	cat $(SYNTH_DIR)/$(1)/summary.txt
endef

.PHONY: synth synth-pnr synth-sens-pnr

# Full size with bank macros
synth:
	$(call synth_run,full,full)

# Place-and-route size with bank macros
synth-pnr:
	$(call synth_run,pnr,pnr)

# Sens build at the place-and-route size
synth-sens-pnr:
	$(call synth_run,sens_pnr,pnr,ao_sens)
