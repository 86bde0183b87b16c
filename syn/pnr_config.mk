include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# UNIT
SBY_UNIT ?= cmd_decoder
SBY_TOP ?= sby_$(SBY_UNIT)
export DESIGN_NAME = $(SBY_TOP)
export DESIGN_NICKNAME = sby_$(SBY_UNIT)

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
# shifters, the event builder's view selects, the EoC buffer's registered view
# and the lane framer's 64-step XOR networks routed with thousands of
# violations at the common density, so their cells are spread over a sparser
# core.
ifneq ($(filter trigger_mgr stream_assembler event_builder eoc_buffer lane_framer,$(SBY_UNIT)),)
export PLACE_DENSITY = 0.42
endif

# HOLD MARGIN
# At 0.45 ns above every check the column sequencer's repair reached the
# flow's cap of buffers (RSZ-0060, 717 inserted) from a worst hold slack of
# +0.10 ns before repair, and the builder's reached it after 3,032 buffers, so
# the units keep 0.2 ns. The EoC buffer's macros get their extra hold margin
# from the SDC ("SRAM HOLD").

# The ToT histogram's SRAM data pins lost 0.27 ns of hold slack between the
# last repair and the final parasitics (-0.07 ns at the slow corner from a
# repair at 0.2 ns), so its repair aims 0.4 ns above each check.
ifeq ($(SBY_UNIT),tot_hist)
export HOLD_SLACK_MARGIN = 0.4
endif

# Every input of the status capture goes straight to a flop, so each one
# needs hold delay behind its 0.2 ns minimum. At 0.2 ns the repair reached
# the flow's cap of buffers (RSZ-0060, 101 inserted) at +0.107 ns, so the
# capture's repair aims 0.1 ns above each check.
ifeq ($(SBY_UNIT),status_capture)
export HOLD_SLACK_MARGIN = 0.1
endif

# ANTENNA AND HOLD REPAIR
# The EoC buffer's layouts lost hold on SRAM data pins (-0.034 ns slow,
# -0.136 ns fast) because its antennas were repaired after detailed routing,
# where the diodes and the reroute come after the last hold repair. That
# pass was forced by GRT-0183 (heap underflow in 3D maze routing), which had
# stopped the global router's antenna repair in one earlier layout. The EoC
# buffer now repairs its antennas in global routing again, and the stock
# design and timing repairs run once more after them (syn/pnr_grt_hold.tcl),
# so the last hold repair follows the last antenna repair. A margin that
# covers the reroute would only hide the order.
ifeq ($(SBY_UNIT),eoc_buffer)
export POST_GLOBAL_ROUTE_TCL = $(SBY_ROOT)/syn/pnr_grt_hold.tcl
endif

# CLOCK PORT
# The EoC view and the builder's pop carry minimum delays close to the units'
# own clock latency, so their hold repair needs that latency right before
# detailed routing. Their clock port is placed on the edge nearest the flops
# (syn/pnr_io_clock.tcl), which keeps the root wire short.
ifneq ($(filter event_builder eoc_buffer,$(SBY_UNIT)),)
export PRE_IO_PLACEMENT_TCL = $(SBY_ROOT)/syn/pnr_io_clock.tcl
endif

# POWER GRID
export PDN_TCL = $(SBY_ROOT)/syn/pnr_pdn.tcl

# FINAL REPORT
export POST_FINAL_REPORT_TCL = $(SBY_ROOT)/syn/pnr_final.tcl
