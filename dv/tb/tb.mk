# RAM VIEW
# RAM_VIEW=macros builds the top-level and unit testbenches on the macro
# tiles with the register-file models instead of the behavioural array.
ifeq ($(RAM_VIEW),macros)
VERILATOR_SIM_FLAGS += -DRPA_MACROS -F rtl/rpa_macros.f
endif

TB_BUILD := $(BUILD)/tb
TB_BIN   := $(TB_BUILD)/obj/Vrpa_tb_top
TB_RTL_F ?= $(SIM_F)
TB_LIST  := dv/tests/top_tests.list
TB_KNOWN := dv/tests/known_failures.list

TB_SV := dv/tb/rpa_tb_ctrl_if.sv dv/tb/rpa_tb_port_cfg_if.sv dv/tb/rpa_tb_pkg.sv \
  dv/tests/rpa_tb_tests_pkg.sv dv/tb/rpa_tb_axi_mem.sv dv/tb/rpa_tb_top.sv
TB_CPP := dv/tb/rpa_tb_mem.cpp dv/model/rpa_model.cpp
TB_DEPS := $(TB_SV) $(TB_CPP) $(wildcard dv/tb/*.svh dv/tests/*.svh) dv/model/rpa_model.h $(TB_LIST) $(TB_KNOWN) \
  $(shell find rtl -name '*.sv' -o -name '*.f' 2>/dev/null)

.PHONY: tb-build
tb-build: $(TB_BIN)

$(TB_BIN): $(TB_DEPS)
	mkdir -p $(TB_BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --timescale 1ns/1ps --top-module rpa_tb_top -Mdir $(TB_BUILD)/obj -o Vrpa_tb_top \
	  -Idv/tb -Idv/tests -CFLAGS -I$(CURDIR)/dv/model -F $(TB_RTL_F) $(TB_SV) $(CURDIR)/dv/tb/rpa_tb_mem.cpp \
	  $(CURDIR)/dv/model/rpa_model.cpp

# One make target per line of the test list. Every seed runs, a failing
# seed fails the target, and tests marked f64 check their JSON dumps too.
# A test of the known-failures list is run and reported but does not fail
# the target, and fails it once it passes, so that the list stays true. A
# line that names the test and f64 does the same for its float64 check alone.
tb_seeds = $(shell sed -e 's/\#.*//' $(TB_LIST) | awk '$$1 == "$(1)" { for (i = 3; i <= NF; i++) print $$i }')
tb_check = $(shell sed -e 's/\#.*//' $(TB_LIST) | awk '$$1 == "$(1)" { print $$2 }')
tb_known = $(shell sed -e 's/\#.*//' $(TB_KNOWN) | awk '$$1 == "$(1)" && NF == 1 { print "known" }')
tb_known_f64 = $(shell sed -e 's/\#.*//' $(TB_KNOWN) | awk '$$1 == "$(1)" && $$2 == "f64" { print "known" }')

define TB_TEST_RULE
.PHONY: top-$(1)
TOP_TESTS += top-$(1)
top-$(1): $(TB_BIN)
	@mkdir -p $(TB_BUILD)/$(1)
	@rm -f $(TB_BUILD)/$(1)/*.jsonl
	@for seed in $(call tb_seeds,$(1)); do \
	  log=$(TB_BUILD)/$(1)/seed$$$$seed.log; \
	  echo "top-$(1): seed $$$$seed"; \
	  if ! $(TB_BIN) +TEST=$(1) +verilator+seed+$$$$seed +verilator+rand+reset+2 \
	      +JSON=$(TB_BUILD)/$(1)/seed$$$$seed.jsonl > $$$$log 2>&1; then \
	    tail -n 40 $$$$log; \
	    $(if $(call tb_known,$(1)),echo "top-$(1): seed $$$$seed KNOWN FAILURE (Raipur-ATTN known issues)"; continue;) \
	    echo "top-$(1): seed $$$$seed FAILED"; exit 1; \
	  fi; \
	  grep -E '^(TARGET|PERF|TEST)' $$$$log; \
	  $(if $(call tb_known,$(1)),echo "top-$(1): seed $$$$seed passes but is on the known-failures list"; exit 1;) \
	done
	$(if $(call tb_known,$(1)),,$(if $(filter f64,$(call tb_check,$(1))),$(if $(call tb_known_f64,$(1)), \
	  rm -f $(TB_BUILD)/$(1)/f64_report.txt; \
	  if $(PYTHON) dv/model/f64_check.py $(TB_BUILD)/$(1)/*.jsonl --report $(TB_BUILD)/$(1)/f64_report.txt; then \
	    echo "top-$(1): float64 check passes but is on the known-failures list"; exit 1; \
	  fi; \
	  grep -qx FAIL $(TB_BUILD)/$(1)/f64_report.txt || { echo "top-$(1): float64 check did not run"; exit 1; }; \
	  echo "top-$(1): float64 check KNOWN FAILURE (Raipur-ATTN known issues)", \
	  $(PYTHON) dv/model/f64_check.py $(TB_BUILD)/$(1)/*.jsonl --report $(TB_BUILD)/$(1)/f64_report.txt)))
endef

TB_TEST_NAMES := $(shell sed -e 's/\#.*//' $(TB_LIST) | awk 'NF { print $$1 }')
$(foreach test,$(TB_TEST_NAMES),$(eval $(call TB_TEST_RULE,$(test))))

# READ ORDER CHECK
# The read-order check of the memory model is driven directly with legal and
# illegal burst sequences, so its one-job-ahead rule is exercised whatever
# order the walker issues.
TB_MEM_TEST := $(BUILD)/unit/tb_mem/rpa_tb_mem_test
TB_MEM_TEST_CPP := dv/tb/rpa_tb_mem_test.cpp dv/tb/rpa_tb_mem.cpp dv/model/rpa_model.cpp

.PHONY: unit-tb_mem
UNIT_TESTS += unit-tb_mem

$(TB_MEM_TEST): $(TB_MEM_TEST_CPP) dv/model/rpa_model.h
	mkdir -p $(dir $@)
	g++ -O1 -std=c++17 -Wall -Wextra -Idv/model \
	  -I$(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd -o $@ $(TB_MEM_TEST_CPP)

unit-tb_mem: $(TB_MEM_TEST)
	@$(TB_MEM_TEST) > $(dir $(TB_MEM_TEST))/run.log || { cat $(dir $(TB_MEM_TEST))/run.log; exit 1; }
	@grep -E '^(FAIL|PASSED|FAILED)' $(dir $(TB_MEM_TEST))/run.log
