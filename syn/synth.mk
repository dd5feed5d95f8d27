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

# Layout through routing with the per-corner figures, then the netlist test
# on the same run's synthesized netlist; either failing fails the target.
# Without UNIT every unit of the switch is laid out on its own, one after
# the other (PNR_JOBS at once), and a table gives each one's result. The
# receive adapter and transmit port are laid out for network port 0 and for
# the management port 8.
PNR_BLOCKS = bj_rx_gearbox bj_tx_gearbox bj_rx_adapter bj_rx_adapter@8 bj_fwd_pipeline \
  bj_commit bj_queue_manager bj_tx_port@8 bj_tx_port bj_mgmt bj_psfp bj_buffer_manager bj_time_gate
PNR_JOBS ?= 1
PNR_LOGS = $(abspath $(BUILD))/pnr/logs$(if $(filter 1,$(REDUCED)),_reduced)
PORT ?= 0

.PHONY: pnr-unit $(PNR_BLOCKS)

ifeq ($(UNIT),)
pnr:
	@mkdir -p $(PNR_LOGS)
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(PNR_BLOCKS) || status=1; \
	echo "block result"; \
	for block in $(PNR_BLOCKS); do \
	  log=$(PNR_LOGS)/$$block.log; \
	  if grep -qx "pnr: $$block passes" $$log 2>/dev/null; then echo "$$block pass"; \
	  else echo "$$block FAIL ($$log)"; status=1; fi; \
	done; \
	exit $$status
else
pnr: pnr-unit
endif

# One block of the list: the unit, with @ and the port where it has one
$(PNR_BLOCKS):
	@mkdir -p $(PNR_LOGS); unit=$(word 1,$(subst @, ,$@)); port=$(or $(word 2,$(subst @, ,$@)),0); \
	echo "pnr: $@ starts at $$(date -u +%H:%M)"; \
	if $(MAKE) --no-print-directory pnr-unit UNIT=$$unit PORT=$$port > $(PNR_LOGS)/$@.log 2>&1; then \
	  echo "pnr: $@ passes" | tee -a $(PNR_LOGS)/$@.log; \
	else \
	  tail -4 $(PNR_LOGS)/$@.log; echo "pnr: $@ fails ($(PNR_LOGS)/$@.log)"; exit 1; \
	fi

pnr-unit:
	@test -n "$(UNIT)" || { echo "usage: make pnr-unit UNIT=<module> [PORT=<n>] [REDUCED=1]"; exit 1; }
	@status=0; \
	PNR_WORK=$(abspath $(BUILD))/pnr PORT=$(PORT) REDUCED=$(REDUCED) syn/pnr.sh $(UNIT) || status=1; \
	$(MAKE) --no-print-directory netlist-test UNIT=$(UNIT) PORT=$(PORT) REDUCED=$(REDUCED) || status=1; \
	exit $$status

# The netlist test alone, on the netlist of an earlier make pnr
netlist-test:
	@test -n "$(UNIT)" || { echo "usage: make netlist-test UNIT=<module> [PORT=<n>] [REDUCED=1]"; exit 1; }
	PNR_WORK=$(abspath $(BUILD))/pnr NETLIST_WORK=$(abspath $(BUILD))/netlist PORT=$(PORT) REDUCED=$(REDUCED) \
	  NETLIST_SIM_FLAGS='$(SIM_FLAGS)' dv/netlist/run.sh $(UNIT)
