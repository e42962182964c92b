# =============================================================================
# gls.mk : gate-level run of a smoke case on the routed netlist
# =============================================================================

GLS_TOOL     ?= poppy sim
GLS_DIR      ?= $(CURDIR)/build/gls/$(LAYOUT_BUILD)
GLS_SOURCE   ?= $(CURDIR)
GLS_CASE_recon := smoke_4lane
GLS_CASE_sens  := sens
GLS_CASE     ?= $(GLS_CASE_$(LAYOUT_BUILD))
GLS_DEFINES   = $(if $(filter sens,$(LAYOUT_BUILD)),+define+AO_SENS)
GLS_SEED     ?= 1
GLS_NETLIST  ?= $(PNR_RESULTS)/6_final.v
GLS_CELLS    := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_MODELS   := $(wildcard $(GLS_CELLS)/asap7sc7p5t_*_RVT_*.v) $(GLS_CELLS)/empty.v

.PHONY: gls gls-sens

# The netlist is copied with its top renamed, so that the parameterized shell
# in syn/gls stands where the testbench expects the top. The ratio record of
# the testbench binds to a unit that a flat netlist lacks, so it is left out;
# every bit-exact check of the scoreboard stays.
gls:
	@test -s $(GLS_NETLIST) || { echo "gls: no netlist $(GLS_NETLIST); run make pnr or pnr-sens, or set GLS_NETLIST"; exit 1; }
	rm -rf $(GLS_DIR)
	mkdir -p $(GLS_DIR)/cases
	sed '0,/^module $(PNR_TOP)\b/s//module $(PNR_TOP)_netlist/' $(GLS_NETLIST) > $(GLS_DIR)/$(PNR_TOP)_netlist.v
	cd $(GLS_SOURCE) && PYTHONPATH=dv/model $(PYTHON) -m ao_model.gen_case \
	  dv/tests/cases/$(GLS_CASE).json $(GLS_DIR)/cases/$(GLS_CASE) > $(GLS_DIR)/gen_case.log 2>&1
	grep -v ao_accuracy_monitor $(GLS_SOURCE)/dv/tb/tb.f > $(GLS_DIR)/tb.f
	cd $(GLS_SOURCE) && /usr/bin/time -f "gate-level wall time %e s" -o $(GLS_DIR)/time.txt \
	  $(GLS_TOOL) -nospecify $(GLS_DEFINES) $(GLS_DIR)/$(PNR_TOP)_netlist.v \
	  $(CURDIR)/syn/gls/$(PNR_TOP)_gls.v \
	  $(addprefix -v ,$(GLS_MODELS)) -v dv/macros/fakeregfile_128x64.v -v dv/macros/ao_regfile_model.v \
	  -f $(GLS_DIR)/tb.f --top tb_top --seed $(GLS_SEED) \
	  +case=$(GLS_DIR)/cases/$(GLS_CASE)/script.txt > $(GLS_DIR)/sim.log 2>&1; \
	  status=$$?; tail -n 5 $(GLS_DIR)/sim.log; cat $(GLS_DIR)/time.txt; \
	  test $$status -eq 0 && grep -q "TEST PASSED" $(GLS_DIR)/sim.log

gls-sens:
	$(MAKE) --no-print-directory gls LAYOUT_BUILD=sens
