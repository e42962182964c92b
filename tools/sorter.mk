# =============================================================================
# sorter.mk : synthesis, layout, equivalence and gate level of the sorter
# =============================================================================

SORTER_DIR      ?= $(CURDIR)/build/sorter
SORTER_SOURCE   ?= $(CURDIR)
SORTER_PARAMS   ?= INPUTS=4 MULT_MAX=4 OPENER_DEPTH=32
SORTER_THREADS  ?= 2
SORTER_CORES    ?= 4
SORTER_SDC      := syn/sorter/ao_sorter.sdc
SORTER_SIZE     := $(SORTER_DIR)/size.vh
SORTER_SYNTH    := $(SORTER_DIR)/synth

# Layout and equivalence run the kernel's unit targets with these settings,
# in build/pnr/sorter and build/equiv/sorter.
SORTER_UNITS     = LAYOUT_BUILD=sorter EQ_SIZE=$(SORTER_SIZE) EQ_SPLIT= SYNTH_SDC=$(SORTER_SDC)
SORTER_PNR_DIR  := $(CURDIR)/build/pnr/sorter
SORTER_NETLIST  := $(SORTER_PNR_DIR)/synth/ao_sorter.v
SORTER_FLOW_DIR := $(SORTER_PNR_DIR)/flow
SORTER_RESULTS  := $(SORTER_FLOW_DIR)/results/asap7/ao_sorter_pnr/base
SORTER_REPORTS  := $(SORTER_FLOW_DIR)/reports/asap7/ao_sorter_pnr/base
SORTER_GLS_DIR  := $(SORTER_DIR)/gls
SORTER_GLS_CASE ?= sorter_smoke
SORTER_GLS_SEED ?= 1

.PHONY: sorter-size synth-sorter pnr-sorter pnr-sorter-flow pnr-sorter-report
.PHONY: equiv-sorter gls-sorter

# Parameters as a size file, for the synthesis script and the unit list
sorter-size:
	mkdir -p $(SORTER_DIR)
	for param in $(SORTER_PARAMS); do \
	  echo "localparam integer CFG_$${param%%=*} = $${param#*=};"; \
	done > $(SORTER_SIZE)

# -----------------------------------------------------------------------------
# Synthesis of the whole sorter
# -----------------------------------------------------------------------------
synth-sorter: sorter-size
	rm -rf $(SORTER_SYNTH)
	mkdir -p $(SORTER_SYNTH)
	cd $(SORTER_SOURCE) && /usr/bin/time -f "synthesis wall time %e s" -o $(SORTER_SYNTH)/time.txt \
	  env SYNTH_THREADS=$(SORTER_THREADS) $(SYNTH_TOOL) $(CURDIR)/$(SYNTH_SCRIPT) ao_sorter \
	  rtl/sorter.f $(SORTER_SIZE) $(CURDIR)/$(SORTER_SDC) $(SORTER_SYNTH) \
	  > $(SORTER_SYNTH)/synth.log 2>&1 || { tail -n 20 $(SORTER_SYNTH)/synth.log; exit 1; }
	grep -E '\[FLOW-04[0-2]\]' $(SORTER_SYNTH)/synth.log >> $(SORTER_SYNTH)/summary.txt
	cat $(SORTER_SYNTH)/summary.txt $(SORTER_SYNTH)/time.txt

# -----------------------------------------------------------------------------
# Layout of the joined unit netlists
# -----------------------------------------------------------------------------
# As for the kernel, layout takes the units synthesized alone and joined
# under the top's glue, so that every module it takes has its own proof.
pnr-sorter: sorter-size
	$(MAKE) --no-print-directory pnr-synth $(SORTER_UNITS)
	$(MAKE) --no-print-directory pnr-sorter-flow
	$(MAKE) --no-print-directory pnr-sorter-report

# Every run starts from an empty flow folder.
pnr-sorter-flow:
	test -s $(SORTER_NETLIST)
	rm -rf $(SORTER_FLOW_DIR)
	mkdir -p $(SORTER_FLOW_DIR)
	/usr/bin/time -f "layout wall time %e s" -o $(SORTER_PNR_DIR)/flow_time.txt \
	  $(MAKE) -C $(SORTER_FLOW_DIR) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/sorter/config.mk \
	  WORK_HOME=$(SORTER_FLOW_DIR) \
	  OPENROAD_EXE=$(LAYOUT_TOOL) \
	  NUM_CORES=$(SORTER_CORES) \
	  SORTER_NETLIST=$(SORTER_NETLIST) \
	  SORTER_ROOT=$(CURDIR) > $(SORTER_PNR_DIR)/flow.log 2>&1 || \
	  { tail -n 30 $(SORTER_PNR_DIR)/flow.log; exit 1; }
	cat $(SORTER_PNR_DIR)/flow_time.txt

# Every signal net must have wires and every port a minimum and a maximum
# delay, beside the kernel's figures.
pnr-sorter-report:
	$(PYTHON) syn/pnr/report.py --paths $(SORTER_REPORTS) > $(SORTER_PNR_DIR)/report.txt
	sed -n '1,/^$$/p' $(SORTER_PNR_DIR)/report.txt
	awk '$$1 ~ /^(unrouted_nets|ports_without_delay)$$/ {print; count++; if ($$2 != 0) bad = 1} \
	  END {exit bad || count != 2}' $(SORTER_REPORTS)/signoff_summary.rpt
	cat $(SORTER_PNR_DIR)/flow_time.txt

# -----------------------------------------------------------------------------
# Equivalence
# -----------------------------------------------------------------------------
# Every unit against its RTL, then the routed netlist against the joined one.
equiv-sorter: sorter-size
	$(MAKE) --no-print-directory equiv $(SORTER_UNITS)

# -----------------------------------------------------------------------------
# Gate level
# -----------------------------------------------------------------------------
# The routed netlist runs from unknown values in every flop, with the kit's
# cell models and no timing. The shell in syn/gls stands where the testbench
# expects the top, and the checkers bound to inner modules are left out,
# while the port checker, which also checks that every handshake output is
# known once reset has ended, stays.
SORTER_GLS_NETLIST ?= $(SORTER_RESULTS)/6_final.v

gls-sorter:
	@test -s $(SORTER_GLS_NETLIST) || { echo "gls: no netlist $(SORTER_GLS_NETLIST); run make pnr-sorter"; exit 1; }
	rm -rf $(SORTER_GLS_DIR)
	mkdir -p $(SORTER_GLS_DIR)/cases
	sed '0,/^module ao_sorter\b/s//module ao_sorter_netlist/' $(SORTER_GLS_NETLIST) \
	  > $(SORTER_GLS_DIR)/ao_sorter_netlist.v
	cd $(SORTER_SOURCE) && PYTHONPATH=dv/model $(PYTHON) -m ao_model.sorter.gen_case \
	  dv/tests/cases/$(SORTER_GLS_CASE).json $(SORTER_GLS_DIR)/cases/$(SORTER_GLS_CASE) \
	  > $(SORTER_GLS_DIR)/gen_case.log 2>&1
	cd $(SORTER_SOURCE) && /usr/bin/time -f "gate-level wall time %e s" -o $(SORTER_GLS_DIR)/time.txt \
	  $(GLS_TOOL) -nospecify $(SORTER_GLS_DIR)/ao_sorter_netlist.v $(CURDIR)/syn/gls/ao_sorter_gls.v \
	  $(addprefix -v ,$(GLS_MODELS)) -f dv/sorter/tb_sorter.f --top tb_sorter --seed $(SORTER_GLS_SEED) \
	  +case=$(SORTER_GLS_DIR)/cases/$(SORTER_GLS_CASE)/script.txt +seed=$(SORTER_GLS_SEED) \
	  > $(SORTER_GLS_DIR)/sim.log 2>&1; \
	  status=$$?; tail -n 5 $(SORTER_GLS_DIR)/sim.log; cat $(SORTER_GLS_DIR)/time.txt; \
	  test $$status -eq 0 && grep -q "TEST PASSED" $(SORTER_GLS_DIR)/sim.log
