FRONTEND_DIR   := dv/unit/frontend
FRONTEND_BUILD := $(BUILD)/unit/frontend
FRONTEND_SEEDS := 1 2 3 4 5

FRONTEND_RTL := \
  rtl/pkg/rpa_pkg.sv \
  rtl/if/rpa_job_if.sv \
  rtl/if/rpa_cjob_if.sv \
  rtl/common/rpa_ram_1r1w.sv \
  -F rtl/frontend/frontend.f \
  rtl/checkers/rpa_handshake_chk.sv \
  rtl/checkers/rpa_ram_1r1w_chk.sv \
  -F rtl/frontend/frontend_chk.f

FRONTEND_CXX := \
  $(FRONTEND_DIR)/tb_frontend_dpi.cpp \
  dv/model/rpa_model.cpp

.PHONY: unit-frontend
UNIT_TESTS += unit-frontend

$(FRONTEND_BUILD)/Vtb_frontend: $(FRONTEND_DIR)/tb_frontend.sv $(FRONTEND_CXX) dv/model/rpa_model.h \
    sw/include/rpa_regs.h $(wildcard rtl/frontend/*.sv rtl/frontend/*.f) $(filter %.sv,$(FRONTEND_RTL))
	mkdir -p $(FRONTEND_BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Mdir $(FRONTEND_BUILD) --top-module tb_frontend -o Vtb_frontend \
	  -CFLAGS "-I$(CURDIR)/dv/model -I$(CURDIR)/sw/include" \
	  $(FRONTEND_RTL) $(FRONTEND_DIR)/tb_frontend.sv $(FRONTEND_CXX)

unit-frontend: $(FRONTEND_BUILD)/Vtb_frontend
	for seed in $(FRONTEND_SEEDS); do \
	  $(FRONTEND_BUILD)/Vtb_frontend +verilator+rand+reset+2 +verilator+seed+$$seed || exit 1; \
	done
