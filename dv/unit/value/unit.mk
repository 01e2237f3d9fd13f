VALUE_UNIT_DIR   := $(BUILD)/unit/value
VALUE_UNIT_SEEDS := 1 2 3 4 5

# REDUCED LANE COUNT
VALUE_UNIT_REDUCED_LANES := 32
VALUE_UNIT_REDUCED_DIR   := $(BUILD)/unit/value_lanes$(VALUE_UNIT_REDUCED_LANES)

VALUE_UNIT_SOURCES := \
  rtl/pkg/rpa_pkg.sv \
  rtl/if/rpa_cjob_if.sv \
  rtl/if/rpa_ptile_if.sv \
  rtl/if/rpa_page_if.sv \
  rtl/if/rpa_stage_if.sv \
  rtl/if/rpa_acc_if.sv \
  rtl/common/rpa_ram_1r1w.sv \
  rtl/arith/rpa_csa_pkg.sv \
  rtl/arith/rpa_csa_tree.sv \
  -F rtl/value/value.f \
  rtl/checkers/rpa_handshake_chk.sv \
  rtl/checkers/rpa_ram_1r1w_chk.sv \
  -F rtl/value/value_chk.f \
  dv/unit/value/tb_value_pkg.sv \
  dv/unit/value/tb_value.sv \
  dv/model/rpa_model.cpp \
  dv/model/rpa_model_dpi.cpp

.PHONY: unit-value
unit-value:
	mkdir -p $(VALUE_UNIT_DIR)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --top-module tb_value -Mdir $(VALUE_UNIT_DIR) -o tb_value \
	  -CFLAGS -I$(CURDIR)/dv/model $(VALUE_UNIT_SOURCES)
	for seed in $(VALUE_UNIT_SEEDS); do \
	  $(VALUE_UNIT_DIR)/tb_value +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed || exit 1; \
	done
	mkdir -p $(VALUE_UNIT_REDUCED_DIR)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --top-module tb_value -Mdir $(VALUE_UNIT_REDUCED_DIR) -o tb_value \
	  +define+TB_VALUE_LANES=$(VALUE_UNIT_REDUCED_LANES) -CFLAGS -I$(CURDIR)/dv/model $(VALUE_UNIT_SOURCES)
	for seed in $(VALUE_UNIT_SEEDS); do \
	  $(VALUE_UNIT_REDUCED_DIR)/tb_value +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed || exit 1; \
	done

UNIT_TESTS += unit-value
