# =============================================================================
# motion.mk : synthesis of the motion corrector
# =============================================================================

MOTION_DIR      ?= $(CURDIR)/build/motion
MOTION_SOURCE   ?= $(CURDIR)
MOTION_THREADS  ?= 2
MOTION_SDC      := syn/motion/ao_motion.sdc
MOTION_SIZE     := $(MOTION_DIR)/size.vh
MOTION_SYNTH    := $(MOTION_DIR)/synth

.PHONY: motion-size synth-motion

# The top has no parameters, so its size file is empty.
motion-size:
	mkdir -p $(MOTION_DIR)
	: > $(MOTION_SIZE)

# -----------------------------------------------------------------------------
# Synthesis of the whole motion corrector
# -----------------------------------------------------------------------------
synth-motion: motion-size
	rm -rf $(MOTION_SYNTH)
	mkdir -p $(MOTION_SYNTH)
	cd $(MOTION_SOURCE) && /usr/bin/time -f "synthesis wall time %e s" -o $(MOTION_SYNTH)/time.txt \
	  env SYNTH_THREADS=$(MOTION_THREADS) $(SYNTH_TOOL) $(CURDIR)/$(SYNTH_SCRIPT) ao_motion \
	  rtl/motion.f $(MOTION_SIZE) $(CURDIR)/$(MOTION_SDC) $(MOTION_SYNTH) \
	  > $(MOTION_SYNTH)/synth.log 2>&1 || { tail -n 20 $(MOTION_SYNTH)/synth.log; exit 1; }
	grep -E '\[FLOW-04[0-2]\]' $(MOTION_SYNTH)/synth.log >> $(MOTION_SYNTH)/summary.txt
	cat $(MOTION_SYNTH)/summary.txt $(MOTION_SYNTH)/time.txt
