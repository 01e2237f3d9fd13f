.PHONY: formal-rob

SBY ?= sby

FORMAL_TESTS += formal-rob

formal-rob:
	mkdir -p $(BUILD)/formal
	cd dv/formal/rob && $(SBY) -f --prefix $(abspath $(BUILD))/formal/rob rob.sby
