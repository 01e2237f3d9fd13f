# Raipur-ATTN build, lint and test entry points.

BUILD     ?= build
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
PYTHON    ?= python3
JOBS      ?= $(shell nproc)

RTL_F    := rtl/rpa.f
SIM_F    := rtl/rpa_sim.f
MACRO_F  := rtl/rpa_macros.f
LINT_VLT := rtl/lint.vlt

VERILATOR_SIM_FLAGS := --binary --timing --assert -j $(JOBS) \
  --x-assign unique --x-initial unique -Wno-fatal -Werror-USERERROR -Werror-USERFATAL \
  -CFLAGS "-O1 -std=c++17" -O2

UNIT_TESTS :=
TOP_TESTS  :=

.PHONY: all lint elab test unit-test top-test formal clean

all: lint elab test

# LINT
lint:
	$(VERILATOR) --lint-only -Wall $(LINT_VLT) -F $(RTL_F) --top-module rpa_top
	$(VERILATOR) --lint-only -Wall -DRPA_MACROS $(LINT_VLT) -F $(RTL_F) -F $(MACRO_F) --top-module rpa_top
	$(VERILATOR) --lint-only -Wall $(LINT_VLT) -F $(SIM_F) --top-module rpa_top
	$(SLANG) -q -F $(RTL_F) --top rpa_top
	$(SLANG) -q -DRPA_MACROS -F $(RTL_F) -F $(MACRO_F) --top rpa_top
	$(SLANG) -q -F $(SIM_F) --top rpa_top
# Score unit and value accumulator layout wrappers at their reduced lane counts
	$(VERILATOR) --lint-only -Wall $(LINT_VLT) syn/units/lint.vlt -F $(RTL_F) syn/units/rpa_score_unit_syn.sv --top-module rpa_score_unit_syn
	$(VERILATOR) --lint-only -Wall -DRPA_MACROS $(LINT_VLT) syn/units/lint.vlt -F $(RTL_F) -F $(MACRO_F) syn/units/rpa_score_unit_syn.sv --top-module rpa_score_unit_syn
	$(SLANG) -q -F $(RTL_F) syn/units/rpa_score_unit_syn.sv --top rpa_score_unit_syn
	$(SLANG) -q -DRPA_MACROS -F $(RTL_F) -F $(MACRO_F) syn/units/rpa_score_unit_syn.sv --top rpa_score_unit_syn
	$(VERILATOR) --lint-only -Wall $(LINT_VLT) syn/units/lint.vlt -F $(RTL_F) syn/units/rpa_value_acc_syn.sv --top-module rpa_value_acc_syn
	$(VERILATOR) --lint-only -Wall -DRPA_MACROS $(LINT_VLT) syn/units/lint.vlt -F $(RTL_F) -F $(MACRO_F) syn/units/rpa_value_acc_syn.sv --top-module rpa_value_acc_syn
	$(SLANG) -q -F $(RTL_F) syn/units/rpa_value_acc_syn.sv --top rpa_value_acc_syn
	$(SLANG) -q -DRPA_MACROS -F $(RTL_F) -F $(MACRO_F) syn/units/rpa_value_acc_syn.sv --top rpa_value_acc_syn

# ELABORATION
elab: elab-lanes
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

# ILLEGAL LANE COUNT
# Both array units must refuse a lane count they cannot build, in every tool.
# A run counts only if the tool fails and its log holds the unit's own lane
# message. Verilator is run with the warning flags of the simulation builds,
# under which only the fatal guard can stop it.
LANE_UNITS    := rpa_score_unit rpa_value_acc
LANES_ILLEGAL := 48
LANES_DIR     := $(BUILD)/elab/lanes

define lanes_refused
	! $(1) >$(2) 2>&1
	grep -q "Lanes = $(LANES_ILLEGAL)," $(2) || { echo "$(2): no lane message"; exit 1; }

endef

.PHONY: elab-lanes
elab-lanes:
	mkdir -p $(LANES_DIR)
	$(foreach unit,$(LANE_UNITS), \
	  $(call lanes_refused,$(VERILATOR) --lint-only -Wno-fatal -Werror-USERFATAL $(LINT_VLT) \
	    syn/units/lint.vlt -F $(RTL_F) syn/units/$(unit)_syn.sv --top-module $(unit)_syn \
	    -GLanes=$(LANES_ILLEGAL),$(LANES_DIR)/$(unit)_verilator.log) \
	  $(call lanes_refused,$(SLANG) -q -F $(RTL_F) syn/units/$(unit)_syn.sv --top $(unit)_syn \
	    -G Lanes=$(LANES_ILLEGAL),$(LANES_DIR)/$(unit)_slang.log) \
	  $(call lanes_refused,$(YOSYS) -p 'read_slang -F $(RTL_F) syn/units/$(unit)_syn.sv \
	    --top $(unit)_syn -G Lanes=$(LANES_ILLEGAL)',$(LANES_DIR)/$(unit)_yosys.log))

# TESTS
FORMAL_TESTS :=

-include dv/model/model.mk
-include $(wildcard dv/unit/*/unit.mk)
-include dv/tb/tb.mk
-include dv/formal/formal.mk
-include dv/mutants/mutants.mk
-include dv/coverage/coverage.mk
-include syn/synth.mk
-include dv/gate/gate.mk

unit-test: $(UNIT_TESTS)
top-test: $(TOP_TESTS)
test: unit-test top-test
formal: $(FORMAL_TESTS)

clean:
	rm -rf $(BUILD)
