# =============================================================================
# pnr.mk : layout of the recon and sens builds at the pnr size
# =============================================================================

# recon or sens; equivalence and gate level follow the same setting
LAYOUT_BUILD  ?= recon

LAYOUT_TOOL   ?= /usr/local/bin/laypnr
FLOW_HOME     ?= /opt/orfs/flow
PNR_TOP        = ao_$(LAYOUT_BUILD)
PNR_DIR       ?= $(CURDIR)/build/pnr/$(LAYOUT_BUILD)
PNR_CORES     ?= 4

# Source root of the RTL, the checkout by default. A snapshot made with
# "git archive HEAD rtl" keeps uncommitted edits out of the netlist.
PNR_SOURCE    ?= $(CURDIR)
PNR_NETLIST    = $(PNR_DIR)/synth/$(PNR_TOP).v
PNR_FLOW_DIR   = $(PNR_DIR)/flow
PNR_REPORTS    = $(PNR_FLOW_DIR)/reports/asap7/$(PNR_TOP)_pnr/base
PNR_LOGS       = $(PNR_FLOW_DIR)/logs/asap7/$(PNR_TOP)_pnr/base

.PHONY: pnr pnr-sens pnr-synth pnr-flow pnr-flow-resume pnr-report

# The steps run one after the other, also under make -j.
pnr:
	$(MAKE) --no-print-directory pnr-synth
	$(MAKE) --no-print-directory pnr-flow
	$(MAKE) --no-print-directory pnr-report

pnr-sens:
	$(MAKE) --no-print-directory pnr LAYOUT_BUILD=sens

# -----------------------------------------------------------------------------
# Joined netlist at the pnr size
# -----------------------------------------------------------------------------
# Layout takes the units of the equivalence check, each synthesized alone and
# joined under the glue of its parent, so that every module it takes is one
# that a unit proof covers.
pnr-synth:
	$(MAKE) --no-print-directory equiv-build EQ_SOURCE=$(PNR_SOURCE)
	$(MAKE) --no-print-directory equiv-join
	mkdir -p $(PNR_DIR)/synth
	cp $(EQ_JOINED) $(PNR_NETLIST)

# -----------------------------------------------------------------------------
# Stock flow, router as its OpenROAD executable
# -----------------------------------------------------------------------------
# Every run starts from an empty flow folder, because the flow would
# otherwise keep stages built from an older netlist.
PNR_RESULTS    = $(PNR_FLOW_DIR)/results/asap7/$(PNR_TOP)_pnr/base
PNR_FLOW_CALL  = /usr/bin/time -f "layout wall time %e s" -o $(PNR_DIR)/flow_time.txt \
	  $(MAKE) -C $(PNR_FLOW_DIR) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
	  PNR_TOP=$(PNR_TOP) \
	  WORK_HOME=$(PNR_FLOW_DIR) \
	  OPENROAD_EXE=$(LAYOUT_TOOL) \
	  NUM_CORES=$(PNR_CORES) \
	  PNR_NETLIST=$(PNR_NETLIST) \
	  PNR_ROOT=$(CURDIR)

pnr-flow:
	test -s $(PNR_NETLIST)
	rm -rf $(PNR_FLOW_DIR)
	mkdir -p $(PNR_FLOW_DIR)
	$(PNR_FLOW_CALL) > $(PNR_DIR)/flow.log 2>&1 || \
	  { tail -n 30 $(PNR_DIR)/flow.log; exit 1; }
	cat $(PNR_DIR)/flow_time.txt

# Resumes a stopped flow at its first stage that is missing or older than
# its inputs. The copied netlist counts as old, so synthesis is not redone.
pnr-flow-resume:
	$(PNR_FLOW_CALL) -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc \
	  >> $(PNR_DIR)/flow.log 2>&1 || \
	  { tail -n 30 $(PNR_DIR)/flow.log; exit 1; }
	cat $(PNR_DIR)/flow_time.txt

# -----------------------------------------------------------------------------
# Routed results
# -----------------------------------------------------------------------------
pnr-report:
	$(PYTHON) syn/pnr/report.py $(PNR_REPORTS)
