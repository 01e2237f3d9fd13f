SBY ?= sby

FORMAL_PROOFS := rob stage ar wb apb queue
FORMAL_TESTS  += $(addprefix formal-,$(FORMAL_PROOFS))

.PHONY: $(addprefix formal-,$(FORMAL_PROOFS))

# make formal-wb
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	mkdir -p $(BUILD)/formal
	cd dv/formal/$* && $(SBY) -f --prefix $(abspath $(BUILD))/formal/$* $*.sby
