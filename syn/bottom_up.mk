# Whole switch built bottom up: every distinct unit is synthesized on its
# own, up to SYN_JOBS Yosys runs side by side, then the top is synthesized
# with the units as black boxes and the netlists are linked and timed.

SYN_WORK ?= $(abspath build/syn)
REDUCED ?= 0
SYN_JOBS ?= 3

# Longest first, so that the slowest runs start at once. Network ports 1 to 7
# use the port 0 netlists, because their RTL differs only in the constant
# stream number of each receive context.
UNIT_JOBS = bj_buffer_manager bj_fwd_pipeline bj_queue_manager bj_mgmt bj_psfp \
  bj_commit bj_time_gate bj_tx_port bj_tx_port@8 bj_rx_adapter bj_rx_adapter@8
NETLISTS = $(SYN_WORK)/netlists/bj_tsn_switch.v $(foreach job,$(UNIT_JOBS),$(SYN_WORK)/netlists/$(subst @,_p,$(job)).v)

.PHONY: all top $(UNIT_JOBS)

all: top $(UNIT_JOBS)
	STEP=link NETLISTS="$(NETLISTS)" SYN_WORK=$(SYN_WORK) REDUCED=$(REDUCED) syn/timing.sh bj_tsn_switch
	cat $(SYN_WORK)/netlists/*.txt

top:
	SYN_WORK=$(SYN_WORK) REDUCED=$(REDUCED) syn/netlist.sh top

$(UNIT_JOBS):
	SYN_WORK=$(SYN_WORK) REDUCED=$(REDUCED) syn/netlist.sh $(subst @, ,$@)
