VERILATOR_COVERAGE ?= verilator_coverage

COV_BUILD := $(BUILD)/coverage
COV_DAT   := $(COV_BUILD)/merged.dat

# COVERAGE BUILDS
# The generated functions are split, because the one that registers every
# coverage point otherwise keeps gcc busy for more than ten minutes.
COV_FLAGS := $(VERILATOR_SIM_FLAGS) --coverage-line --coverage-user --output-split-cfuncs 2000 \
  dv/coverage/coverage.vlt
COV_RUN_ARGS := +verilator+rand+reset+2
COV_DEPS := dv/coverage/coverage.mk dv/coverage/coverage.vlt dv/model/rpa_model.h dv/model/rpa_model.cpp \
  $(shell find rtl -name '*.sv' -o -name '*.f' 2>/dev/null)

.PHONY: coverage

# TOP-LEVEL TESTBENCH
COV_TB_BIN := $(COV_BUILD)/tb/obj/Vrpa_tb_top

$(COV_TB_BIN): $(TB_DEPS) $(COV_DEPS) dv/coverage/rpa_cover.sv dv/coverage/rpa_cover.cpp
	mkdir -p $(COV_BUILD)/tb
	$(VERILATOR) $(COV_FLAGS) --timescale 1ns/1ps --top-module rpa_tb_top -Mdir $(COV_BUILD)/tb/obj \
	  -o Vrpa_tb_top -Idv/tb -Idv/tests -CFLAGS -I$(CURDIR)/dv/model -F $(TB_RTL_F) $(TB_SV) \
	  dv/coverage/rpa_cover.sv $(addprefix $(CURDIR)/,$(TB_CPP)) $(CURDIR)/dv/coverage/rpa_cover.cpp \
	  > $(COV_BUILD)/tb/build.log 2>&1 || { tail -n 40 $(COV_BUILD)/tb/build.log; exit 1; }

define COV_TB_RULE
COV_RUNS += $(COV_BUILD)/tb/$(1).done

$(COV_BUILD)/tb/$(1).done: $(COV_TB_BIN) $(TB_LIST)
	@rm -rf $(COV_BUILD)/tb/$(1) $$@
	@mkdir -p $(COV_BUILD)/tb/$(1)
	@for seed in $(call tb_seeds,$(1)); do \
	  log=$(COV_BUILD)/tb/$(1)/seed$$$$seed.log; \
	  echo "coverage top-$(1): seed $$$$seed"; \
	  $(COV_TB_BIN) +TEST=$(1) +verilator+seed+$$$$seed $(COV_RUN_ARGS) \
	    +verilator+coverage+file+$(COV_BUILD)/tb/$(1)/seed$$$$seed.dat > $$$$log 2>&1 \
	    || { tail -n 40 $$$$log; echo "coverage top-$(1): seed $$$$seed FAILED"; exit 1; }; \
	done
	@touch $$@
endef

$(foreach test,$(TB_TEST_NAMES),$(eval $(call COV_TB_RULE,$(test))))

# UNIT TESTBENCHES
# Arguments: name, top module, Verilator sources and options, seeds, run options.
define COV_UNIT_RULE
COV_RUNS += $(COV_BUILD)/unit/$(1).done

$(COV_BUILD)/unit/$(1)/obj/$(2): $(COV_DEPS) $(wildcard dv/unit/$(1)/*)
	mkdir -p $(COV_BUILD)/unit/$(1)
	$(VERILATOR) $(COV_FLAGS) -Mdir $(COV_BUILD)/unit/$(1)/obj --top-module $(2) -o $(2) $(3) \
	  > $(COV_BUILD)/unit/$(1)/build.log 2>&1 || { tail -n 40 $(COV_BUILD)/unit/$(1)/build.log; exit 1; }

$(COV_BUILD)/unit/$(1).done: $(COV_BUILD)/unit/$(1)/obj/$(2)
	@rm -f $(COV_BUILD)/unit/$(1)/*.dat $$@
	@for seed in $(4); do \
	  log=$(COV_BUILD)/unit/$(1)/seed$$$$seed.log; \
	  echo "coverage unit-$(1): seed $$$$seed"; \
	  $$< $(COV_RUN_ARGS) +verilator+seed+$$$$seed $(5) \
	    +verilator+coverage+file+$(COV_BUILD)/unit/$(1)/seed$$$$seed.dat > $$$$log 2>&1 \
	    || { tail -n 40 $$$$log; echo "coverage unit-$(1): seed $$$$seed FAILED"; exit 1; }; \
	done
	@touch $$@
endef

# The arithmetic unit makefile keeps its source list inside the recipe, so
# that list is repeated here.
COV_ARITH_SOURCES := -CFLAGS -I$(CURDIR)/dv/model rtl/pkg/rpa_pkg.sv -F rtl/arith/arith.f \
  dv/unit/arith/tb_arith.sv $(ARITH_UNIT_CPP)
COV_FRONTEND_SOURCES := -CFLAGS "-I$(CURDIR)/dv/model -I$(CURDIR)/sw/include" $(FRONTEND_RTL) \
  $(FRONTEND_DIR)/tb_frontend.sv $(FRONTEND_CXX)
COV_READER_SOURCES := $(READER_UNIT_FILES)
COV_SCORE_SOURCES := --timescale 1ns/1ps -CFLAGS -I$(CURDIR)/dv/model $(SCORE_UNIT_RTL) $(SCORE_UNIT_CHK) \
  dv/unit/score/tb_score.sv $(SCORE_UNIT_CPP)
COV_SOFTMAX_SOURCES := $(SOFTMAX_UNIT_SOURCES)
COV_VALUE_SOURCES := -CFLAGS -I$(CURDIR)/dv/model $(VALUE_UNIT_SOURCES)
COV_WALKER_SOURCES := $(WALKER_UNIT_FILES)
COV_WRITEBACK_SOURCES := $(WRITEBACK_UNIT_SOURCES)

$(eval $(call COV_UNIT_RULE,arith,tb_arith,$(COV_ARITH_SOURCES),$(ARITH_UNIT_SEEDS),))
$(eval $(call COV_UNIT_RULE,frontend,tb_frontend,$(COV_FRONTEND_SOURCES),$(FRONTEND_SEEDS),))
$(eval $(call COV_UNIT_RULE,reader,tb_kv_reader,$(COV_READER_SOURCES),$(READER_UNIT_SEEDS),+seed=$$$$seed))
$(eval $(call COV_UNIT_RULE,score,tb_score,$(COV_SCORE_SOURCES),$(SCORE_UNIT_SEEDS),))
$(eval $(call COV_UNIT_RULE,softmax,tb_softmax,$(COV_SOFTMAX_SOURCES),$(SOFTMAX_UNIT_SEEDS),))
$(eval $(call COV_UNIT_RULE,value,tb_value,$(COV_VALUE_SOURCES),$(VALUE_UNIT_SEEDS),+seed=$$$$seed))
$(eval $(call COV_UNIT_RULE,walker,tb_walker,$(COV_WALKER_SOURCES),$(WALKER_SEEDS),))
$(eval $(call COV_UNIT_RULE,writeback,tb_writeback,$(COV_WRITEBACK_SOURCES),$(WRITEBACK_UNIT_SEEDS),))

# MERGE AND REPORT
$(COV_DAT): $(COV_RUNS)
	$(VERILATOR_COVERAGE) --write $@ $(COV_BUILD)/tb/*/*.dat $(COV_BUILD)/unit/*/*.dat

coverage: $(COV_DAT)
	rm -rf $(COV_BUILD)/annotated
	$(VERILATOR_COVERAGE) --annotate $(COV_BUILD)/annotated --annotate-min 1 $(COV_DAT) > /dev/null
	$(PYTHON) dv/coverage/report.py $(COV_DAT) --exclusions dv/coverage/exclusions.txt \
	  --output $(COV_BUILD)/report.txt
