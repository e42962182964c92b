# =============================================================================
# regress.mk : random cases rerun on new seeds
# =============================================================================
SEEDS         ?= 3
SEED_FIRST    ?= 101
REGRESS_TESTS ?= top_long_random,sorter_long_random,motion_random_poses
REGRESS_BUILD ?= build/regress

REGRESS_SEED_LIST = $(shell seq -s, $(SEED_FIRST) $$(($(SEED_FIRST) + $(SEEDS) - 1)))

.PHONY: regress

# -----------------------------------------------------------------------------
# Every test of REGRESS_TESTS once on each of SEEDS seeds from SEED_FIRST
# -----------------------------------------------------------------------------
regress:
	+$(PYTHON) dv/run_tests.py --build $(REGRESS_BUILD) --jobs $(JOBS) \
	    --only $(REGRESS_TESTS) --seed $(REGRESS_SEED_LIST)
