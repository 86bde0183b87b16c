# Sibuyan-ROC build and test targets.
SHELL := /bin/bash
export TMPDIR ?= /tmp

BUILD := build
RTL_F := rtl/sby_rtl.f
SIM_F := rtl/sby_sim.f
VERILATOR := verilator
# Unit models and mutant copies are compiled at -O0, because their builds take
# longer than their runs. The top-level models compile their per-cycle code at
# -O1, which runs a top-level test about seven times as fast. Their slow-path
# files (construction and initial settling) stay at -O0, because -O1 takes
# minutes on the largest of them.
SIM_JOBS ?= 0
# Models built at once by make test
BUILD_JOBS ?= 5
SIM_COMMON := --binary --assert --timing -j $(SIM_JOBS) -Wno-fatal --x-assign unique --x-initial unique \
	-CFLAGS "-I$(CURDIR)/dv/model"
SIM_FLAGS := $(SIM_COMMON) -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
TOP_SIM_FLAGS := $(SIM_COMMON) -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
UNITS := eoc_buffer event_builder hitmap_encoder stream_assembler tot_hist

.PHONY: all lint elab test test-model builds cov-builds build-top build-cov-top test-list mutants formal synth netlist-sim power pnr flop-counts flop-check unit-timing coverage clean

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
# Every test runs once, on the models built for coverage, and make coverage reads
# the same runs. The runs are redone only when a source or the test list changes.
COV := $(BUILD)/cov
COV_FLAGS := --coverage-line --coverage-user
SIM_SOURCES := $(wildcard rtl/*.sv rtl/*.f rtl/sim/*.sv dv/tb/* dv/unit/*/* dv/model/* dv/formal/*/*.sv dv/formal/*/*.svh) Makefile
TEST_SOURCES := $(SIM_SOURCES) dv/tests/top_tests.txt dv/tests/known_failures.txt dv/run_tests.sh

test: $(BUILD)/test.done
	@cat $(BUILD)/test_report.txt
	@tail -1 $(BUILD)/test_report.txt | grep -qE "^[0-9]+ passed, 0 failed$$"

$(BUILD)/model/test_model: dv/model/test_model.c dv/model/sby_model.c dv/model/sby_model.h
	@mkdir -p $(dir $@)
	gcc -O2 -std=c11 -Wall -Wextra -Werror -o $@ dv/model/test_model.c dv/model/sby_model.c

test-model: $(BUILD)/model/test_model

# A build that fails shows up as the failure of each of its tests. The tests of a
# model start as soon as it is built, while the other models are still building.
$(BUILD)/test.done: $(TEST_SOURCES) | test-model flop-check
	@rm -f $@ $(COV)/builds.finished $(COV)/top/*.finished $(COV)/unit/*/*.finished
	@$(MAKE) --no-print-directory SIM_DIR=$(COV) COV_DAT=$(COV)/dat test-list
	@rm -rf $(COV)/dat && mkdir -p $(COV)/dat
	@{ $(MAKE) --no-print-directory -k -j$(BUILD_JOBS) cov-builds; touch $(COV)/builds.finished; } & \
	  MODEL_WAIT=$(COV)/ ./dv/run_tests.sh $(BUILD)/tests.list dv/tests/known_failures.txt \
	  >$(BUILD)/test_report.txt || true; \
	  wait
	@touch $@

define unit_build
build-unit-$(1):
	@mkdir -p $(BUILD)/unit/$(1)
	@echo "building tb_$(1)"
	@$(VERILATOR) $(SIM_FLAGS) -Mdir $(BUILD)/unit/$(1) -f $(SIM_F) -f dv/unit/$(1)/files.f \
	  --top-module tb_$(1) >$(BUILD)/unit_$(1).build.log 2>&1 \
	  || { echo "build of tb_$(1) failed, see $(BUILD)/unit_$(1).build.log"; tail -20 $(BUILD)/unit_$(1).build.log; exit 1; }

build-cov-unit-$(1):
	@mkdir -p $(COV)/unit/$(1)
	@rm -f $(COV)/unit/$(1)/Vtb_$(1)
	@echo "building tb_$(1) for coverage"
	@$(VERILATOR) $(SIM_FLAGS) $(COV_FLAGS) -Mdir $(COV)/unit/$(1) -f $(SIM_F) -f dv/unit/$(1)/files.f \
	  --top-module tb_$(1) >$(COV)/unit_$(1).build.log 2>&1 \
	  || { echo "build of tb_$(1) failed, see $(COV)/unit_$(1).build.log"; tail -20 $(COV)/unit_$(1).build.log; \
	       touch $(COV)/unit/$(1)/Vtb_$(1).finished; exit 1; }
	@touch $(COV)/unit/$(1)/Vtb_$(1).finished
endef
$(foreach u,$(UNITS),$(eval $(call unit_build,$(u))))

build-top:
	@mkdir -p $(BUILD)/top
	@echo "building tb_top"
	@$(VERILATOR) $(TOP_SIM_FLAGS) -Mdir $(BUILD)/top -f $(SIM_F) -f dv/tb/sim.f --top-module tb_top \
	  >$(BUILD)/top.build.log 2>&1 \
	  || { echo "build of tb_top failed, see $(BUILD)/top.build.log"; tail -20 $(BUILD)/top.build.log; exit 1; }

build-cov-top:
	@mkdir -p $(COV)/top
	@rm -f $(COV)/top/Vtb_top
	@echo "building tb_top for coverage"
	@$(VERILATOR) $(TOP_SIM_FLAGS) $(COV_FLAGS) -Mdir $(COV)/top -f $(SIM_F) -f dv/tb/sim.f --top-module tb_top \
	  >$(COV)/top.build.log 2>&1 \
	  || { echo "build of tb_top failed, see $(COV)/top.build.log"; tail -20 $(COV)/top.build.log; \
	       touch $(COV)/top/Vtb_top.finished; exit 1; }
	@touch $(COV)/top/Vtb_top.finished

# Plain models for running single tests by hand
builds: $(addprefix build-unit-,$(UNITS)) build-top

# The histogram unit's testbench takes longest to convert, so it starts first.
cov-builds: build-cov-unit-tot_hist build-cov-top $(addprefix build-cov-unit-,$(filter-out tot_hist,$(UNITS)))

# The test list runs the models of SIM_DIR, and writes coverage data to COV_DAT when it is set.
SIM_DIR ?= $(BUILD)
COV_DAT ?=
test-list:
	@mkdir -p $(BUILD)
	@echo "model $(BUILD)/model/test_model && echo 'TEST model PASS'" > $(BUILD)/tests.list
	@for u in $(UNITS); do for s in 1 2 3; do \
	  echo "unit_$${u}_s$$s $(SIM_DIR)/unit/$$u/Vtb_$$u +verilator+rand+reset+2 +verilator+seed+$$s +SEED=$$s" \
	    "$(if $(COV_DAT),+verilator+coverage+file+$(COV_DAT)/unit_$${u}_s$$s.dat)" >> $(BUILD)/tests.list; \
	done; done
	@while read -r name seed args; do \
	  [[ -z "$$name" || "$$name" == \#* ]] && continue; \
	  echo "top_$${name}_s$$seed $(SIM_DIR)/top/Vtb_top +TEST=$$name +SEED=$$seed +verilator+rand+reset+2" \
	    "+verilator+seed+$$seed $$args $(if $(COV_DAT),+verilator+coverage+file+$(COV_DAT)/top_$${name}_s$$seed.dat)" \
	    >> $(BUILD)/tests.list; \
	done < dv/tests/top_tests.txt

# MUTANTS
mutants:
	@SIM_FLAGS='$(SIM_FLAGS)' python3 dv/mutants/run_mutants.py $(MUTANTS)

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
coverage: $(BUILD)/test.done
	@bash dv/coverage/run_coverage.sh

# FORMAL
formal:
	bash dv/formal/run_formal.sh

clean:
	rm -rf $(BUILD)
