# OpenROAD flow design configuration for ASAP7. UNIT picks the top module
# (default: the whole switch), REDUCED=1 adds BJ_REDUCED. STEP=top builds the
# switch top with the units as black boxes, and STEP=link reads the finished
# netlists of NETLISTS instead of synthesizing. STEP=pnr keeps a layout
# run (make pnr) in a variant folder of its own.

BJ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
UNIT ?= bj_tsn_switch
REDUCED ?= 0
PORT ?= 0
STEP ?= unit

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
BJ_SIZE = $(if $(filter 1,$(REDUCED)),reduced,full)
BJ_PORT_UNITS = bj_rx_adapter bj_tx_port
BJ_SUFFIX = $(if $(filter $(BJ_PORT_UNITS),$(UNIT)),$(if $(filter-out 0,$(PORT)),_p$(PORT)))$(if $(filter-out unit,$(STEP)),_$(STEP))
export FLOW_VARIANT = $(BJ_SIZE)$(BJ_SUFFIX)
export WORK_HOME ?= $(BJ_ROOT)/build/syn

# Expand the nested file lists into absolute paths
BJ_EXPAND := f() { while read -r word path; do case "$$word" in -f) f < "$$path" ;; +incdir*|'') ;; *) echo "$(BJ_ROOT)/$$word" ;; esac; done; }
export VERILOG_FILES := $(shell cd $(BJ_ROOT) && $(BJ_EXPAND) && f < rtl/bj_tsn_switch.f)
export VERILOG_INCLUDE_DIRS = $(BJ_ROOT)/rtl/common
export VERILOG_DEFINES = -D BJ_MACROS $(if $(filter 1,$(REDUCED)),-D BJ_REDUCED)
ifneq ($(filter $(BJ_PORT_UNITS),$(UNIT)),)
export VERILOG_TOP_PARAMS = PORT $(PORT)
endif

# Units synthesized on their own for the whole switch (syn/bottom_up.mk)
BJ_UNITS = bj_mgmt bj_time_gate bj_rx_adapter bj_buffer_manager bj_fwd_pipeline bj_psfp bj_commit bj_queue_manager bj_tx_port
# The top is flattened, because hierarchy costs cannot be computed for
# black boxes
ifeq ($(STEP),top)
export SYNTH_BLACKBOXES = $(BJ_UNITS)
export SYNTH_HIERARCHICAL = 0
endif
ifeq ($(STEP),link)
export SYNTH_NETLIST_FILES = $(NETLISTS)
endif
export SDC_FILE = $(BJ_ROOT)/syn/constraint.sdc
export PRE_FLOORPLAN_TCL = $(BJ_ROOT)/syn/preplace.tcl

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL ?= 1

# The platform's speed script runs five rounds of mapping on every kept
# module, which took hours on the buffer manager's top level. The area
# script maps once; timing is then repaired with buffers and resizing.
export ABC_AREA ?= 1

# An empty adder map keeps the Kogge-Stone carry chains. With the platform's
# full-adder map every add becomes a ripple chain.
export ADDER_MAP_FILE :=

# Memory macros behind bj_ram_sp and bj_ram_tp
BJ_MACRO_NAMES = fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(BJ_MACRO_NAMES),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(BJ_MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement, for the placement trial and make pnr. The
# transmit gearbox has 642 pins on about 660 cells, so its core is sized for
# its pins.
ifeq ($(UNIT),bj_tx_gearbox)
export CORE_UTILIZATION ?= 25
endif
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2
export SKIP_INCREMENTAL_REPAIR ?= 1

# Hold is repaired at the clock tree step, with wires estimated from the
# placement. Routing then took a register file's data pins in the receive
# adapter from met to 25 ps short at the fast corner, so the repair aims for
# 50 ps of hold slack to leave room for the routed wires.
export HOLD_SLACK_MARGIN ?= 50
