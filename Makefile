# =============================================================================
# Makefile : lint, elaboration and test targets
# =============================================================================

# -----------------------------------------------------------------------------
# Python environment
# -----------------------------------------------------------------------------
# Every target takes its Python from a virtual environment in the build
# folder, with the pinned packages of dv/model/requirements.txt. The path is
# absolute, because some recipes change folder first.
VENV         := $(CURDIR)/build/venv
VENV_STAMP   := $(VENV)/installed
PYTHON       := $(VENV)/bin/python
VENV_SYSTEM  ?= python3
VENV_TARGETS := model-test sim-test regress coverage mutants mutants-draw \
                throughput throughput-pnr gls pnr-report equiv-list equiv-join throughput-sorter \
                pnr-sorter-report gls-sorter

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk
include tools/equiv.mk
include tools/gls.mk
include tools/sorter.mk
include tools/motion.mk
include dv/perf/perf.mk
include dv/formal/formal.mk
include dv/coverage/coverage.mk
include dv/mutants/mutants.mk
include dv/regress.mk

JOBS   ?= $(shell nproc)
BUILDS := recon sens
# The sorter is linted at every input count it takes
SORTER_INPUTS := 2 4 8
SIM_BUILD ?= build/sim

# Every lint and elaboration step prints its wall time
STEP_TIMER     = scripts/timed
VERILATOR_LINT = $(STEP_TIMER) lint verilator --lint-only -Wall -Irtl/include rtl/lint/waivers.vlt
SLANG_LINT     = $(STEP_TIMER) lint slang --quiet -Irtl/include
ELAB_CMD      := $(STEP_TIMER) elab $(ELAB_CMD)

.PHONY: lint elab test model-test sim-test venv clean

# -----------------------------------------------------------------------------
# Virtual environment
# -----------------------------------------------------------------------------
venv: $(VENV_STAMP)

$(VENV_STAMP): dv/model/requirements.txt
	rm -rf $(VENV)
	$(VENV_SYSTEM) -m venv $(VENV)
	$(PYTHON) -m pip install --quiet --disable-pip-version-check -r dv/model/requirements.txt
	touch $@

$(VENV_TARGETS): $(VENV_STAMP)

# -----------------------------------------------------------------------------
# Lint every shipped build
# -----------------------------------------------------------------------------
lint:
	$(foreach b,$(BUILDS),$(VERILATOR_LINT) -f rtl/$(b).f --top-module ao_$(b) &&) true
	$(foreach b,$(BUILDS),$(SLANG_LINT) -f rtl/$(b).f --top ao_$(b) &&) true
	$(foreach n,$(SORTER_INPUTS),$(VERILATOR_LINT) -f rtl/sorter.f --top-module ao_sorter -GINPUTS=$(n) &&) true
	$(foreach n,$(SORTER_INPUTS),$(SLANG_LINT) -f rtl/sorter.f --top ao_sorter -G INPUTS=$(n) &&) true
	$(VERILATOR_LINT) -f rtl/motion.f --top-module ao_motion
	$(SLANG_LINT) -f rtl/motion.f --top ao_motion

# -----------------------------------------------------------------------------
# Elaboration: no latch, loop, undriven or multiply driven net
# -----------------------------------------------------------------------------
elab:
	$(foreach b,$(BUILDS),$(call elab_top,ao_$(b),rtl/$(b).f) &&) true
	$(call elab_top,ao_sorter,rtl/sorter.f)
	$(call elab_top,ao_motion,rtl/motion.f)

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
test: model-test sim-test

model-test:
	PYTHONPATH=dv/model $(STEP_TIMER) model-test $(PYTHON) -m pytest -q --durations=10 dv/model/tests

# The runners take make's job server when it is there, and the line is marked
# recursive so that make also passes a server of the older pipe form.
sim-test:
	+$(PYTHON) dv/run_tests.py --build $(SIM_BUILD) --jobs $(JOBS) $(if $(ONLY),--only $(ONLY))

# -----------------------------------------------------------------------------
# Continuous integration
# -----------------------------------------------------------------------------
# The six targets run side by side under one job server, each in a make of
# its own, so that the wall time of each is printed as it ends.
CI_TARGETS := lint elab test formal mutants coverage

.PHONY: ci $(addprefix ci-,$(CI_TARGETS))

ci: $(addprefix ci-,$(CI_TARGETS))

$(addprefix ci-,$(CI_TARGETS)): ci-%: $(VENV_STAMP)
	+@$(STEP_TIMER) $* $(MAKE) --no-print-directory $*

clean:
	rm -rf build
