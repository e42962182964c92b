# =============================================================================
# perf.mk : throughput measurement in Verilator
# =============================================================================
PERF_DIR     := build/perf
PERF_JOBS    ?= 8
PERF_SEED    ?= 1
PERF_CASE    := dv/tests/cases/throughput.json
PERF_SOURCES := -f rtl/recon.f -f dv/checkers/checkers.f -f dv/tb/tb.f dv/perf/ao_perf_monitor.sv
PERF_DEPS    := $(wildcard rtl/*.v rtl/include/*.vh dv/checkers/*.sv dv/tb/*.sv dv/tb/*.svh) \
                dv/perf/ao_perf_monitor.sv

# Streams run without gaps or back-pressure, so the figure is the block's own
PERF_PLUSARGS := +gap_pct=0 +stall_pct=0 +max_cycles=40000000 +verilator+seed+$(PERF_SEED)

PERF_VERILATOR = verilator --binary --timing --assert -O3 -j $(PERF_JOBS) -Wno-fatal \
                 --top-module tb_top $(PERF_SOURCES)

.PHONY: throughput throughput-pnr

# -----------------------------------------------------------------------------
# Full size, the measured figure
# -----------------------------------------------------------------------------
throughput: $(PERF_DIR)/full/Vtb_top $(PERF_DIR)/cases/throughput/script.txt
	$(PERF_DIR)/full/Vtb_top +case=$(PERF_DIR)/cases/throughput/script.txt \
	    +seed=$(PERF_SEED) $(PERF_PLUSARGS) > $(PERF_DIR)/throughput.log 2>&1; \
	    status=$$?; tail -n 40 $(PERF_DIR)/throughput.log; exit $$status
	$(PYTHON) dv/perf/check_perf.py $(PERF_DIR)/throughput.log \
	    $(PERF_DIR)/cases/throughput/summary.json

$(PERF_DIR)/cases/throughput/script.txt: $(PERF_CASE) $(wildcard dv/model/ao_model/*.py) \
                                         dv/perf/gen_throughput.py | $(VENV_STAMP)
	PYTHONPATH=dv/model $(PYTHON) dv/perf/gen_throughput.py $(PERF_CASE) $(@D)

$(PERF_DIR)/full/Vtb_top: $(PERF_DEPS)
	mkdir -p $(@D)
	$(PERF_VERILATOR) +define+AO_CFG_FULL -Mdir $(@D)

# -----------------------------------------------------------------------------
# Place-and-route size, 10,000 events, for a quick figure
# -----------------------------------------------------------------------------
throughput-pnr: $(PERF_DIR)/pnr/Vtb_top $(PERF_DIR)/cases/throughput_pnr/script.txt
	$(PERF_DIR)/pnr/Vtb_top +case=$(PERF_DIR)/cases/throughput_pnr/script.txt \
	    +seed=$(PERF_SEED) $(PERF_PLUSARGS) > $(PERF_DIR)/throughput_pnr.log 2>&1; \
	    status=$$?; tail -n 40 $(PERF_DIR)/throughput_pnr.log; exit $$status
	$(PYTHON) dv/perf/check_perf.py $(PERF_DIR)/throughput_pnr.log \
	    $(PERF_DIR)/cases/throughput_pnr/summary.json

$(PERF_DIR)/cases/throughput_pnr/script.txt: $(PERF_CASE) $(wildcard dv/model/ao_model/*.py) \
                                             dv/perf/gen_throughput.py | $(VENV_STAMP)
	PYTHONPATH=dv/model $(PYTHON) dv/perf/gen_throughput.py $(PERF_CASE) $(@D) \
	    --reduced

$(PERF_DIR)/pnr/Vtb_top: $(PERF_DEPS)
	mkdir -p $(@D)
	$(PERF_VERILATOR) -Mdir $(@D)
