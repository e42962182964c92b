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

# -----------------------------------------------------------------------------
# Sorter, words taken a cycle under each policy
# -----------------------------------------------------------------------------
# Each case runs its policies one after another, and the testbench fails a
# policy whose rate is below the case's minimum. Both cases run even when the
# first one fails, and the target fails if either does.
SORTER_PERF_CASES    := sorter_perf sorter_perf_open_window
SORTER_PERF_SCRIPTS  := $(foreach c,$(SORTER_PERF_CASES),$(PERF_DIR)/cases/$(c)/script.txt)
SORTER_PERF_SOURCES  := -f rtl/sorter.f -f dv/checkers/sorter_checkers.f -f dv/sorter/tb_sorter.f
SORTER_PERF_DEPS     := $(wildcard rtl/ao_sorter*.v rtl/ao_reset_sync.v rtl/ao_ram_1r1w.v \
                        rtl/include/*.vh dv/checkers/ao_sorter*.sv dv/sorter/*.sv dv/sorter/*.svh \
                        dv/tb/*.sv dv/tb/*.svh)
SORTER_PERF_PLUSARGS := +gap_pct=0 +stall_pct=0 +max_cycles=20000000 +verilator+seed+$(PERF_SEED)

.PHONY: throughput-sorter

throughput-sorter: $(PERF_DIR)/sorter/Vtb_sorter $(SORTER_PERF_SCRIPTS)
	@failed=0; \
	for case in $(SORTER_PERF_CASES); do \
	  $(PERF_DIR)/sorter/Vtb_sorter +case=$(PERF_DIR)/cases/$$case/script.txt +seed=$(PERF_SEED) \
	    $(SORTER_PERF_PLUSARGS) > $(PERF_DIR)/$$case.log 2>&1 || failed=1; \
	  policies=$$($(PYTHON) -c 'import json, sys; print(" ".join(json.load(open(sys.argv[1]))["policies"]))' \
	    dv/tests/cases/$$case.json); \
	  sed -n 's/^MEASURE \([0-9]*\) words in \([0-9]*\) cycles, \([0-9.]*\) words a cycle.*/\1 \2 \3/p' \
	    $(PERF_DIR)/$$case.log > $(PERF_DIR)/$$case.rates; \
	  awk -v c=$$case -v list="$$policies" 'BEGIN {count = split(list, policy, " ")} \
	    {printf "%-24s %-8s %8d words %8d cycles %7.4f words a cycle\n", c, policy[NR], $$1, $$2, $$3} \
	    END {if (NR != count) {print c ": " NR " MEASURE lines for " count " policies"; exit 1}}' \
	    $(PERF_DIR)/$$case.rates || failed=1; \
	  grep -E '^TEST (PASSED|FAILED)' $(PERF_DIR)/$$case.log || { echo "$$case: no test result"; failed=1; }; \
	done; \
	test $$failed -eq 0

$(SORTER_PERF_SCRIPTS): $(PERF_DIR)/cases/%/script.txt: dv/tests/cases/%.json \
                        $(wildcard dv/model/ao_model/sorter/*.py) | $(VENV_STAMP)
	PYTHONPATH=dv/model $(PYTHON) -m ao_model.sorter.gen_case $< $(@D)

$(PERF_DIR)/sorter/Vtb_sorter: $(SORTER_PERF_DEPS)
	mkdir -p $(@D)
	verilator --binary --timing --assert -O3 -j $(PERF_JOBS) -Wno-fatal --top-module tb_sorter \
	  $(SORTER_PERF_SOURCES) -Mdir $(@D)
