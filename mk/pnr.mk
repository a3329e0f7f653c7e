# LAYOUT
# The full-size ysl_top is over 40,000 cells, so make pnr lays out each unit
# alone, from the config and SDC of make synth, through routing, extraction
# and static timing at both corners. One ysl_lane (LANE_ID 0) stands for the
# four lanes. The gate-level checks of the synthesized ysl_top follow. Not
# part of test.
PNR_BUILD    ?= $(BUILD)/pnr
PNR_UNITS    ?= ysl_vcbuf ysl_lane ysl_rxchk ysl_txfrm ysl_retry ysl_bond ysl_qos ysl_mgmt
PNR_CORES    ?= 2
PNR_PARALLEL ?= 4

.PHONY: pnr pnr-units

pnr: pdk-check
	@status=0; \
	  $(MAKE) --no-print-directory -k -j$(PNR_PARALLEL) pnr-units || status=1; \
	  $(MAKE) --no-print-directory gate-reset gate-link || status=1; \
	  for unit in $(PNR_UNITS); do \
	    echo "$$unit: $$(cat $(PNR_BUILD)/$$unit/result 2> /dev/null || echo 'no result')"; \
	  done; \
	  exit $$status

pnr-units: $(PNR_UNITS:%=$(PNR_BUILD)/%/result)

# A unit's result is written whether its layout passes or fails, so that a
# failed unit is laid out again by the next make pnr.
$(PNR_BUILD)/%/result: FORCE | pdk-check
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || \
	  { echo "FLOW_HOME must name the flow folder of OpenROAD-flow-scripts"; exit 1; }
	@mkdir -p $(@D)
	@if NUM_CORES=$(PNR_CORES) syn/pnr.sh $* $(@D) > $(@D)/pnr.out 2>&1; then \
	  echo "passed" > $@; \
	else \
	  echo "FAILED, see $(@D)/pnr.out" > $@; tail -20 $(@D)/pnr.out; exit 1; \
	fi
