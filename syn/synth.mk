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

.PHONY: synth synth-report synth-unit synth-flat pnr pnr-report flow-home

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

# LAYOUT
# make pnr PNR_UNITS="rpa_cmd_frontend rpa_page_walker"
PNR_UNITS ?= rpa_cmd_frontend rpa_page_walker rpa_kv_reader rpa_score_unit rpa_softmax \
  rpa_value_acc rpa_merge_wb
PNR_CORES ?= 2

pnr_work = $(abspath $(or $(BUILD),build)/pnr_$(1))

ORFS_PNR = RPA_UNIT=$(1) $(MAKE) -C $(FLOW_HOME) --no-print-directory \
  DESIGN_CONFIG=$(abspath syn/unit.mk) \
  WORK_HOME=$(or $(2),$(call pnr_work,$(1))) \
  FLOW_VARIANT=base \
  NUM_CORES=$(PNR_CORES)

PNR_SUMMARY = python3 syn/pnr_summary.py \
  $(foreach unit,$(PNR_UNITS),$(unit)=$(call pnr_work,$(unit)))

pnr: $(addprefix pnr-,$(PNR_UNITS))
	$(PNR_SUMMARY)

pnr-report:
	$(PNR_SUMMARY)

# FULL-WIDTH ARRAYS
# make pnr-full-rpa_score_unit takes an array at its shipped 128 lanes through
# global routing and times it there with global-route parasitics.
FULL_LANES ?= 128

pnr-full-%: flow-home
	@test -f syn/units/$*_syn.sv || { echo "no wrapper syn/units/$*_syn.sv"; exit 1; }
	$(call ORFS_PNR,$*,$(call pnr_work,full_$*)) VERILOG_TOP_PARAMS="Lanes $(FULL_LANES)" grt
	$(call ORFS_PNR,$*,$(call pnr_work,full_$*)) VERILOG_TOP_PARAMS="Lanes $(FULL_LANES)" \
	  run RUN_SCRIPT=$(abspath syn/grt_corners.tcl) RUN_LOG_NAME_STEM=5_1_grt_corners

# make pnr-rpa_softmax
pnr-%: flow-home
	@test -f syn/units/$*_syn.sv || { echo "no wrapper syn/units/$*_syn.sv"; exit 1; }
	$(call ORFS_PNR,$*) finish
	$(call ORFS_PNR,$*) run RUN_SCRIPT=$(abspath syn/corners.tcl) RUN_LOG_NAME_STEM=6_corners
