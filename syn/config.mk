export DESIGN_NAME     = rpa_top
export DESIGN_NICKNAME = rpa
export PLATFORM        = asap7

RPA_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# SOURCES
rpa_file_list = $(foreach word,$(filter-out -F -f,$(shell sed 's#//.*##' $(1))),$(if $(filter %.f,$(word)),$(call rpa_file_list,$(dir $(1))$(word)),$(dir $(1))$(word)))

export VERILOG_FILES   = $(abspath $(call rpa_file_list,$(RPA_ROOT)/rtl/rpa.f))
export VERILOG_DEFINES = -DRPA_MACROS
export SDC_FILE        = $(RPA_ROOT)/syn/constraint.sdc

# MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ABC_AREA           = 1
export ADDER_MAP_FILE     = $(RPA_ROOT)/syn/adders.v

# The platform list plus DFFHQx4, so that flip-flops map to DFFHQNx1. The
# platform sets the list after this file is read, hence the override.
override export DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG* DFFHQx4*

# The seven units stay as separate modules so that the area report can be
# split by unit. Their names are the ones the slang front end gives them.
export SYNTH_KEEP_MODULES = \
  rpa_cmd_frontend$$rpa_top.u_cmd_frontend \
  rpa_page_walker$$rpa_top.u_page_walker \
  rpa_kv_reader$$rpa_top.u_kv_reader \
  rpa_score_unit$$rpa_top.u_score_unit \
  rpa_softmax$$rpa_top.u_softmax \
  rpa_value_acc$$rpa_top.u_value_acc \
  rpa_merge_wb$$rpa_top.u_merge_wb


# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.60

# The reader's 40 macros with their halos fill three quarters of a core at
# 40%, and the macro placer finds no tiling there, so the reader gets 36%.
ifeq ($(RPA_UNIT),rpa_kv_reader)
  export CORE_UTILIZATION = 36
endif

export IO_CONSTRAINTS = $(RPA_ROOT)/syn/clock_pin.tcl
ifneq ($(filter $(RPA_UNIT),rpa_kv_reader rpa_score_unit rpa_value_acc),)
  export RPA_CLOCK_PIN = center
endif

# CLOCK TREE
# Leaf clusters of up to 100 sinks within 120 um took 25 to 30 ps off the
# reader's tree.
export CTS_CLUSTER_SIZE     = 100
export CTS_CLUSTER_DIAMETER = 120

# Row segments narrower than one M5 stripe pitch are dropped at the macros,
# because such a sliver can miss a supply stripe.
export TAPCELL_TCL = $(RPA_ROOT)/syn/tapcell.tcl

# Wider than the 2 um power-grid halo, because the register-file pins sit
# in one dense M4 column on each long edge and need free tracks to escape.
export MACRO_PLACE_HALO = 4 4

# TIMING REPAIR
# Hold is repaired 40 ps past zero in clock tree synthesis and global
# routing, because nothing repairs it after detailed routing. The clock
# wires are estimated about a fifth slower there than they extract, so a
# path from a register to an output port loses 30 to 45 ps of hold slack
# after extraction.
export HOLD_SLACK_MARGIN = 40

# The merge and write-back unit drives its add data to the value accumulator
# from the skid buffer of the partial link through one mux. These outputs
# lost at least 43 ps of BC hold slack after extraction at the 40 ps margin
# and ended at -3.6 ps, so this unit is repaired to 70 ps.
ifeq ($(RPA_UNIT),rpa_merge_wb)
  export HOLD_SLACK_MARGIN = 70
endif

# The softmax ended 1.7 ps above zero BC hold after extraction when repaired
# to 40 ps, so it is repaired to 50 ps. At 60 ps, hold repair in clock tree
# synthesis stopped at the default cap of 20% new buffers (6,976 buffers), so
# its cap is raised.
ifeq ($(RPA_UNIT),rpa_softmax)
  export HOLD_SLACK_MARGIN      = 50
  export RPA_MAX_BUFFER_PERCENT = 30
endif

# The KV read engine ended at -6.0 ps of BC hold after extraction on the
# output partial_data[127] when repaired to 40 ps, after global routing had
# left it 38.2 ps, so it is repaired to 55 ps. The R data registers need
# long input chains at that margin, so its cap is raised.
ifeq ($(RPA_UNIT),rpa_kv_reader)
  export HOLD_SLACK_MARGIN      = 55
  export RPA_MAX_BUFFER_PERCENT = 40
endif

# The front end's hold repair needs more new buffers than the resizer's
# default cap allows.
ifeq ($(RPA_UNIT),rpa_cmd_frontend)
  export RPA_MAX_BUFFER_PERCENT = 40
endif

# A unit with a raised cap on new buffers applies it to every repair of
# clock tree synthesis and global routing (syn/hold_buffers.tcl).
ifneq ($(RPA_MAX_BUFFER_PERCENT),)
  export PRE_CTS_TCL          = $(RPA_ROOT)/syn/hold_buffers.tcl
  export PRE_GLOBAL_ROUTE_TCL = $(RPA_ROOT)/syn/hold_buffers.tcl
endif

# Setup is repaired to zero, except in the value accumulator. Its worst path
# runs from a group reference register through the shift select of a pair's
# lane products and the carry-save sum, and ended 3.4 ps short at WC after
# extraction when repaired to zero, so its repair aims 30 ps past zero.
#
# The value accumulator's hold is repaired to 55 ps. At 40 ps its output
# stage_addr[5], a strip register through one AO32 cell and the output
# buffer, ended at -2.3 ps of BC hold after extraction against the partner
# clock at 280 ps.
ifeq ($(RPA_UNIT),rpa_value_acc)
  export SETUP_SLACK_MARGIN = 30
  export HOLD_SLACK_MARGIN  = 55
endif

export NUM_CORES = 3
