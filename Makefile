# Sibuyan-ROC build and test targets.
SHELL := /bin/bash
export TMPDIR ?= /tmp

BUILD := build
RTL_F := rtl/sby_rtl.f
SIM_F := rtl/sby_sim.f
VERILATOR := verilator
# Compiled at -O0: the builds dominate the run time, the runs are short.
SIM_JOBS ?= 0
SIM_FLAGS := --binary --assert --timing -j $(SIM_JOBS) -Wno-fatal --x-assign unique --x-initial unique \
	-CFLAGS "-O0 -I$(CURDIR)/dv/model" -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
UNITS := eoc_buffer event_builder hitmap_encoder stream_assembler

.PHONY: all lint elab test test-model builds build-top test-list mutants formal synth netlist-sim power pnr flop-counts flop-check unit-timing coverage clean

all: lint elab test

# LINT
lint:
	$(VERILATOR) --lint-only -Wall -f $(SIM_F) rtl/sby_lint.vlt --top-module sby_top
	slang -f $(SIM_F) --top sby_top -q
	slang -f $(SIM_F) -f dv/tb/files.f --top tb_top -q
	@echo "lint: verilator -Wall and slang clean, top-level testbench slang clean"

# ELABORATION
elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	@echo "elab: no unintended latch, loop, undriven or multiply driven net"

# TESTS
# The testbenches build in parallel, then every test of the list runs.
test: test-model flop-check
	@$(MAKE) --no-print-directory -j5 builds
	@$(MAKE) --no-print-directory test-list
	@./dv/run_tests.sh $(BUILD)/tests.list dv/tests/known_failures.txt

$(BUILD)/model/test_model: dv/model/test_model.c dv/model/sby_model.c dv/model/sby_model.h
	@mkdir -p $(dir $@)
	gcc -O2 -std=c11 -Wall -Wextra -Werror -o $@ dv/model/test_model.c dv/model/sby_model.c

test-model: $(BUILD)/model/test_model

define unit_build
build-unit-$(1):
	@mkdir -p $(BUILD)/unit/$(1)
	@echo "building tb_$(1)"
	@$(VERILATOR) $(SIM_FLAGS) -Mdir $(BUILD)/unit/$(1) -f $(SIM_F) -f dv/unit/$(1)/files.f \
	  --top-module tb_$(1) >$(BUILD)/unit_$(1).build.log 2>&1 \
	  || { echo "build of tb_$(1) failed, see $(BUILD)/unit_$(1).build.log"; tail -20 $(BUILD)/unit_$(1).build.log; exit 1; }
endef
$(foreach u,$(UNITS),$(eval $(call unit_build,$(u))))

build-top:
	@mkdir -p $(BUILD)/top
	@echo "building tb_top"
	@$(VERILATOR) $(SIM_FLAGS) -Mdir $(BUILD)/top -f $(SIM_F) -f dv/tb/sim.f --top-module tb_top \
	  >$(BUILD)/top.build.log 2>&1 \
	  || { echo "build of tb_top failed, see $(BUILD)/top.build.log"; tail -20 $(BUILD)/top.build.log; exit 1; }

builds: $(addprefix build-unit-,$(UNITS)) build-top

test-list:
	@mkdir -p $(BUILD)
	@echo "model $(BUILD)/model/test_model && echo 'TEST model PASS'" > $(BUILD)/tests.list
	@for u in $(UNITS); do for s in 1 2 3; do \
	  echo "unit_$${u}_s$$s $(BUILD)/unit/$$u/Vtb_$$u +verilator+rand+reset+2 +verilator+seed+$$s +SEED=$$s" >> $(BUILD)/tests.list; \
	done; done
	@while read -r name seed args; do \
	  [[ -z "$$name" || "$$name" == \#* ]] && continue; \
	  echo "top_$${name}_s$$seed $(BUILD)/top/Vtb_top +TEST=$$name +SEED=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed $$args" >> $(BUILD)/tests.list; \
	done < dv/tests/top_tests.txt

# MUTANTS
mutants:
	./dv/mutants/run_mutants.sh

# SYNTHESIS AND FLOP ACCOUNTING (outside the per-landing CI)
synth:
	./syn/synth.sh

# Both read the netlist of the last make synth.
netlist-sim:
	./syn/netlist_sim.sh

power:
	./syn/power.sh

flop-counts:
	python3 syn/flop_counts.py

# The committed flop table must match the RTL, or the power figure is wrong.
flop-check:
	@mkdir -p $(BUILD)
	@cp dv/tb/sby_flop_counts.svh $(BUILD)/sby_flop_counts.committed.svh
	@python3 syn/flop_counts.py >$(BUILD)/flop_counts.out 2>&1 || { cat $(BUILD)/flop_counts.out; exit 1; }
	@if cmp -s $(BUILD)/sby_flop_counts.committed.svh dv/tb/sby_flop_counts.svh; then \
	  echo "flop table matches the RTL"; \
	else \
	  cp $(BUILD)/sby_flop_counts.committed.svh dv/tb/sby_flop_counts.svh; \
	  echo "dv/tb/sby_flop_counts.svh is stale: run make flop-counts"; exit 1; \
	fi

unit-timing:
	./syn/unit_timing.sh

# LAYOUT, UNIT BY UNIT (outside the per-landing CI)
pnr:
	./syn/pnr.sh

# COVERAGE
coverage:
	bash dv/coverage/run_coverage.sh

# FORMAL
formal:
	bash dv/formal/run_formal.sh

clean:
	rm -rf $(BUILD)
