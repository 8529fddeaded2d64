# Top harness and reset check on the synthesized netlist of the top level
CELL_MODEL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_MODELS := $(sort $(wildcard $(CELL_MODEL_DIR)/asap7sc7p5t_*_RVT_*.v)) $(CELL_MODEL_DIR)/empty.v
GATE_NETLIST ?= $(BUILD)/synth/$(TOP).v
GATE_BUILD ?= $(BUILD)/gate

# Verilator ran past 7.6 GB on the full netlist before it had written any C++, so the simulator
# builds the same C++ harness. The netlist has no checkers, so there is nothing to bind.
GATE_TB_CMD = poppy verilate --cc --exe --build -j 1 --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style --top-module $(TOP) -Mdir $(GATE_BUILD)/tb -o sbm_tb \
  -CFLAGS "-std=c++17 -I$(abspath $(TB_DIR)) -I$(abspath dv/ref) -I$(abspath dv/tests)" \
  $(CELL_MODELS) $(shell cat $(MACRO_F)) $(abspath $(GATE_NETLIST)) $(abspath $(TB_CPP))

GATE_RESET_CMD = $(PYTHON) tools/reset_from_x.py $(TOP) $(GATE_NETLIST) $(GATE_BUILD)/reset_x \
  --models $(shell cat $(MACRO_F)) --payload $(TOP_PAYLOAD)
