.PHONY: unit-reader

UNIT_TESTS += unit-reader

READER_UNIT_DIR   := $(BUILD)/unit/reader
READER_UNIT_SEEDS := 1 2 3 4
READER_UNIT_FILES := rtl/pkg/rpa_pkg.sv $(wildcard rtl/if/*.sv) rtl/common/rpa_fifo.sv \
  rtl/common/rpa_ram_1r1w.sv -F rtl/reader/reader.f rtl/checkers/rpa_handshake_chk.sv \
  rtl/checkers/rpa_fifo_chk.sv rtl/checkers/rpa_ram_1r1w_chk.sv -F rtl/reader/reader_chk.f \
  dv/unit/reader/tb_kv_reader.sv

unit-reader:
	mkdir -p $(READER_UNIT_DIR)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --top-module tb_kv_reader -Mdir $(READER_UNIT_DIR)/obj \
	  -o tb_kv_reader $(READER_UNIT_FILES)
	for seed in $(READER_UNIT_SEEDS); do \
	  $(READER_UNIT_DIR)/obj/tb_kv_reader +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
	    || exit 1; \
	done
