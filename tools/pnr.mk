# =============================================================================
# pnr.mk : layout of the recon build at the pnr size
# =============================================================================

LAYOUT_TOOL   ?= /usr/local/bin/laypnr
FLOW_HOME     ?= /opt/orfs/flow
PNR_DIR       ?= $(CURDIR)/build/pnr
PNR_CORES     ?= 6
PNR_THREADS   ?= 6

# Source root of the RTL, the checkout by default. A snapshot made with
# "git archive HEAD rtl" keeps uncommitted edits out of the netlist.
PNR_SOURCE    ?= $(CURDIR)
PNR_NETLIST   := $(PNR_DIR)/synth/ao_recon.v
PNR_FLOW_DIR  := $(PNR_DIR)/flow
PNR_REPORTS   := $(PNR_FLOW_DIR)/reports/asap7/ao_recon_pnr/base
PNR_LOGS      := $(PNR_FLOW_DIR)/logs/asap7/ao_recon_pnr/base

.PHONY: pnr pnr-synth pnr-flow pnr-flow-resume pnr-report

# The steps run one after the other, also under make -j.
pnr:
	$(MAKE) --no-print-directory pnr-synth
	$(MAKE) --no-print-directory pnr-flow
	$(MAKE) --no-print-directory pnr-report

# -----------------------------------------------------------------------------
# Synthesis at the pnr size
# -----------------------------------------------------------------------------
pnr-synth:
	mkdir -p $(PNR_DIR)/synth
	cd $(PNR_SOURCE) && SYNTH_THREADS=$(PNR_THREADS) $(SYNTH_TOOL) $(CURDIR)/$(SYNTH_SCRIPT) \
	  ao_recon rtl/recon.f rtl/include/ao_size_pnr.vh $(CURDIR)/$(SYNTH_SDC) $(PNR_DIR)/synth \
	  > $(PNR_DIR)/synth/synth.log 2>&1 || \
	  { tail -n 20 $(PNR_DIR)/synth/synth.log; exit 1; }
	cat $(PNR_DIR)/synth/summary.txt

# -----------------------------------------------------------------------------
# Stock flow, router as its OpenROAD executable
# -----------------------------------------------------------------------------
# Every run starts from an empty flow folder, because the flow would
# otherwise keep stages built from an older netlist.
PNR_RESULTS   := $(PNR_FLOW_DIR)/results/asap7/ao_recon_pnr/base
PNR_FLOW_CALL  = /usr/bin/time -f "layout wall time %e s" -o $(PNR_DIR)/flow_time.txt \
	  $(MAKE) -C $(PNR_FLOW_DIR) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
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
