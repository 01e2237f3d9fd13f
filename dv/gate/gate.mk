# GATE-LEVEL CHECKS
# make gate GATE_NETLIST=<netlist> checks another netlist than the one of make synth.
GATE_BUILD   := $(BUILD)/gate
GATE_NETLIST ?= $(SYNTH_WORK)/results/asap7/rpa/base/1_2_yosys.v
GATE_SEED    ?= 16

GATE_SIM_TIMEOUT   ?= 3h
GATE_RESET_TIMEOUT ?= 1h
GATE_TIME          ?= /usr/bin/time
IVERILOG           ?= iverilog
VVP                ?= vvp

# The platform flip-flop models clock their state through the delayed nets
# of $$setuphold, which nothing drives once timing checks are off. dff.v has
# plain models of the same flip-flops and replaces the sequential file.
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS    = $(sort $(filter-out %_SEQ_RVT_TT_220101.v,$(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v))) \
  $(GATE_CELL_DIR)/dff.v $(GATE_CELL_DIR)/empty.v
GATE_LIB_DIR  = $(FLOW_HOME)/platforms/asap7/lib/NLDM
GATE_LIBS     = $(sort $(filter-out %_FAKE.lib,$(wildcard $(GATE_LIB_DIR)/asap7sc7p5t_*_RVT_TT_nldm_*.lib*)))
GATE_MACROS  := $(addprefix rtl/,$(filter %.sv,$(shell sed 's#//.*##' $(MACRO_F))))

GATE_SIM_BIN   := $(GATE_BUILD)/sim/obj/Vrpa_tb_top
GATE_SIM_TEST  ?= gate
GATE_RESET_VVP := $(GATE_BUILD)/reset/rpa_gate_reset.vvp

# By default Verilator joins its output into one file per build job, and
# for this netlist those files do not compile in useful time. The large
# group count keeps every output file on its own.
GATE_VERILATOR_FLAGS := $(VERILATOR_SIM_FLAGS) -Wno-lint -Wno-style --output-groups 100000

.PHONY: gate gate-sim gate-reset gate-cells gate-netlist-path

gate: gate-sim gate-reset

$(GATE_NETLIST):
	@echo "gate: no netlist at $@"; exit 1

gate-cells: flow-home
	@test "$(words $(GATE_CELLS))" -eq 6 || { echo "gate: cell models missing under $(GATE_CELL_DIR)"; exit 1; }
	@test "$(words $(GATE_LIBS))" -eq 5 || { echo "gate: Liberty files missing under $(GATE_LIB_DIR)"; exit 1; }
	@for file in $(GATE_CELLS) $(GATE_LIBS); do \
	  test -f $$file || { echo "gate: no cell models at $$file"; exit 1; }; \
	done

# Rewritten only when the path changes, so that a netlist picked by path
# rebuilds both simulations even if it is older than the last build.
GATE_NETLIST_PATH := $(GATE_BUILD)/netlist_path.txt

$(GATE_NETLIST_PATH): gate-netlist-path
	@mkdir -p $(GATE_BUILD)
	@echo "$(abspath $(GATE_NETLIST))" | cmp -s - $@ || echo "$(abspath $(GATE_NETLIST))" > $@

# JOB SEQUENCE ON THE NETLIST
# Verilator's inlining of the cell modules grows with the square of the cell
# count (2.5 s for 25,000 cells, 10 s for 50,000), and 450,000 cells were
# still verilating after 45 minutes. A script therefore writes every standard
# cell as its Liberty function first, and only the macros stay modules.
GATE_INLINED := $(GATE_BUILD)/sim/rpa_top_cells.v

$(GATE_INLINED): dv/gate/inline_cells.py $(GATE_NETLIST) $(GATE_NETLIST_PATH) | gate-cells
	mkdir -p $(GATE_BUILD)/sim
	$(GATE_TIME) -f "gate-sim cells: %e s, peak %M kB" -o $(GATE_BUILD)/sim/cells_time.txt \
	  $(PYTHON) dv/gate/inline_cells.py $(GATE_NETLIST) $@.part $(addprefix --liberty ,$(GATE_LIBS)) \
	  || { rm -f $@.part; echo "gate-sim: cell inlining FAILED"; exit 1; }
	mv $@.part $@
	@cat $(GATE_BUILD)/sim/cells_time.txt

# The top-level testbench is built with one engine copy, so the netlist is
# built and simulated once. The RTL package supplies the widths of the
# testbench.
$(GATE_SIM_BIN): $(TB_SV) $(TB_CPP) dv/model/rpa_model.h $(wildcard dv/tb/*.svh dv/tests/*.svh) \
  $(GATE_MACROS) rtl/pkg/rpa_pkg.sv $(GATE_INLINED)
	$(GATE_TIME) -f "gate-sim build: %e s, peak %M kB" -o $(GATE_BUILD)/sim/build_time.txt \
	  $(VERILATOR) $(GATE_VERILATOR_FLAGS) --timescale 1ns/1ps --top-module rpa_tb_top -GNumEngines=1 \
	  -Mdir $(GATE_BUILD)/sim/obj -o Vrpa_tb_top -Idv/tb -Idv/tests -CFLAGS -I$(CURDIR)/dv/model \
	  rtl/pkg/rpa_pkg.sv $(GATE_MACROS) $(GATE_INLINED) $(TB_SV) \
	  $(CURDIR)/dv/tb/rpa_tb_mem.cpp $(CURDIR)/dv/model/rpa_model.cpp > $(GATE_BUILD)/sim/build.log 2>&1 \
	  || { tail -n 40 $(GATE_BUILD)/sim/build.log; echo "gate-sim: build FAILED"; exit 1; }
	@cat $(GATE_BUILD)/sim/build_time.txt

# The build figures are printed again with every run, because the binary is
# often up to date.
gate-sim: $(GATE_SIM_BIN)
	@rm -f $(GATE_BUILD)/sim/run.log $(GATE_BUILD)/sim/run_time.txt
	@if ! timeout $(GATE_SIM_TIMEOUT) $(GATE_TIME) -f "gate-sim run: %e s, peak %M kB" -o $(GATE_BUILD)/sim/run_time.txt \
	    $(GATE_SIM_BIN) +TEST=$(GATE_SIM_TEST) +verilator+seed+$(GATE_SEED) +verilator+rand+reset+2 \
	    > $(GATE_BUILD)/sim/run.log 2>&1; then \
	  tail -n 40 $(GATE_BUILD)/sim/run.log; echo "gate-sim: FAILED or timed out after $(GATE_SIM_TIMEOUT)"; exit 1; \
	fi
	@grep -q '^TEST $(GATE_SIM_TEST) PASSED' $(GATE_BUILD)/sim/run.log \
	  || { tail -n 40 $(GATE_BUILD)/sim/run.log; echo "gate-sim: no pass line"; exit 1; }
	@grep -E '^(NOTE|TEST)' $(GATE_BUILD)/sim/run.log
	@cat $(GATE_BUILD)/sim/cells_time.txt $(GATE_BUILD)/sim/build_time.txt $(GATE_BUILD)/sim/run_time.txt

# RESET FROM AN UNKNOWN STATE
$(GATE_RESET_VVP): dv/gate/rpa_gate_reset_tb.sv $(GATE_MACROS) $(GATE_NETLIST) $(GATE_NETLIST_PATH) | gate-cells
	mkdir -p $(GATE_BUILD)/reset
	$(GATE_TIME) -f "gate-reset build: %e s, peak %M kB" -o $(GATE_BUILD)/reset/build_time.txt \
	  $(IVERILOG) -g2012 -s rpa_gate_reset_tb -o $@ dv/gate/rpa_gate_reset_tb.sv $(GATE_CELLS) $(GATE_MACROS) \
	  $(GATE_NETLIST) > $(GATE_BUILD)/reset/build.log 2>&1 \
	  || { rm -f $@; tail -n 40 $(GATE_BUILD)/reset/build.log; echo "gate-reset: build FAILED"; exit 1; }
	@cat $(GATE_BUILD)/reset/build_time.txt

gate-reset: $(GATE_RESET_VVP)
	@rm -f $(GATE_BUILD)/reset/run.log
	@if ! timeout $(GATE_RESET_TIMEOUT) $(GATE_TIME) -f "gate-reset run: %e s, peak %M kB" -o $(GATE_BUILD)/reset/run_time.txt \
	    $(VVP) -n $(GATE_RESET_VVP) > $(GATE_BUILD)/reset/run.log 2>&1; then \
	  tail -n 40 $(GATE_BUILD)/reset/run.log; echo "gate-reset: FAILED or timed out after $(GATE_RESET_TIMEOUT)"; exit 1; \
	fi
	@grep -q '^TEST gate_reset PASSED' $(GATE_BUILD)/reset/run.log || { tail -n 40 $(GATE_BUILD)/reset/run.log; echo "gate-reset: no pass line"; exit 1; }
	@grep -E '^(ERROR|TEST)' $(GATE_BUILD)/reset/run.log
	@cat $(GATE_BUILD)/reset/build_time.txt $(GATE_BUILD)/reset/run_time.txt
