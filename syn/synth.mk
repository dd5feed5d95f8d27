# Synthesis, post-synthesis timing and layout on ASAP7 (OpenROAD flow). Flow
# output goes to SYN_WORK and build/pnr, under the build folder.

SYN_WORK ?= $(abspath $(BUILD))/syn
REDUCED ?= 0
SYN_JOBS ?= 3

.PHONY: synth synth-unit pnr

synth:
	$(MAKE) -f syn/bottom_up.mk -j$(SYN_JOBS) -k --no-print-directory SYN_WORK=$(SYN_WORK) REDUCED=$(REDUCED)

synth-unit:
	@test -n "$(UNIT)" || { echo "usage: make synth-unit UNIT=<module> [REDUCED=1]"; exit 1; }
	SYN_WORK=$(SYN_WORK) REDUCED=$(REDUCED) syn/timing.sh $(UNIT)

# Layout of one unit through routing, with its per-corner figures
pnr:
	@test -n "$(UNIT)" || { echo "usage: make pnr UNIT=<module> [REDUCED=1]"; exit 1; }
	PNR_WORK=$(abspath $(BUILD))/pnr REDUCED=$(REDUCED) syn/pnr.sh $(UNIT)
