# =============================================================================
# formal.mk : formal proofs of the small configuration
# =============================================================================
FORMAL_SBY   ?= sby
FORMAL_BUILD := build/formal

FORMAL_PROOFS        := arbiter rmw control screen lane fnorm_zero sorter_merge sorter_input \
                        sorter_window sorter_delayed motion_pose motion_flow
FORMAL_TASKS_arbiter := iter1 iter2 wide_iter1 wide_iter2 cover_iter1 cover_iter2 cover_wide
FORMAL_TASKS_rmw     := lat1 lat2 cover_lat1 cover_lat2
FORMAL_TASKS_control := drain cover
FORMAL_TASKS_screen  := forward forward_sens cover cover_sens
FORMAL_TASKS_lane    := slot engine_fwd engine_bwd bounded cover_slot cover_real \
                        cover_engine_fwd cover_engine_bwd bound_fwd bound_bwd complete cover_complete
FORMAL_TASKS_fnorm_zero := floor cover_floor_zero
FORMAL_TASKS_sorter_merge := order nolate cover tree cover_tree
FORMAL_TASKS_sorter_input := screen cover
FORMAL_TASKS_sorter_window := group cover
FORMAL_TASKS_sorter_delayed := queue cover
FORMAL_TASKS_motion_pose := bank cover
FORMAL_TASKS_motion_flow := balance cover cover_full

FORMAL_RUNS := $(foreach p,$(FORMAL_PROOFS),$(addprefix formal-$(p)-,$(FORMAL_TASKS_$(p))))

# Equivalence proofs, each a Yosys script run from the repository root
FORMAL_EQUIV      := fnorm_zero-ratio fnorm_zero-scale fnorm_zero-sens
FORMAL_EQUIV_RUNS := $(addprefix formal-equiv-,$(FORMAL_EQUIV))

.PHONY: formal $(FORMAL_RUNS) $(FORMAL_EQUIV_RUNS)

# -----------------------------------------------------------------------------
# Every task must pass
# -----------------------------------------------------------------------------
# A task passes only on the solver's own pass status, so a failed, unknown,
# timed-out or broken task stops the target. TMPDIR is set to /tmp because ABC
# can hang when the path is long. Under a parallel make the tasks share its
# job server, and alone they run on FORMAL_JOBS jobs.
FORMAL_JOBS  ?= $(shell nproc)
FORMAL_TIMES := $(FORMAL_BUILD)/times.txt

# Longest tasks first, from the run times in the proof notes, so that the
# tasks still running at the end are short ones
FORMAL_LONGEST := sorter_delayed-queue lane-bound_bwd arbiter-iter2 arbiter-iter1 \
                  lane-engine_bwd lane-engine_fwd arbiter-wide_iter2 arbiter-wide_iter1 \
                  fnorm_zero-cover_floor_zero lane-bound_fwd sorter_window-group \
                  sorter_merge-tree lane-cover_engine_fwd lane-cover_engine_bwd lane-slot \
                  sorter_delayed-cover lane-complete lane-cover_complete lane-bounded \
                  sorter_merge-nolate screen-forward_sens equiv-fnorm_zero-ratio screen-forward \
                  lane-cover_real sorter_merge-order
FORMAL_FIRST := $(foreach t,$(addprefix formal-,$(FORMAL_LONGEST)),\
                  $(filter $(t),$(FORMAL_RUNS) $(FORMAL_EQUIV_RUNS)))

formal:
	+@mkdir -p $(FORMAL_BUILD); rm -f $(FORMAL_TIMES); start=$$(date +%s%N); \
	case " $$MAKEFLAGS " in *--jobserver-*) jobs= ;; *) jobs=-j$(FORMAL_JOBS) ;; esac; \
	if $(MAKE) --no-print-directory $$jobs formal-all; then outcome=PASS; else outcome=FAIL; fi; \
	tenths=$$((($$(date +%s%N) - start) / 100000000)); \
	awk -v wall=$$tenths -v outcome=$$outcome \
	  '{ busy += $$1; count++ } END { printf "formal total: %s, %d tasks, %.1f s of task time, %d.%d s wall\n", \
	  outcome, count, busy, wall / 10, wall % 10 }' $(FORMAL_TIMES) /dev/null; \
	[ $$outcome = PASS ]

.PHONY: formal-all
formal-all: $(FORMAL_FIRST) $(filter-out $(FORMAL_FIRST),$(FORMAL_RUNS) $(FORMAL_EQUIV_RUNS))

# Each task prints its wall time and adds it to the list of the target
formal_time = tenths=$$((($$(date +%s%N) - start) / 100000000)); \
	seconds=$$((tenths / 10)).$$((tenths % 10)); \
	echo "$$seconds $*" >> $(FORMAL_TIMES)

$(FORMAL_RUNS): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@proof=$(word 1,$(subst -, ,$*)); task=$(word 2,$(subst -, ,$*)); \
	log=$(FORMAL_BUILD)/$${proof}_$${task}.log; start=$$(date +%s%N); \
	if TMPDIR=/tmp $(FORMAL_SBY) -f -d $(FORMAL_BUILD)/$${proof}_$${task} \
	    dv/formal/$${proof}/ao_$${proof}.sby $${task} > $$log 2>&1; then \
	  $(formal_time); \
	  echo "formal $${proof} $${task}: PASS $$seconds s"; \
	else \
	  $(formal_time); \
	  echo "formal $${proof} $${task}: FAIL $$seconds s (see $$log)"; \
	  grep -E 'DONE|failed assertion|unreached|ERROR' $$log | tail -n 5; \
	  exit 1; \
	fi

# A script passes only when it exits cleanly, which its equiv_status -assert
# allows only with every pair of nets proved.
$(FORMAL_EQUIV_RUNS): formal-equiv-%:
	@mkdir -p $(FORMAL_BUILD)
	@proof=$(word 1,$(subst -, ,$*)); task=$(word 2,$(subst -, ,$*)); \
	log=$(FORMAL_BUILD)/$${proof}_$${task}_equiv.log; start=$$(date +%s%N); \
	if timeout 900 yosys -q -l $$log dv/formal/$${proof}/ao_$${proof}_$${task}.ys > /dev/null 2>&1; then \
	  $(formal_time); \
	  echo "formal $${proof} $${task}: PASS $$seconds s"; \
	else \
	  $(formal_time); \
	  echo "formal $${proof} $${task}: FAIL $$seconds s (see $$log)"; \
	  grep -E 'Of those cells|ERROR' $$log | tail -n 5; \
	  exit 1; \
	fi
