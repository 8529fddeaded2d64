# Synthesis tool: structural lint of the RTL
GATESYN ?= gatesyn

ELAB_RULES := --rules chip --no-latches
MACRO_MODEL_OPTS := $(foreach f,$(shell cat $(MACRO_F)),--ours $(f))

ELAB_CMD = $(GATESYN) lint --top $(TOP) $(ELAB_RULES) -f $(RTL_F)
ELAB_MACRO_CMD = $(GATESYN) lint --top $(TOP) $(ELAB_RULES) -D SBM_SYNTH_MACROS $(MACRO_MODEL_OPTS) -f $(RTL_F)

# Synthesis at the slow corner with the register-file macros
SYNTH_CMD = $(GATESYN) tools/synth.tcl $(TOP) $(RTL_F) syn/$(TOP).sdc $(BUILD)/synth

# Simulator of the unit testbenches. The version call stands first in the recipes that run
# tools/unit_sim.sh, so that a missing simulator stops them before any test.
POPPY ?= poppy
export POPPY
UNIT_SIM_CHECK = $(POPPY) --version

# Simulator runs of the unit testbenches that bind the checkers of the formal properties
SIM_ASSERT_CMD = sh tools/sim_assertions.sh $(BUILD)/sim_assertions reorder_cam pc ecc rh_tracker

include tools/layout.mk
include tools/gate.mk
