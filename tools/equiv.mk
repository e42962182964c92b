# =============================================================================
# equiv.mk : equivalence of the layout netlist, unit by unit and routed
# =============================================================================

EQ_TOOL     ?= eqcheck
EQ_TOP       = ao_$(LAYOUT_BUILD)
EQ_LIST      = rtl/$(LAYOUT_BUILD).f
EQ_DIR      ?= $(CURDIR)/build/equiv/$(LAYOUT_BUILD)
EQ_SOURCE   ?= $(CURDIR)
EQ_THREADS  ?= 2
EQ_JOBS     ?= 2
EQ_SIZE     ?= rtl/include/ao_size_pnr.vh
EQ_MACRO    := /opt/orfs/flow/platforms/asap7/lib/NLDM/fakeregfile_128x64.lib
EQ_JOB      := $(CURDIR)/tools/eqcheck_job.yaml
EQ_ROUTED_JOB := $(CURDIR)/tools/eqcheck_routed_job.yaml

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
EQ_JOINED    = $(EQ_DIR)/joined/$(EQ_TOP).v
EQ_MANIFEST  = $(EQ_DIR)/joined/manifest.txt
EQ_ROUTED    = $(PNR_RESULTS)/6_final.v

.PHONY: equiv equiv-sens equiv-list equiv-build equiv-join equiv-units equiv-routed
.PHONY: equiv-unit equiv-unit-build equiv-unit-prove

equiv:
	$(MAKE) --no-print-directory equiv-units
	$(MAKE) --no-print-directory equiv-routed

equiv-sens:
	$(MAKE) --no-print-directory equiv LAYOUT_BUILD=sens

# -----------------------------------------------------------------------------
# Unit list
# -----------------------------------------------------------------------------
# One row per distinct module and parameter set below the top at EQ_SIZE.
equiv-list:
	mkdir -p $(EQ_DIR)
	cd $(EQ_SOURCE) && $(PYTHON) $(CURDIR)/scripts/eq_units.py --top $(EQ_TOP) \
	  --file-list $(EQ_LIST) --size $(EQ_SIZE) --split "$(EQ_SPLIT)" -o $(EQ_UNITS)

# -----------------------------------------------------------------------------
# Unit netlists and the joined netlist that layout takes
# -----------------------------------------------------------------------------
# Every unit is synthesized again from an empty folder, which drops its
# earlier proof.
equiv-build: equiv-list
	@units=$$(awk '!/^#/ {print $$1}' $(EQ_UNITS)); \
	echo "$$units" | xargs -P $(EQ_JOBS) -I {} $(MAKE) --no-print-directory -s \
	  equiv-unit-build EQ_UNIT={} || { echo "equiv: a unit did not build"; exit 1; }

equiv-join:
	mkdir -p $(EQ_DIR)/joined
	$(PYTHON) $(CURDIR)/tools/join_netlist.py --units $(EQ_UNITS) --dir $(EQ_DIR) \
	  --top $(EQ_TOP) -o $(EQ_JOINED) --manifest $(EQ_MANIFEST)

# -----------------------------------------------------------------------------
# Every unit proof in turn
# -----------------------------------------------------------------------------
# A unit that has no netlist yet is built first. Only exit 0 of every proof
# passes, and a later unit still runs after a failure.
equiv-units:
	@test -s $(EQ_UNITS) || $(MAKE) --no-print-directory -s equiv-list
	@rm -f $(EQ_DIR)/results.txt; start=$$(date +%s); failed=0; \
	units=$$(awk '!/^#/ {print $$1}' $(EQ_UNITS)); \
	if [ -n "$(EQ_ONLY)" ]; then units=$$(echo "$(EQ_ONLY)" | tr ',' ' '); fi; \
	printf '%-20s %9s %-24s %8s\n' unit cells result seconds | tee $(EQ_DIR)/results.txt; \
	for unit in $$units; do \
	  $(MAKE) --no-print-directory -s equiv-unit EQ_UNIT=$$unit || failed=$$((failed + 1)); \
	  cat $(EQ_DIR)/$$unit/result.txt >> $(EQ_DIR)/results.txt 2>/dev/null || \
	    printf '%-20s %9s %-24s %8s\n' $$unit - "did not run" - | tee -a $(EQ_DIR)/results.txt; \
	done; \
	total=$$(( $$(date +%s) - start )); \
	echo "equivalence: $$(echo $$units | wc -w) units, $$failed not proved, $$total s" \
	  | tee -a $(EQ_DIR)/results.txt; \
	test $$failed -eq 0

# -----------------------------------------------------------------------------
# One unit: netlist with stages and reference, then the proof
# -----------------------------------------------------------------------------
EQ_ROW = row=$$(awk -v unit="$(EQ_UNIT)" '$$1 == unit' $(EQ_UNITS)); \
	if [ -z "$$row" ]; then echo "equiv: no unit $(EQ_UNIT) in $(EQ_UNITS)"; exit 1; fi; \
	set -- $$row; unit=$$1; module=$$2; clock=$$4; boxes=$$(echo $$5 | tr ',' ' '); \
	[ "$$boxes" = "-" ] && boxes=; shift 5; params="$$*"; dir=$(EQ_DIR)/$$unit

equiv-unit:
	@$(EQ_ROW); test -s $$dir/in/net/$$module.v -a -s $$dir/in/ref.v || \
	  $(MAKE) --no-print-directory -s equiv-unit-build EQ_UNIT=$(EQ_UNIT) || exit 1; \
	$(MAKE) --no-print-directory -s equiv-unit-prove EQ_UNIT=$(EQ_UNIT)

# The unit's parameters become a size file of its own for the synthesis
# script, and the constraints take the unit's clock port.
equiv-unit-build:
	@$(EQ_ROW); rm -rf $$dir; mkdir -p $$dir/in/net; \
	report() { printf '%-20s %9s %-24s %8s\n' "$$unit" "$$1" "$$2" "$$3" | tee $$dir/result.txt; }; \
	for param in $$params; do \
	  echo "localparam integer CFG_$${param%%=*} = $${param#*=};"; \
	done > $$dir/in/size.vh; \
	sed "s/^set clk_port .*/set clk_port        $$clock/" $(CURDIR)/$(SYNTH_SDC) > $$dir/in/unit.sdc; \
	if ! (cd $(EQ_SOURCE) && SYNTH_THREADS=$(EQ_THREADS) SYNTH_STAGES=$$dir/in/stages \
	      SYNTH_BOXES="$$boxes" $(SYNTH_TOOL) $(CURDIR)/$(SYNTH_SCRIPT) $$module $(EQ_LIST) \
	      $$dir/in/size.vh $$dir/in/unit.sdc $$dir/in/net > $$dir/synth.log 2>&1); then \
	  report - "synthesis failed" -; exit 1; \
	fi; \
	ref_args="--top $$module --lib $(EQ_MACRO) --language 1364-2005 -D AO_USE_MACROS"; \
	for param in $$params; do ref_args="$$ref_args -G $$param"; done; \
	for box in $$boxes; do ref_args="$$ref_args --blackbox $$box"; done; \
	[ -n "$$boxes" ] && ref_args="$$ref_args --boxes-by-parameters"; \
	if ! (cd $(EQ_SOURCE) && $(SYNTH_TOOL) ref $$ref_args -f $(EQ_LIST) -o $$dir/in/ref.v \
	      --findings $$dir/in/findings.txt > $$dir/ref.log 2>&1); then \
	  report - "reference failed" -; rm -f $$dir/in/ref.v; exit 1; \
	fi

# golden_x is free unless the findings name x, z, undriven, full_case or
# parallel_case. The netlist's digest is kept beside a pass, so that the
# routed proof can tell that the joined netlist holds exactly this netlist.
equiv-unit-prove:
	@$(EQ_ROW); rm -f $$dir/proved.sha256; \
	report() { printf '%-20s %9s %-24s %8s\n' "$$unit" "$$1" "$$2" "$$3" | tee $$dir/result.txt; }; \
	cells=$$(awk '$$1 == "cells" {print $$2}' $$dir/in/net/results.txt); \
	golden_x=free; \
	grep -Eq '^(x|z|undriven|full_case|parallel_case) ' $$dir/in/findings.txt && golden_x=dont_care; \
	sed -e "s/@TOP@/$$module/g" -e "s/@CLOCK@/$$clock/" -e "s/@THREADS@/$(EQ_THREADS)/" \
	  -e "s/@BUDGET@/$(EQ_BUDGET)/" -e "s/@GOLDEN_X@/$$golden_x/" $(EQ_JOB) > $$dir/job.yaml; \
	digest=$$(sha256sum < $$dir/in/net/$$module.v | cut -d' ' -f1); \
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
	[ $$status -eq 0 ] && echo $$digest > $$dir/proved.sha256; \
	test $$status -eq 0

# -----------------------------------------------------------------------------
# Routed netlist against the joined netlist
# -----------------------------------------------------------------------------
# Every module of the joined netlist must be a netlist whose unit proof
# passed, digest for digest. The proof then pairs the flops one to one, so
# only the buffering, sizing and clock tree of layout lie between the two.
equiv-routed:
	@test -s $(EQ_MANIFEST) || { echo "equiv: no joined netlist $(EQ_MANIFEST); run make pnr"; exit 1; }
	@test -s $(EQ_ROUTED) || { echo "equiv: no routed netlist $(EQ_ROUTED); run make pnr"; exit 1; }
	@missing=0; while read unit module digest; do \
	  proved=$$(cat $(EQ_DIR)/$$unit/proved.sha256 2>/dev/null); \
	  if [ "$$proved" != "$$digest" ]; then \
	    echo "equiv: $$module of unit $$unit is not a proved netlist"; missing=$$((missing + 1)); \
	  fi; \
	done < $(EQ_MANIFEST); \
	test $$missing -eq 0 || { echo "equiv: $$missing modules not covered by a unit proof"; exit 1; }
	rm -rf $(EQ_DIR)/routed
	mkdir -p $(EQ_DIR)/routed/in
	cp $(EQ_JOINED) $(EQ_DIR)/routed/in/joined.v
	cp $(EQ_ROUTED) $(EQ_DIR)/routed/in/routed.v
	sed -e "s/@TOP@/$(EQ_TOP)/g" -e "s/@THREADS@/$(EQ_THREADS)/" -e "s/@BUDGET@/$(EQ_BUDGET)/" \
	  $(EQ_ROUTED_JOB) > $(EQ_DIR)/routed/job.yaml
	@cd $(EQ_DIR)/routed && start=$$(date +%s); \
	  timeout $$(( $(EQ_BUDGET) + 600 )) $(EQ_TOOL) --config job.yaml > run.log 2>&1; \
	  status=$$?; seconds=$$(( $$(date +%s) - start )); tail -n 3 run.log; \
	  echo "equivalence: routed netlist against the joined netlist, exit $$status, $$seconds s" \
	    | tee result.txt; \
	  test $$status -eq 0
