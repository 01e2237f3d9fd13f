# SYNTHESIS AND LAYOUT
SYNTH_WORK := $(abspath $(or $(BUILD),build)/synth)

ORFS = $(MAKE) -C $(FLOW_HOME) --no-print-directory \
  DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(SYNTH_WORK) \
  FLOW_VARIANT=base

SYNTH_REPORT = $(ORFS) run RUN_SCRIPT=$(abspath syn/report.tcl) RUN_LOG_NAME_STEM=1_3_report

.PHONY: synth synth-report pnr

synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(ORFS) synth
	$(SYNTH_REPORT)

synth-report:
	$(SYNTH_REPORT)

pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(ORFS) route
