ARITH_UNIT_DIR := $(BUILD)/unit/arith
ARITH_UNIT_CPP := $(CURDIR)/dv/model/rpa_model.cpp $(CURDIR)/dv/model/rpa_model_dpi.cpp \
  $(CURDIR)/dv/unit/arith/arith_ref.cpp
ARITH_UNIT_SEEDS := 1 7 11

.PHONY: unit-arith
unit-arith:
	mkdir -p $(ARITH_UNIT_DIR)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Mdir $(ARITH_UNIT_DIR) -CFLAGS -I$(CURDIR)/dv/model \
	  --top-module tb_arith rtl/pkg/rpa_pkg.sv -F rtl/arith/arith.f dv/unit/arith/tb_arith.sv \
	  $(ARITH_UNIT_CPP)
	for seed in $(ARITH_UNIT_SEEDS); do \
	  $(ARITH_UNIT_DIR)/Vtb_arith +verilator+rand+reset+2 +verilator+seed+$$seed || exit 1; \
	done

UNIT_TESTS += unit-arith
