# =============================================================================
# coverage.mk : RTL line, branch and cover point figures
# =============================================================================
PYTHON    ?= python3
JOBS      ?= $(shell nproc)
COV_BUILD ?= build/coverage

.PHONY: coverage

# Marked recursive, so that the runner gets make's job server
coverage:
	+$(PYTHON) dv/coverage/run_coverage.py --jobs $(JOBS) --build $(COV_BUILD) $(if $(ONLY),--only $(ONLY))
