TOP := sbm_top
RTL_F := rtl/sbm_top.f
MACRO_F := rtl/sbm_macro_models.f
CHK_F := rtl/sbm_chk.f
WAIVERS := rtl/lint_waivers.vlt
BUILD := build

VERILATOR ?= verilator
SLANG ?= slang
PYTHON ?= python3
JOBS ?= 1

# Testbench-only Verilator waivers, each with its reason
TB_VFLAGS :=

include tools/tools.mk
include $(wildcard dv/tb/tb.mk)

.PHONY: all lint test elab model formal mutants coverage synth pnr clean

all: lint test elab

# LINT
lint:
	$(VERILATOR) --lint-only -Wall $(WAIVERS) -f $(RTL_F) --top-module $(TOP)
	$(VERILATOR) --lint-only -Wall $(WAIVERS) +define+SBM_SYNTH_MACROS -f $(RTL_F) -f $(MACRO_F) --top-module $(TOP)
	$(VERILATOR) --lint-only -Wall --assert $(WAIVERS) -f $(RTL_F) -f $(CHK_F) --top-module $(TOP)
	$(SLANG) --quiet -f $(RTL_F) --top $(TOP)
	$(SLANG) --quiet -DSBM_SYNTH_MACROS -f $(RTL_F) -f $(MACRO_F) --top $(TOP)
	$(SLANG) --quiet -f $(RTL_F) -f $(CHK_F) --top $(TOP)

# TESTS
test:
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --vflags "$(TB_VFLAGS)"

# ELABORATION
elab:
	$(ELAB_CMD)
	$(ELAB_MACRO_CMD)

# ORDERING MODELS
model:
	bash model/run.sh $(BUILD)/model

# PROOFS
formal:
	bash formal/run.sh $(BUILD)/formal

# PLANTED FAULTS
mutants:
	$(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants --parallel 2 --jobs 1

# COVERAGE
coverage:
	$(PYTHON) dv/coverage/run.py --build $(BUILD)/cov

# SYNTHESIS
synth:
	@mkdir -p $(BUILD)/synth
	$(SYNTH_CMD)

# LAYOUT, UNIT BY UNIT
pnr:
	@mkdir -p $(BUILD)/pnr
	$(PNR_CMD)

clean:
	rm -rf $(BUILD)
