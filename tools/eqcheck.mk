# =============================================================================
# eqcheck.mk : equivalence of the pnr-size netlist and the RTL
# =============================================================================

EQ_TOOL     ?= eqcheck
EQ_DIR      ?= $(CURDIR)/build/eqcheck
EQ_SOURCE   ?= $(CURDIR)
EQ_THREADS  ?= 2
EQ_MACRO    := /opt/orfs/flow/platforms/asap7/lib/NLDM/fakeregfile_128x64.lib
EQ_PARAMS    = $(shell sed -n 's/^localparam integer CFG_\([A-Z_]*\) *= *\([0-9]*\);.*/-G \1=\2/p' \
                 $(EQ_SOURCE)/rtl/include/ao_size_pnr.vh | grep -v TOF_ENTRIES)

.PHONY: eqcheck eqcheck-synth eqcheck-ref eqcheck-run

eqcheck: eqcheck-synth eqcheck-ref eqcheck-run

# -----------------------------------------------------------------------------
# Netlist with its inner stages
# -----------------------------------------------------------------------------
# The stages leave the netlist unchanged, so it is the one that layout takes.
eqcheck-synth:
	rm -rf $(EQ_DIR)/in/net $(EQ_DIR)/in/stages
	mkdir -p $(EQ_DIR)/in/net
	cd $(EQ_SOURCE) && SYNTH_THREADS=$(EQ_THREADS) SYNTH_STAGES=$(EQ_DIR)/in/stages \
	  $(SYNTH_TOOL) $(CURDIR)/$(SYNTH_SCRIPT) ao_recon rtl/recon.f rtl/include/ao_size_pnr.vh \
	  $(CURDIR)/$(SYNTH_SDC) $(EQ_DIR)/in/net > $(EQ_DIR)/in/net/synth.log 2>&1 || \
	  { tail -n 20 $(EQ_DIR)/in/net/synth.log; exit 1; }

# -----------------------------------------------------------------------------
# Word-level reference of the RTL, macros as boxes
# -----------------------------------------------------------------------------
eqcheck-ref:
	mkdir -p $(EQ_DIR)/in
	cd $(EQ_SOURCE) && $(SYNTH_TOOL) ref --top ao_recon --lib $(EQ_MACRO) \
	  --language 1364-2005 -D AO_USE_MACROS $(EQ_PARAMS) -f rtl/recon.f \
	  -o $(EQ_DIR)/in/ref.v --findings $(EQ_DIR)/in/findings.txt \
	  > $(EQ_DIR)/in/ref.log 2>&1 || { tail -n 20 $(EQ_DIR)/in/ref.log; exit 1; }
	cat $(EQ_DIR)/in/findings.txt

# -----------------------------------------------------------------------------
# Proof
# -----------------------------------------------------------------------------
# Only exit 0 passes. Exit 2 (no answer) is a failure like any other.
eqcheck-run:
	sed "s/@THREADS@/$(EQ_THREADS)/" tools/eqcheck_job.yaml > $(EQ_DIR)/job.yaml
	cd $(EQ_DIR) && $(EQ_TOOL) --config job.yaml > run.log 2>&1; \
	  status=$$?; tail -n 20 run.log; \
	  if [ $$status -ne 0 ]; then echo "equivalence: exit $$status, not proved"; exit 1; fi
	@echo "equivalence: proved"
