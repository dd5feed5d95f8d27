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

TOP_BIN := $(BUILD)/top/Vtb_top

.PHONY: all lint elab test unit top-test clean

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

SOURCES := $(shell find rtl dv -name '*.sv' -o -name '*.svh' -o -name '*.f' -o -name '*.vlt')

# Unit testbenches, one binary each
UNIT_FS := $(wildcard dv/unit/*/tb_*.f)
unit_name = $(basename $(notdir $(1)))
define unit_rule
$(BUILD)/unit/$(call unit_name,$(1))/V$(call unit_name,$(1)): $(SOURCES)
	@mkdir -p $$(dir $$@)
	$(VERILATOR) $(SIM_FLAGS) -Mdir $$(dir $$@) -o V$(call unit_name,$(1)) -f $(1) --top-module $(call unit_name,$(1)) > $$(dir $$@)build.log 2>&1 || (tail -30 $$(dir $$@)build.log; exit 1)
endef
$(foreach f,$(UNIT_FS),$(eval $(call unit_rule,$(f))))
UNIT_TBS := $(foreach f,$(UNIT_FS),$(call unit_name,$(f)))
UNIT_BINS := $(foreach t,$(UNIT_TBS),$(BUILD)/unit/$(t)/V$(t))

# Top-level testbench, one binary for every test
$(TOP_BIN): $(SOURCES)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(dir $@) -o Vtb_top -f dv/tb/tb_top.f --top-module tb_top > $(dir $@)build.log 2>&1 || (tail -30 $(dir $@)build.log; exit 1)

$(BUILD)/tests.txt: $(UNIT_BINS) $(TOP_BIN) FORCE
	@: > $@
	@for t in $(UNIT_TBS); do echo "$$t 900 $(BUILD)/unit/$$t/V$$t $(RUN_FLAGS) +verilator+seed+1" >> $@; done
	@grep -v '^\s*#' dv/tests/tests.txt | grep -v '^\s*$$' | while read -r name seed cycles; do \
	  echo "$$name 1500 $(TOP_BIN) $(RUN_FLAGS) +verilator+seed+$$seed +TEST=$$name +SEED=$$seed +CYCLES=$$cycles" >> $@; done

test: $(BUILD)/tests.txt
	dv/scripts/run_tests.sh $(BUILD)/tests.txt dv/tests/known_failures.txt $(BUILD)/logs $(JOBS)

clean:
	rm -rf $(BUILD)

FORCE:
