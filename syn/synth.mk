# Synthesis and post-synthesis timing on ASAP7 (OpenROAD flow). Flow output
# goes to SYN_WORK, under the build folder.

SYN_WORK ?= $(abspath $(BUILD))/syn
REDUCED ?= 0

.PHONY: synth synth-unit

synth:
	SYN_WORK=$(SYN_WORK) REDUCED=$(REDUCED) syn/timing.sh bj_tsn_switch

synth-unit:
	@test -n "$(UNIT)" || { echo "usage: make synth-unit UNIT=<module> [REDUCED=1]"; exit 1; }
	SYN_WORK=$(SYN_WORK) REDUCED=$(REDUCED) syn/timing.sh $(UNIT)
