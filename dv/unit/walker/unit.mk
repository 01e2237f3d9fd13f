WALKER_DIR   := dv/unit/walker
WALKER_BUILD := $(BUILD)/unit/walker
WALKER_SEEDS := 1 2 3 4 5

WALKER_SOURCES := \
  rtl/pkg/rpa_pkg.sv \
  rtl/if/rpa_job_if.sv \
  rtl/if/rpa_rdcmd_if.sv \
  rtl/if/rpa_beat_if.sv \
  rtl/common/rpa_ram_1r1w.sv \
  rtl/checkers/rpa_handshake_chk.sv \
  rtl/checkers/rpa_ram_1r1w_chk.sv \
  $(WALKER_DIR)/tb_walker.sv

WALKER_UNIT_FILES := rtl/pkg/rpa_pkg.sv rtl/if/rpa_job_if.sv rtl/if/rpa_rdcmd_if.sv rtl/if/rpa_beat_if.sv \
  rtl/common/rpa_ram_1r1w.sv -F rtl/walker/walker.f \
  rtl/checkers/rpa_handshake_chk.sv rtl/checkers/rpa_ram_1r1w_chk.sv -F rtl/walker/walker_chk.f \
  $(WALKER_DIR)/tb_walker.sv

.PHONY: unit-walker
UNIT_TESTS += unit-walker

$(WALKER_BUILD)/Vtb_walker: $(WALKER_SOURCES) $(wildcard rtl/walker/*.sv rtl/walker/*.f)
	mkdir -p $(WALKER_BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Mdir $(WALKER_BUILD) --top-module tb_walker -o Vtb_walker \
	  $(WALKER_UNIT_FILES)

unit-walker: $(WALKER_BUILD)/Vtb_walker
	for seed in $(WALKER_SEEDS); do \
	  $(WALKER_BUILD)/Vtb_walker +verilator+rand+reset+2 +verilator+seed+$$seed || exit 1; \
	done
