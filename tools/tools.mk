# Synthesis tool: structural lint of the RTL
GATESYN ?= gatesyn

ELAB_RULES := --rules chip --no-latches
MACRO_MODEL_OPTS := $(foreach f,$(shell cat $(MACRO_F)),--ours $(f))

ELAB_CMD = $(GATESYN) lint --top $(TOP) $(ELAB_RULES) -f $(RTL_F)
ELAB_MACRO_CMD = $(GATESYN) lint --top $(TOP) $(ELAB_RULES) -D SBM_SYNTH_MACROS $(MACRO_MODEL_OPTS) -f $(RTL_F)

# Synthesis at the slow corner with the register-file macros
SYNTH_CMD = $(GATESYN) tools/synth.tcl $(TOP) $(RTL_F) syn/$(TOP).sdc $(BUILD)/synth

include tools/layout.mk
