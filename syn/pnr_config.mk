include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# UNIT
SBY_UNIT ?= cmd_decoder
SBY_TOP ?= sby_$(SBY_UNIT)
export DESIGN_NAME = $(SBY_TOP)
export DESIGN_NICKNAME = sby_$(SBY_UNIT)
ifneq ($(SBY_TOP_PARAMS),)
export VERILOG_TOP_PARAMS = $(SBY_TOP_PARAMS)
endif

# FLOORPLAN
# The core side is set by syn/pnr.sh from the synthesized area and the port count.
# The die edge is 20 um outside the core to hold the power ring.
SBY_CORE_MARGIN = 20
ifneq ($(SBY_CORE_SIDE),)
SBY_CORE_END := $(shell echo $$(( $(SBY_CORE_MARGIN) + $(SBY_CORE_SIDE) )))
SBY_DIE_END := $(shell echo $$(( 2 * $(SBY_CORE_MARGIN) + $(SBY_CORE_SIDE) )))
export DIE_AREA = 0 0 $(SBY_DIE_END) $(SBY_DIE_END)
export CORE_AREA = $(SBY_CORE_MARGIN) $(SBY_CORE_MARGIN) $(SBY_CORE_END) $(SBY_CORE_END)
endif

# PLACEMENT AND TIMING REPAIR
export PLACE_DENSITY = 0.60
export TNS_END_PERCENT = 100

# The trigger manager's read multiplexers, the stream assembler's merge
# shifters and the event builder's view selects routed with thousands of
# violations at the common density, so their cells are spread over a sparser
# core.
ifneq ($(filter trigger_mgr stream_assembler event_builder event_builder_reduced,$(SBY_UNIT)),)
export PLACE_DENSITY = 0.42
endif

# The builder's select registers take the EoC view straight from its inputs,
# so at the 0.45 ns margin the hold repair wanted more buffers than its cap
# allows (3,032 inserted, then RSZ-0060). It keeps the earlier 0.2 ns.
ifneq ($(filter event_builder event_builder_reduced,$(SBY_UNIT)),)
export HOLD_SLACK_MARGIN = 0.2
endif

# POWER GRID
export PDN_TCL = $(SBY_ROOT)/syn/pnr_pdn.tcl

# FINAL REPORT
export POST_FINAL_REPORT_TCL = $(SBY_ROOT)/syn/pnr_final.tcl
