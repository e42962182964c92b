# =============================================================================
# tools.mk : commands of the in-house simulation and synthesis tools
# =============================================================================

# Simulator: compiles and runs in one call, exits nonzero on $error or a
# failed assertion. The runner fills in {files}, {top}, {seed}, {defines}
# and {plusargs}. One build thread a run, because the runners start one run
# a job slot: with a thread a core, top_smoke_4lane took 39 s of CPU time
# against 21 s, and no less wall time.
SIM_TEMPLATE ?= poppy sim --build-threads 1 {defines} {files} --top {top} --seed {seed} {plusargs}
export SIM_TEMPLATE

# Start from a random two-state value in every flop and memory of the DUT
SIM_RANDOM_INIT ?= --two-state=random:{seed} --two-state-module {dut}
export SIM_RANDOM_INIT

# Elaboration check: refuses latches, combinational loops, undriven and
# multiply driven nets.
ELAB_CMD = gatesyn lint --rules chip --no-latches

define elab_top
	$(ELAB_CMD) --top $(1) -f $(2)
endef
