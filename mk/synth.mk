# SYNTHESIS AND STATIC TIMING
# Full-size synthesis through OpenROAD-flow-scripts and OpenSTA at the slow
# and fast corners. Not part of test: it takes minutes and needs the flow.
SYN_BUILD ?= $(BUILD)/syn
SYN_TOP   ?= ysl_top

.PHONY: synth

synth: pdk-check
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || \
	  { echo "FLOW_HOME must name the flow folder of OpenROAD-flow-scripts"; exit 1; }
	syn/synth.sh $(SYN_TOP) $(SYN_BUILD)
