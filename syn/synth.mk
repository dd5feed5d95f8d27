# Synthesis, post-synthesis timing and layout on ASAP7 (OpenROAD flow). Flow
# output goes to SYN_WORK and build/pnr, under the build folder.

SYN_WORK ?= $(abspath $(BUILD))/syn
REDUCED ?= 0
SYN_JOBS ?= 3

.PHONY: synth synth-unit pnr netlist-test

synth:
	$(MAKE) -f syn/bottom_up.mk -j$(SYN_JOBS) -k --no-print-directory SYN_WORK=$(SYN_WORK) REDUCED=$(REDUCED)

synth-unit:
	@test -n "$(UNIT)" || { echo "usage: make synth-unit UNIT=<module> [REDUCED=1]"; exit 1; }
	SYN_WORK=$(SYN_WORK) REDUCED=$(REDUCED) syn/timing.sh $(UNIT)

# Layout of one unit through routing with its per-corner figures, and the
# netlist test on the same run's synthesized netlist. Either failing fails
# the target.
pnr:
	@test -n "$(UNIT)" || { echo "usage: make pnr UNIT=<module> [REDUCED=1]"; exit 1; }
	@status=0; \
	PNR_WORK=$(abspath $(BUILD))/pnr REDUCED=$(REDUCED) syn/pnr.sh $(UNIT) || status=1; \
	$(MAKE) --no-print-directory netlist-test UNIT=$(UNIT) REDUCED=$(REDUCED) || status=1; \
	exit $$status

# The netlist test alone, on the netlist of an earlier make pnr
netlist-test:
	@test -n "$(UNIT)" || { echo "usage: make netlist-test UNIT=<module> [REDUCED=1]"; exit 1; }
	PNR_WORK=$(abspath $(BUILD))/pnr NETLIST_WORK=$(abspath $(BUILD))/netlist REDUCED=$(REDUCED) \
	  NETLIST_SIM_FLAGS='$(SIM_FLAGS)' dv/netlist/run.sh $(UNIT)
