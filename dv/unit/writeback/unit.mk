WRITEBACK_UNIT_DIR := $(BUILD)/unit/writeback
WRITEBACK_UNIT_SEEDS := 1 2 3 4 5
WRITEBACK_UNIT_CPP := $(CURDIR)/dv/model/rpa_model.cpp $(CURDIR)/dv/model/rpa_model_dpi.cpp
WRITEBACK_UNIT_SOURCES := -CFLAGS -I$(CURDIR)/dv/model \
  rtl/pkg/rpa_pkg.sv rtl/if/rpa_cjob_if.sv rtl/if/rpa_beat_if.sv rtl/if/rpa_head_if.sv \
  rtl/if/rpa_acc_if.sv rtl/common/rpa_fifo.sv rtl/common/rpa_skid.sv rtl/common/rpa_ram_1r1w.sv \
  -F rtl/arith/arith.f -F rtl/writeback/writeback.f \
  rtl/checkers/rpa_handshake_chk.sv rtl/checkers/rpa_fifo_chk.sv rtl/checkers/rpa_skid_chk.sv \
  rtl/checkers/rpa_ram_1r1w_chk.sv \
  -F rtl/writeback/writeback_chk.f \
  dv/unit/writeback/tb_writeback.sv $(WRITEBACK_UNIT_CPP)

.PHONY: unit-writeback
unit-writeback:
	mkdir -p $(WRITEBACK_UNIT_DIR)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Mdir $(WRITEBACK_UNIT_DIR) --top-module tb_writeback -o Vtb_writeback \
	  $(WRITEBACK_UNIT_SOURCES)
	for seed in $(WRITEBACK_UNIT_SEEDS); do \
	  $(WRITEBACK_UNIT_DIR)/Vtb_writeback +verilator+rand+reset+2 +verilator+seed+$$seed || exit 1; \
	done

UNIT_TESTS += unit-writeback
