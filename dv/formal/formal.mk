.PHONY: formal-rob formal-stage

SBY ?= sby

FORMAL_TESTS += formal-rob formal-stage

formal-rob:
	mkdir -p $(BUILD)/formal
	cd dv/formal/rob && $(SBY) -f --prefix $(abspath $(BUILD))/formal/rob rob.sby

formal-stage:
	mkdir -p $(BUILD)/formal
	cd dv/formal/stage && $(SBY) -f --prefix $(abspath $(BUILD))/formal/stage stage.sby
