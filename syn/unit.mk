# One unit alone, in its flat-port wrapper under syn/units, with the full-design settings.
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

export DESIGN_NAME        = $(RPA_UNIT)_syn
export DESIGN_NICKNAME    = $(RPA_UNIT)
export VERILOG_FILES     += $(RPA_ROOT)/syn/units/$(RPA_UNIT)_syn.sv
export SYNTH_KEEP_MODULES = $(RPA_UNIT)$$$(RPA_UNIT)_syn.u_unit
