TOP := sbm_top
RTL_F := rtl/sbm_top.f
MACRO_F := rtl/sbm_macro_models.f
CHK_F := rtl/sbm_chk.f
WAIVERS := rtl/lint_waivers.vlt
BUILD := build

VERILATOR ?= verilator
SLANG ?= slang
PYTHON ?= python3
JOBS ?= $(shell nproc)

# One compiler cache for the tests and the planted faults
export CCACHE_DIR := $(abspath $(BUILD))/ccache

# Testbench-only Verilator waivers, each with its reason
TB_VFLAGS :=

include tools/tools.mk
include $(wildcard dv/tb/tb.mk)

.PHONY: all lint test regress perf-starts elab model formal mutants coverage synth gate pnr clean

all: lint test elab

# LINT
# The six runs are independent, so they share the cores of JOBS, and -k lets every one report.
LINT_RUNS := lint-verilator lint-verilator-macros lint-verilator-checkers lint-slang \
  lint-slang-macros lint-slang-checkers

.PHONY: $(LINT_RUNS)

lint:
	$(MAKE) --no-print-directory -k -O -j $(JOBS) $(LINT_RUNS)

lint-verilator:
	$(VERILATOR) --lint-only -Wall $(WAIVERS) -f $(RTL_F) --top-module $(TOP)

lint-verilator-macros:
	$(VERILATOR) --lint-only -Wall $(WAIVERS) +define+SBM_SYNTH_MACROS -f $(RTL_F) -f $(MACRO_F) --top-module $(TOP)

lint-verilator-checkers:
	$(VERILATOR) --lint-only -Wall --assert $(WAIVERS) -f $(RTL_F) -f $(CHK_F) --top-module $(TOP)

lint-slang:
	$(SLANG) --quiet -j 1 -f $(RTL_F) --top $(TOP)

lint-slang-macros:
	$(SLANG) --quiet -j 1 -DSBM_SYNTH_MACROS -f $(RTL_F) -f $(MACRO_F) --top $(TOP)

lint-slang-checkers:
	$(SLANG) --quiet -j 1 -f $(RTL_F) -f $(CHK_F) --top $(TOP)

# TESTS
test:
	$(UNIT_SIM_CHECK)
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --coverage $(BUILD)/cov --vflags "$(TB_VFLAGS)"

# REGRESSION
# Every unit seed and the further seeds of dv/tests/regress.txt, without coverage counters.
regress:
	$(UNIT_SIM_CHECK)
	$(PYTHON) dv/run_tests.py --regress --jobs $(JOBS) --build $(BUILD)/regress --vflags "$(TB_VFLAGS)"

# TARGET 1 OVER START CYCLES
# perf_stream on seeds 1 to 64 and 88498, each at 24 starts spread evenly from its earliest start
# over a whole round of per-bank refreshes, and at the five starts listed in the script. 1,565 runs
# of 15 to 26 s of CPU each, 7 to 11 hours in all, so it stays outside CI.
perf-starts:
	$(PYTHON) dv/perf_starts.py --jobs $(JOBS) --build $(BUILD)/perf-starts

# ELABORATION
elab:
	$(ELAB_CMD)
	$(ELAB_MACRO_CMD)

# ORDERING MODELS
model:
	bash model/run.sh $(BUILD)/model

# PROOFS
# The checkers that restate the proven properties run in the simulator while the proofs run, and
# each step is judged on its own exit status.
formal:
	status=0; bash formal/run.sh $(BUILD)/formal & proofs=$$!; \
	$(SIM_ASSERT_CMD) || status=1; \
	wait $$proofs || status=1; exit $$status

# PLANTED FAULTS
# A unit test's baseline is taken from the last make test where its unit build is current. The
# first seed's outcome there is reused, and a later seed runs on that build only for a fault that
# the earlier seeds did not catch.
mutants:
	$(UNIT_SIM_CHECK)
	$(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants --parallel $(JOBS) --jobs 1 --reuse $(BUILD)/cov

# COVERAGE
coverage:
	$(PYTHON) dv/coverage/run.py --build $(BUILD)/cov

# SYNTHESIS
synth:
	@mkdir -p $(BUILD)/synth
	$(SYNTH_CMD)

# GATE LEVEL
# Runs on the netlist of make synth. The payload outputs are qualified by a valid output and
# hold no reset, so they are left out of the check after reset.
GATE_TEST ?= single_write_read
GATE_SEED ?= 1
TOP_PAYLOAD := axi_rid axi_rdata axi_rresp axi_rlast dfi_wrdata dfi_wrdata_mask apb_prdata

gate:
	@mkdir -p $(GATE_BUILD)
	$(GATE_TB_CMD)
	$(GATE_BUILD)/tb/sbm_tb +test=$(GATE_TEST) +seed=$(GATE_SEED) +verilator+rand+reset+2 \
	  +verilator+seed+$(GATE_SEED)
	$(GATE_RESET_CMD)

# LAYOUT, UNIT BY UNIT
pnr:
	@mkdir -p $(BUILD)/pnr
	$(PNR_CMD)

clean:
	rm -rf $(BUILD)
