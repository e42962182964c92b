# =============================================================================
# coverage.mk : RTL line, branch and cover point figures
# =============================================================================
PYTHON    ?= python3
JOBS      ?= $(shell nproc)
COV_BUILD ?= build/coverage

.PHONY: coverage

coverage:
	$(PYTHON) dv/coverage/run_coverage.py --jobs $(JOBS) --build $(COV_BUILD) $(if $(ONLY),--only $(ONLY))
