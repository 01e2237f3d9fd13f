SOFTMAX_UNIT_DIR := $(BUILD)/unit/softmax
SOFTMAX_UNIT_CPP := $(CURDIR)/dv/model/rpa_model.cpp $(CURDIR)/dv/model/rpa_model_dpi.cpp \
  $(CURDIR)/dv/unit/softmax/softmax_tb_util.cpp
SOFTMAX_UNIT_SEEDS := 1 5 9 13
SOFTMAX_UNIT_SOURCES := -CFLAGS -I$(CURDIR)/dv/model rtl/pkg/rpa_pkg.sv rtl/if/rpa_cjob_if.sv \
  rtl/if/rpa_score_if.sv rtl/if/rpa_ptile_if.sv rtl/if/rpa_head_if.sv rtl/common/rpa_fifo.sv \
  rtl/common/rpa_skid.sv rtl/common/rpa_ram_1r1w.sv rtl/checkers/rpa_handshake_chk.sv \
  rtl/checkers/rpa_fifo_chk.sv rtl/checkers/rpa_skid_chk.sv rtl/checkers/rpa_ram_1r1w_chk.sv \
  rtl/checkers/rpa_score_link_chk.sv \
  -F rtl/arith/arith.f -F rtl/softmax/softmax.f -F rtl/softmax/softmax_chk.f \
  dv/unit/softmax/tb_softmax.sv $(SOFTMAX_UNIT_CPP)

.PHONY: unit-softmax
unit-softmax:
	mkdir -p $(SOFTMAX_UNIT_DIR)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Mdir $(SOFTMAX_UNIT_DIR) --top-module tb_softmax \
	  $(SOFTMAX_UNIT_SOURCES)
	for seed in $(SOFTMAX_UNIT_SEEDS); do \
	  $(SOFTMAX_UNIT_DIR)/Vtb_softmax +verilator+rand+reset+2 +verilator+seed+$$seed || exit 1; \
	done

UNIT_TESTS += unit-softmax
