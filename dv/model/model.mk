MODEL_DIR   := dv/model
MODEL_BUILD := $(BUILD)/unit/model
MODEL_CXX   ?= g++
MODEL_FLAGS := -O2 -std=c++17 -Wall -Wextra -I$(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd

.PHONY: unit-model
UNIT_TESTS += unit-model

$(MODEL_BUILD)/test_model: $(MODEL_DIR)/test_model.cpp $(MODEL_DIR)/rpa_model.cpp $(MODEL_DIR)/rpa_model_dpi.cpp \
                             $(MODEL_DIR)/rpa_model.h
	mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_FLAGS) -o $@ $(MODEL_DIR)/test_model.cpp $(MODEL_DIR)/rpa_model.cpp \
	  $(MODEL_DIR)/rpa_model_dpi.cpp

unit-model: $(MODEL_BUILD)/test_model
	$(MODEL_BUILD)/test_model $(MODEL_BUILD)/jobs.jsonl
	$(PYTHON) $(MODEL_DIR)/f64_check.py $(MODEL_BUILD)/jobs.jsonl --report $(MODEL_BUILD)/f64_report.txt
