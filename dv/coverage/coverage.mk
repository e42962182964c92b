# =============================================================================
# coverage.mk : RTL line, branch and cover point figures
# =============================================================================
PYTHON ?= python3
JOBS   ?= $(shell nproc)

.PHONY: coverage

coverage:
	$(PYTHON) dv/coverage/run_coverage.py --jobs $(JOBS) $(if $(ONLY),--only $(ONLY))
