SCORE_UNIT_DIR := $(BUILD)/unit/score
SCORE_UNIT_SEEDS := 1 2 3
SCORE_SMALL_LANES := 32
SCORE_SMALL_DIR := $(BUILD)/unit/score_$(SCORE_SMALL_LANES)
SCORE_SMALL_SEEDS := 1 2
SCORE_UNIT_RTL := rtl/pkg/rpa_pkg.sv rtl/if/rpa_cjob_if.sv rtl/if/rpa_beat_if.sv \
  rtl/if/rpa_page_if.sv rtl/if/rpa_stage_if.sv rtl/if/rpa_score_if.sv rtl/common/rpa_fifo.sv \
  rtl/common/rpa_ram_1r1w.sv -F rtl/arith/arith.f -F rtl/score/score.f
SCORE_UNIT_CHK := rtl/checkers/rpa_handshake_chk.sv rtl/checkers/rpa_fifo_chk.sv \
  rtl/checkers/rpa_ram_1r1w_chk.sv -F rtl/score/score_chk.f
SCORE_UNIT_CPP := $(CURDIR)/dv/model/rpa_model.cpp $(CURDIR)/dv/model/rpa_model_dpi.cpp \
  $(CURDIR)/dv/unit/score/score_ref.cpp

.PHONY: unit-score
unit-score:
	mkdir -p $(SCORE_UNIT_DIR)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Mdir $(SCORE_UNIT_DIR) --timescale 1ns/1ps -CFLAGS -I$(CURDIR)/dv/model \
	  --top-module tb_score $(SCORE_UNIT_RTL) $(SCORE_UNIT_CHK) dv/unit/score/tb_score.sv \
	  $(SCORE_UNIT_CPP)
	for seed in $(SCORE_UNIT_SEEDS); do \
	  $(SCORE_UNIT_DIR)/Vtb_score +verilator+rand+reset+2 +verilator+seed+$$seed || exit 1; \
	done
	mkdir -p $(SCORE_SMALL_DIR)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Mdir $(SCORE_SMALL_DIR) --timescale 1ns/1ps -CFLAGS -I$(CURDIR)/dv/model \
	  --top-module tb_score -GLanes=$(SCORE_SMALL_LANES) $(SCORE_UNIT_RTL) $(SCORE_UNIT_CHK) dv/unit/score/tb_score.sv \
	  $(SCORE_UNIT_CPP)
	for seed in $(SCORE_SMALL_SEEDS); do \
	  $(SCORE_SMALL_DIR)/Vtb_score +verilator+rand+reset+2 +verilator+seed+$$seed || exit 1; \
	done

UNIT_TESTS += unit-score
