# =============================================================================
# eqcheck.mk : equivalence of the pnr-size netlist, unit by unit
# =============================================================================

EQ_TOOL     ?= eqcheck
EQ_DIR      ?= $(CURDIR)/build/eqcheck
EQ_SOURCE   ?= $(CURDIR)
EQ_THREADS  ?= 2
EQ_SIZE     ?= rtl/include/ao_size_pnr.vh
EQ_MACRO    := /opt/orfs/flow/platforms/asap7/lib/NLDM/fakeregfile_128x64.lib
EQ_JOB      := $(CURDIR)/tools/eqcheck_job.yaml

# Wall budget of one proof in seconds. A proof that runs out ends as exit 2.
# The setup's length unit has taken from 453 s to 1,270 s on a loaded machine.
EQ_BUDGET   ?= 3600

# Modules replaced by their own units, the rest of each checked with them boxed.
# The whole setup found no answer within 1,800 s, while the whole lane took
# about a minute.
EQ_SPLIT    ?= ao_setup

# Comma-separated units to run instead of all of them
EQ_ONLY     ?=

EQ_UNITS     = $(EQ_DIR)/units.txt
EQ_PARAMS    = $(shell sed -n 's/^localparam integer CFG_\([A-Z_]*\) *= *\([0-9]*\);.*/-G \1=\2/p' \
                 $(EQ_SOURCE)/$(EQ_SIZE) | grep -v TOF_ENTRIES)

.PHONY: eqcheck eqcheck-units eqcheck-unit
.PHONY: eqcheck-flat eqcheck-flat-synth eqcheck-flat-ref eqcheck-flat-run

# -----------------------------------------------------------------------------
# Unit list
# -----------------------------------------------------------------------------
# One row per distinct module and parameter set below ao_recon at EQ_SIZE.
eqcheck-units:
	mkdir -p $(EQ_DIR)
	cd $(EQ_SOURCE) && $(PYTHON) $(CURDIR)/scripts/eq_units.py --top ao_recon \
	  --file-list rtl/recon.f --size $(EQ_SIZE) --split "$(EQ_SPLIT)" -o $(EQ_UNITS)

# -----------------------------------------------------------------------------
# Every unit in turn
# -----------------------------------------------------------------------------
# Only exit 0 of every proof passes. A later unit still runs after a failure.
eqcheck: eqcheck-units
	@rm -f $(EQ_DIR)/results.txt; start=$$(date +%s); failed=0; \
	units=$$(awk '!/^#/ {print $$1}' $(EQ_UNITS)); \
	if [ -n "$(EQ_ONLY)" ]; then units=$$(echo "$(EQ_ONLY)" | tr ',' ' '); fi; \
	printf '%-20s %9s %-24s %8s\n' unit cells result seconds | tee $(EQ_DIR)/results.txt; \
	for unit in $$units; do \
	  $(MAKE) --no-print-directory -s eqcheck-unit EQ_UNIT=$$unit || failed=$$((failed + 1)); \
	  cat $(EQ_DIR)/$$unit/result.txt >> $(EQ_DIR)/results.txt 2>/dev/null || \
	    printf '%-20s %9s %-24s %8s\n' $$unit - "did not run" - | tee -a $(EQ_DIR)/results.txt; \
	done; \
	total=$$(( $$(date +%s) - start )); \
	echo "equivalence: $$(echo $$units | wc -w) units, $$failed not proved, $$total s" \
	  | tee -a $(EQ_DIR)/results.txt; \
	test $$failed -eq 0

# -----------------------------------------------------------------------------
# One unit: netlist with stages, reference, proof
# -----------------------------------------------------------------------------
# The unit's parameters become a size file of its own for the synthesis
# script, and the constraints take the unit's clock port.
eqcheck-unit:
	@row=$$(awk -v unit="$(EQ_UNIT)" '$$1 == unit' $(EQ_UNITS)); \
	if [ -z "$$row" ]; then echo "eqcheck: no unit $(EQ_UNIT) in $(EQ_UNITS)"; exit 1; fi; \
	set -- $$row; unit=$$1; module=$$2; clock=$$4; boxes=$$(echo $$5 | tr ',' ' '); \
	[ "$$boxes" = "-" ] && boxes=; shift 5; params="$$*"; \
	dir=$(EQ_DIR)/$$unit; rm -rf $$dir; mkdir -p $$dir/in/net; \
	report() { printf '%-20s %9s %-24s %8s\n' "$$unit" "$$1" "$$2" "$$3" | tee $$dir/result.txt; }; \
	for param in $$params; do \
	  echo "localparam integer CFG_$${param%%=*} = $${param#*=};"; \
	done > $$dir/in/size.vh; \
	sed "s/^set clk_port .*/set clk_port        $$clock/" $(CURDIR)/$(SYNTH_SDC) > $$dir/in/unit.sdc; \
	if ! (cd $(EQ_SOURCE) && SYNTH_THREADS=$(EQ_THREADS) SYNTH_STAGES=$$dir/in/stages \
	      SYNTH_BOXES="$$boxes" $(SYNTH_TOOL) $(CURDIR)/$(SYNTH_SCRIPT) $$module rtl/recon.f \
	      $$dir/in/size.vh $$dir/in/unit.sdc $$dir/in/net > $$dir/synth.log 2>&1); then \
	  report - "synthesis failed" -; exit 1; \
	fi; \
	cells=$$(awk '$$1 == "cells" {print $$2}' $$dir/in/net/results.txt); \
	ref_args="--top $$module --lib $(EQ_MACRO) --language 1364-2005 -D AO_USE_MACROS"; \
	for param in $$params; do ref_args="$$ref_args -G $$param"; done; \
	for box in $$boxes; do ref_args="$$ref_args --blackbox $$box"; done; \
	[ -n "$$boxes" ] && ref_args="$$ref_args --boxes-by-parameters"; \
	if ! (cd $(EQ_SOURCE) && $(SYNTH_TOOL) ref $$ref_args -f rtl/recon.f -o $$dir/in/ref.v \
	      --findings $$dir/in/findings.txt > $$dir/ref.log 2>&1); then \
	  report "$$cells" "reference failed" -; exit 1; \
	fi; \
	golden_x=free; \
	grep -Eq '^(x|z|undriven|full_case|parallel_case) ' $$dir/in/findings.txt && golden_x=dont_care; \
	sed -e "s/@TOP@/$$module/g" -e "s/@CLOCK@/$$clock/" -e "s/@THREADS@/$(EQ_THREADS)/" \
	  -e "s/@BUDGET@/$(EQ_BUDGET)/" -e "s/@GOLDEN_X@/$$golden_x/" $(EQ_JOB) > $$dir/job.yaml; \
	start=$$(date +%s); \
	(cd $$dir && timeout $$(( $(EQ_BUDGET) + 600 )) $(EQ_TOOL) --config job.yaml > run.log 2>&1); \
	status=$$?; seconds=$$(( $$(date +%s) - start )); \
	case $$status in \
	  0) result=proved ;; \
	  1) result="not equivalent" ;; \
	  2) result="no answer" ;; \
	  3) result="netlist refused" ;; \
	  4) result="job refused" ;; \
	  124) result="timed out" ;; \
	  *) result="exit $$status" ;; \
	esac; \
	[ $$status -eq 0 ] && [ $$golden_x = dont_care ] && result="proved, x don't care"; \
	report "$$cells" "$$result" "$$seconds"; \
	test $$status -eq 0

# -----------------------------------------------------------------------------
# Whole top in one proof
# -----------------------------------------------------------------------------
# Kept for reference; at the pnr size it ends without an answer.
EQ_FLAT_DIR  = $(EQ_DIR)/flat

eqcheck-flat:
	$(MAKE) --no-print-directory eqcheck-flat-synth
	$(MAKE) --no-print-directory eqcheck-flat-ref
	$(MAKE) --no-print-directory eqcheck-flat-run

# The stages leave the netlist unchanged, so it is the one that layout takes.
eqcheck-flat-synth:
	rm -rf $(EQ_FLAT_DIR)/in/net $(EQ_FLAT_DIR)/in/stages
	mkdir -p $(EQ_FLAT_DIR)/in/net
	cd $(EQ_SOURCE) && SYNTH_THREADS=$(EQ_THREADS) SYNTH_STAGES=$(EQ_FLAT_DIR)/in/stages \
	  $(SYNTH_TOOL) $(CURDIR)/$(SYNTH_SCRIPT) ao_recon rtl/recon.f $(EQ_SIZE) \
	  $(CURDIR)/$(SYNTH_SDC) $(EQ_FLAT_DIR)/in/net > $(EQ_FLAT_DIR)/in/net/synth.log 2>&1 || \
	  { tail -n 20 $(EQ_FLAT_DIR)/in/net/synth.log; exit 1; }

eqcheck-flat-ref:
	mkdir -p $(EQ_FLAT_DIR)/in
	cd $(EQ_SOURCE) && $(SYNTH_TOOL) ref --top ao_recon --lib $(EQ_MACRO) \
	  --language 1364-2005 -D AO_USE_MACROS $(EQ_PARAMS) -f rtl/recon.f \
	  -o $(EQ_FLAT_DIR)/in/ref.v --findings $(EQ_FLAT_DIR)/in/findings.txt \
	  > $(EQ_FLAT_DIR)/in/ref.log 2>&1 || { tail -n 20 $(EQ_FLAT_DIR)/in/ref.log; exit 1; }
	cat $(EQ_FLAT_DIR)/in/findings.txt

eqcheck-flat-run:
	sed -e "s/@TOP@/ao_recon/g" -e "s/@CLOCK@/aclk/" -e "s/@THREADS@/$(EQ_THREADS)/" \
	  -e "s/@BUDGET@/5400/" -e "s/@GOLDEN_X@/dont_care/" $(EQ_JOB) > $(EQ_FLAT_DIR)/job.yaml
	cd $(EQ_FLAT_DIR) && $(EQ_TOOL) --config job.yaml > run.log 2>&1; \
	  status=$$?; tail -n 20 run.log; \
	  if [ $$status -ne 0 ]; then echo "equivalence: exit $$status, not proved"; exit 1; fi
	@echo "equivalence: proved"
