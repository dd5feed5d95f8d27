# Bojnice-TSN build and check targets. Run from the repository root.

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

TOP_F := rtl/bj_tsn_switch.f
SIM_FLAGS := --binary --timing --assert --timescale 1ns/1ps -DBJ_ASSERT_ON --x-initial unique --x-assign unique \
             -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) --build-jobs $(JOBS)
RUN_FLAGS := +verilator+rand+reset+2

# The testbenches' C++ is built at -O1, which compiles several times faster
# than Verilator's -Os and runs about half as fast; over the whole suite that
# is the quicker choice. SIM_OPT= (empty) gives Verilator's own flags.
SIM_OPT ?= -O1
ifneq ($(SIM_OPT),)
SIM_FLAGS += -MAKEFLAGS "OPT_FAST=$(SIM_OPT) OPT_SLOW=$(SIM_OPT)"
endif

TOP_BIN := $(BUILD)/top/Vtb_top
REDUCED_BIN := $(BUILD)/top_reduced/Vtb_top

.PHONY: all lint elab boundary cases test coverage coverage-report mutants formal clean

all: lint elab test

# Lint: Verilator -Wall and slang on each shipped build (full size and reduced)
lint:
	$(VERILATOR) --lint-only -Wall -DBJ_ASSERT_ON rtl/lint/waivers.vlt -f $(TOP_F) --top-module bj_tsn_switch
	$(VERILATOR) --lint-only -Wall -DBJ_ASSERT_ON -DBJ_REDUCED rtl/lint/waivers.vlt -f $(TOP_F) --top-module bj_tsn_switch
	$(SLANG) --std=1800-2017 -DBJ_ASSERT_ON --top bj_tsn_switch -f $(TOP_F)
	$(SLANG) --std=1800-2017 -DBJ_ASSERT_ON -DBJ_REDUCED --top bj_tsn_switch -f $(TOP_F)
	@echo "lint: clean"

# Elaboration: Yosys reads the whole design
elab:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	@echo "elab: no latch, combinational loop, undriven or multiply driven net"

# Hierarchical timing: every signal between units is registered on one side,
# and the top holds only wiring
boundary:
	@mkdir -p $(BUILD)/boundary
	$(PYTHON) syn/boundary.py --build $(BUILD)/boundary

SOURCES := $(shell find rtl dv -name '*.sv' -o -name '*.svh' -o -name '*.f' -o -name '*.vlt')

# Unit testbenches, one binary each
UNIT_FS := $(wildcard dv/unit/*/tb_*.f)
unit_name = $(basename $(notdir $(1)))
define unit_rule
$(2)/unit/$(call unit_name,$(1))/V$(call unit_name,$(1)): $(SOURCES)
	@mkdir -p $$(dir $$@)
	$(VERILATOR) $(SIM_FLAGS)$(if $(3), $(3)) -Mdir $$(dir $$@) -o V$(call unit_name,$(1)) -f $(1) --top-module $(call unit_name,$(1)) > $$(dir $$@)build.log 2>&1 || (tail -30 $$(dir $$@)build.log; exit 1)
endef
$(foreach f,$(UNIT_FS),$(eval $(call unit_rule,$(f),$(BUILD))))
UNIT_TBS := $(foreach f,$(UNIT_FS),$(call unit_name,$(f)))
UNIT_BINS := $(foreach t,$(UNIT_TBS),$(BUILD)/unit/$(t)/V$(t))

# Top-level testbench, one binary for every test
$(TOP_BIN): $(SOURCES)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(dir $@) -o Vtb_top -f dv/tb/tb_top.f --top-module tb_top > $(dir $@)build.log 2>&1 || (tail -30 $(dir $@)build.log; exit 1)

# The same testbench on the reduced build, for the tests of tests_reduced.txt.
# At -O0 it builds in two thirds of the time but runs smoke five times slower,
# so it keeps the flags of the full build.
$(REDUCED_BIN): $(SOURCES)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(SIM_FLAGS) -DBJ_REDUCED -Mdir $(dir $@) -o Vtb_top -f dv/tb/tb_top.f --top-module tb_top > $(dir $@)build.log 2>&1 || (tail -30 $(dir $@)build.log; exit 1)

# Test list with the binaries under $(1), written to $(2)
define write_tests
	@: > $(2)
	@for t in $(UNIT_TBS); do echo "$$t 900 $(1)/unit/$$t/V$$t $(RUN_FLAGS) +verilator+seed+1" >> $(2); done
	@# Cases that fail today run under names of their own, so the runs above
	@# keep checking everything else
	@echo "tb_time_gate_dense 900 $(1)/unit/tb_time_gate/Vtb_time_gate $(RUN_FLAGS) +verilator+seed+1 +dense" >> $(2)
	@echo "tb_time_gate_delay6 900 $(1)/unit/tb_time_gate/Vtb_time_gate $(RUN_FLAGS) +verilator+seed+1 +start_delay=6" >> $(2)
	@echo "tb_gate_far_step 900 $(1)/unit/tb_gate_dense/Vtb_gate_dense $(RUN_FLAGS) +verilator+seed+1 +far_step" >> $(2)
	@echo "tb_tx_port_net_delay15 900 $(1)/unit/tb_tx_port_net/Vtb_tx_port_net $(RUN_FLAGS) +verilator+seed+1 +start_delay=15" >> $(2)
	@# Learning also runs at seeds that once failed, each under a name of its own
	@echo "tb_fwd_learn_seed2 900 $(1)/unit/tb_fwd_learn/Vtb_fwd_learn $(RUN_FLAGS) +verilator+seed+2 +seed=2" >> $(2)
	@echo "tb_fwd_learn_seed8 900 $(1)/unit/tb_fwd_learn/Vtb_fwd_learn $(RUN_FLAGS) +verilator+seed+8 +seed=8" >> $(2)
	@echo "tb_fwd_learn_seed9 900 $(1)/unit/tb_fwd_learn/Vtb_fwd_learn $(RUN_FLAGS) +verilator+seed+9 +seed=9" >> $(2)
	@# The receive adapter with one more draw a beat, where a replay outlasts its phase
	@echo "tb_rx_adapter_stir1 900 $(1)/unit/tb_rx_adapter/Vtb_rx_adapter $(RUN_FLAGS) +verilator+seed+1 +stir=1" >> $(2)
	@grep -v '^\s*#' dv/tests/tests.txt | grep -v '^\s*$$' | while read -r name seed cycles run; do \
	  echo "$${run:-$$name} 1500 $(1)/top/Vtb_top $(RUN_FLAGS) +verilator+seed+$$seed +TEST=$$name +SEED=$$seed +CYCLES=$$cycles" >> $(2); done
endef

# Reduced-build runs, each named by its run name or by the test's name with _reduced
define write_tests_reduced
	@grep -v '^\s*#' dv/tests/tests_reduced.txt | grep -v '^\s*$$' | while read -r name seed cycles run; do \
	  echo "$${run:-$${name}_reduced} 1500 $(1)/top_reduced/Vtb_top $(RUN_FLAGS) +verilator+seed+$$seed +TEST=$$name +SEED=$$seed +CYCLES=$$cycles" >> $(2); done
endef

$(BUILD)/tests.txt: $(UNIT_BINS) $(TOP_BIN) $(REDUCED_BIN) FORCE
	$(call write_tests,$(BUILD),$@)
	$(call write_tests_reduced,$(BUILD),$@)

# The frame files are generated by scapy from fixed seed names and committed;
# regenerating them must give the same files
PYTHON ?= python3
cases:
	@mkdir -p $(BUILD)/cases
	$(PYTHON) dv/scripts/gen_frames.py --out $(BUILD)/cases
	diff -r dv/tests/cases $(BUILD)/cases
	@echo "cases: regenerated frame files match"

test: cases $(BUILD)/tests.txt
	dv/scripts/run_tests.sh $(BUILD)/tests.txt dv/tests/known_failures.txt $(BUILD)/logs $(JOBS)

# Coverage: the same suite built with line coverage and the testbench's
# covergroups in a folder of its own. Every run writes its own data file, and
# the report merges them. A failing test or a unit under the target fails the
# target, after the report.
COV_BUILD := $(BUILD)/coverage
# A model with coverage is about a third larger, and gcc spends
# most of its time on a few very long functions. We split those and build
# the cold code (constructors, coverage tables, settling) at -O0.
COV_SPLIT ?= 4000
COV_OPT_SLOW ?= -O0
COV_FLAGS := --coverage-line --coverage-user -DBJ_TB_COVER dv/tb/bj_tb_cover.vlt \
             --output-split-cfuncs $(COV_SPLIT) -MAKEFLAGS "OPT_SLOW=$(COV_OPT_SLOW)"
COV_TARGET ?= 90
# Coverage counting slows every run down, so each time limit is scaled up
COV_TIME_SCALE ?= 3
$(foreach f,$(UNIT_FS),$(eval $(call unit_rule,$(f),$(COV_BUILD),$(COV_FLAGS))))

$(COV_BUILD)/top/Vtb_top: $(SOURCES) dv/tb/bj_tb_cover.vlt
	@mkdir -p $(dir $@)
	$(VERILATOR) $(SIM_FLAGS) $(COV_FLAGS) -Mdir $(dir $@) -o Vtb_top -f dv/tb/tb_top.f --top-module tb_top > $(dir $@)build.log 2>&1 || (tail -30 $(dir $@)build.log; exit 1)

$(COV_BUILD)/tests.txt: $(foreach t,$(UNIT_TBS),$(COV_BUILD)/unit/$(t)/V$(t)) $(COV_BUILD)/top/Vtb_top FORCE
	$(call write_tests,$(COV_BUILD),$@.all)
	@awk '{ $$2 *= $(COV_TIME_SCALE); print $$0 " +verilator+coverage+file+$(COV_BUILD)/data/" $$1 ".dat" }' $@.all > $@
	@rm $@.all

coverage: $(COV_BUILD)/tests.txt
	@rm -rf $(COV_BUILD)/data $(COV_BUILD)/logs
	@mkdir -p $(COV_BUILD)/data
	@status=0; \
	dv/scripts/run_tests.sh $(COV_BUILD)/tests.txt dv/tests/known_failures.txt $(COV_BUILD)/logs $(JOBS) || status=1; \
	$(PYTHON) dv/scripts/coverage_report.py --data $(COV_BUILD)/data --out $(COV_BUILD) --target $(COV_TARGET) || status=1; \
	exit $$status

# The report alone, over whatever data files the runs so far have left
coverage-report:
	$(PYTHON) dv/scripts/coverage_report.py --data $(COV_BUILD)/data --out $(COV_BUILD) --target $(COV_TARGET)

# Planted faults, each applied to a copy and run against its catching test
mutants:
	JOBS=$$(( $(JOBS) * 3 / 4 > 0 ? $(JOBS) * 3 / 4 : 1 )) BUILD=$(BUILD) dv/mutants/run.sh

# Proofs, one SymbiYosys file each and one make job each, so that -j runs
# them side by side. SymbiYosys is kept off make's job server: as a client it
# waits for tokens that the proofs beside it hold, and -j then deadlocks. A
# proof that is false, undecided or past FORMAL_TIMEOUT seconds fails.
FORMAL_JOBS ?= $(basename $(notdir $(wildcard dv/formal/*.sby)))
FORMAL_TIMEOUT ?= 2400
FORMAL_TARGETS := $(addprefix formal-,$(FORMAL_JOBS))
.PHONY: $(FORMAL_TARGETS)
formal: $(FORMAL_TARGETS)

$(FORMAL_TARGETS): formal-%:
	@mkdir -p $(BUILD)/formal
	@rm -rf $(abspath $(BUILD))/formal/$*
	@if (cd dv/formal && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL TMPDIR=/tmp \
	       timeout $(FORMAL_TIMEOUT) sby -f -d $(abspath $(BUILD))/formal/$* $*.sby > /dev/null 2>&1) && \
	   grep -q 'DONE (PASS' $(BUILD)/formal/$*/logfile.txt; then echo "formal: $* proved"; \
	else echo "formal: $* FAILED ($(BUILD)/formal/$*/logfile.txt)"; exit 1; fi

include syn/synth.mk

clean:
	rm -rf $(BUILD)

FORCE:
