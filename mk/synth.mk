# SYNTHESIS, PLACEMENT, CLOCK TREE AND STATIC TIMING
# Full-size synthesis, floorplan, timing-driven placement and the clock-tree
# stage with repair_timing through OpenROAD-flow-scripts, then OpenSTA in
# OpenROAD at the slow and fast corners with placement parasitics and
# propagated clocks. Not part of test. YSL_TOP names a unit to synthesize
# alone.
SYN_BUILD ?= $(BUILD)/syn
YSL_TOP   ?= ysl_top
SYN_CORES ?= 4

.PHONY: synth

synth: pdk-check
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || \
	  { echo "FLOW_HOME must name the flow folder of OpenROAD-flow-scripts"; exit 1; }
	NUM_CORES=$(SYN_CORES) syn/synth.sh $(YSL_TOP) $(SYN_BUILD)/$(YSL_TOP)
