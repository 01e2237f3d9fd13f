# SYNTHESIS AND LAYOUT
SYNTH_WORK := $(abspath $(or $(BUILD),build)/synth)
UNIT_WORK   = $(abspath $(or $(BUILD),build)/synth_$(UNIT))
FLAT_WORK  := $(abspath $(or $(BUILD),build)/synth_flat)

ORFS = $(MAKE) -C $(FLOW_HOME) --no-print-directory \
  DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(SYNTH_WORK) \
  FLOW_VARIANT=base

ORFS_UNIT = RPA_UNIT=$(UNIT) $(MAKE) -C $(FLOW_HOME) --no-print-directory \
  DESIGN_CONFIG=$(abspath syn/unit.mk) \
  WORK_HOME=$(UNIT_WORK) \
  FLOW_VARIANT=base

# The whole design flattened, to trace the descriptor store outputs across unit boundaries.
ORFS_FLAT = $(MAKE) -C $(FLOW_HOME) --no-print-directory \
  DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(FLAT_WORK) \
  FLOW_VARIANT=base \
  SYNTH_KEEP_MODULES=

SYNTH_REPORT = $(ORFS) run RUN_SCRIPT=$(abspath syn/report.tcl) RUN_LOG_NAME_STEM=1_3_report

.PHONY: synth synth-report synth-unit synth-flat pnr flow-home

flow-home:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }

synth: flow-home
	$(ORFS) synth
	$(SYNTH_REPORT)

synth-report: flow-home
	$(SYNTH_REPORT)

# make synth-unit UNIT=rpa_score_unit
synth-unit: flow-home
	@test -f syn/units/$(UNIT)_syn.sv || { echo "no wrapper syn/units/$(UNIT)_syn.sv"; exit 1; }
	$(ORFS_UNIT) synth
	$(ORFS_UNIT) run RUN_SCRIPT=$(abspath syn/report.tcl) RUN_LOG_NAME_STEM=1_3_report

synth-flat: flow-home
	$(ORFS_FLAT) synth
	$(ORFS_FLAT) run RUN_SCRIPT=$(abspath syn/flat.tcl) RUN_LOG_NAME_STEM=1_3_flat

pnr: flow-home
	$(ORFS) route
