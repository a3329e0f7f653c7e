# SYNTHESIS, PLACEMENT AND STATIC TIMING
# Full-size synthesis, floorplan, global placement and repair_design through
# OpenROAD-flow-scripts, then OpenSTA in OpenROAD at the slow and fast
# corners with placement parasitics. Not part of test: it takes about an hour.
SYN_BUILD ?= $(BUILD)/syn
SYN_TOP   ?= ysl_top
SYN_CORES ?= 4

.PHONY: synth

synth: pdk-check
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || \
	  { echo "FLOW_HOME must name the flow folder of OpenROAD-flow-scripts"; exit 1; }
	NUM_CORES=$(SYN_CORES) syn/synth.sh $(SYN_TOP) $(SYN_BUILD)/$(SYN_TOP)
