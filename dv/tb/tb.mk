TB_DIR      ?= dv/tb
TB_TRACE    ?= 0
ifeq ($(TB_TRACE),1)
TB_BUILD    ?= build/top-trace
else
TB_BUILD    ?= build/top
endif
TB_BIN      := $(TB_BUILD)/sbm_tb
TB_JOBS     ?= 2
TB_VERILATOR ?= $(if $(VERILATOR),$(VERILATOR),verilator)
TB_VFLAGS   ?=
TB_MAKEFLAGS ?=

# Clang compiles the generated model where one is installed. Deeply nested expressions in it made
# g++ spend over 6.5 GB on a single function that clang compiles in 0.2 GB.
TB_CXX ?= $(firstword $(foreach cxx,clang++ clang++-19 clang++-14,$(shell command -v $(cxx))) c++)
TB_RTL_F    := rtl/sbm_top.f $(wildcard rtl/sbm_chk.f)
TB_RTL_SRC  := $(shell cat $(TB_RTL_F) 2>/dev/null) $(TB_RTL_F)
TB_CPP      := $(wildcard $(TB_DIR)/*.cpp dv/ref/*.cpp dv/tests/*.cpp)
TB_HDR      := $(wildcard $(TB_DIR)/*.h dv/ref/*.h dv/tests/*.h sw/*.h)

ifeq ($(TB_TRACE),1)
TB_TRACE_FLAGS := --trace -CFLAGS -DSBM_TRACE
endif

# Random initial state, so reset must bring every control flop to a known value. Verilator would
# join its C++ files into one per job, so they are kept apart to bound the memory of each compile.
TB_VERILATOR_FLAGS := --cc --exe --build -j $(TB_JOBS) --output-groups 0 --assert \
	--x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style \
	--top-module sbm_top -Mdir $(TB_BUILD) -o sbm_tb \
	-CFLAGS "-std=c++17 -I$(abspath $(TB_DIR)) -I$(abspath dv/ref) -I$(abspath dv/tests)" \
	-MAKEFLAGS "CXX=$(TB_CXX) LINK=$(TB_CXX) $(TB_MAKEFLAGS)" $(TB_TRACE_FLAGS) $(TB_VFLAGS)

.PHONY: tb-top

tb-top: $(TB_BIN)

$(TB_BIN): $(TB_RTL_SRC) $(TB_CPP) $(TB_HDR) $(TB_DIR)/tb.mk
	@mkdir -p $(TB_BUILD)
	$(TB_VERILATOR) $(TB_VERILATOR_FLAGS) $(addprefix -f ,$(TB_RTL_F)) $(abspath $(TB_CPP))
