SBY_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM := RM_IHPSG13_1P_256x64_c2_bm_bist

# DESIGN
export DESIGN_NAME = sby_top
export PLATFORM = ihp-sg13g2
export VERILOG_FILES = $(addprefix $(SBY_ROOT)/,$(filter %.sv,$(file < $(SBY_ROOT)/rtl/sby_rtl.f)))
export VERILOG_DEFINES = -D SYNTHESIS -D SBY_ASIC
export SDC_FILE = $(SBY_ROOT)/syn/constraint.sdc

# SYNTHESIS
# The triplicated copies rely on the keep_hierarchy attribute of sby_tmr_copy,
# which the flat synthesis honours, so no module list is needed here. The
# whole-block run of syn/synth.sh overrides the hierarchy settings.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 0

# SRAM MACRO
export ADDITIONAL_LEFS = $(SRAM_DIR)/lef/$(SRAM).lef
export ADDITIONAL_LIBS = $(SRAM_DIR)/lib/$(SRAM)_typ_1p20V_25C.lib
export ADDITIONAL_TYP_LIBS = $(SRAM_DIR)/lib/$(SRAM)_typ_1p20V_25C.lib
export ADDITIONAL_SLOW_LIBS = $(SRAM_DIR)/lib/$(SRAM)_slow_1p08V_125C.lib
export ADDITIONAL_FAST_LIBS = $(SRAM_DIR)/lib/$(SRAM)_fast_1p32V_m55C.lib
export ADDITIONAL_GDS = $(SRAM_DIR)/gds/$(SRAM).gds

# CORNERS
# The hold repair aims 0.2 ns above each check. Every port's minimum delay is
# already part of the check, so the margin only covers the parasitics that
# change after the last repair on global-route estimates.
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2
