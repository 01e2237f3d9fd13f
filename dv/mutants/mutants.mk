MUTANT_JOBS ?= 4
MUTANT_ARGS ?=

.PHONY: mutants
mutants:
	$(PYTHON) dv/mutants/run.py --build $(BUILD) -j $(MUTANT_JOBS) $(MUTANT_ARGS)
