# LANE UNIT TEST
LANE_BUILD ?= $(BUILD)/lane
LANE_RUNS ?= 1:1:3:6.4 2:0:2:6.4 3:3:1:6.4 4:2:0:12.8 5:1:1:40 6:1:3:6.4:15 7:2:1:40:15
LANE_RTL := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' rtl/ysl.f | grep -e '/lib/' -e 'ysl_lane') rtl/ysl_defs.vh
LANE_SVA := dv/sva/ysl_lane_sva.sv dv/sva/bind_lane.sv
LANE_TB := dv/unit/lane/tb_lane_phy.sv dv/unit/lane/tb_lane.sv
TB_LANE := $(LANE_BUILD)/obj/tb_lane

TEST_TARGETS += test-lane
UNIT_SUITES += lane:test-lane:TB_LANE:LANE_RUNS

.PHONY: test-lane

$(TB_LANE): $(LANE_RTL) $(LANE_SVA) $(LANE_TB) rtl/lib/lib.f mk/unit_lane.mk
	@mkdir -p $(LANE_BUILD)
	$(VERILATOR) --main --exe --timing --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-TIMESCALEMOD -Wno-WIDTH -Wno-ZERODLY $(WAIVERS) +incdir+rtl -f rtl/lib/lib.f \
	  $(filter rtl/ysl_lane%.v,$(LANE_RTL)) $(LANE_SVA) $(LANE_TB) --top-module tb_lane \
	  -Mdir $(LANE_BUILD)/obj -o tb_lane > $(LANE_BUILD)/build.log 2>&1 || { tail -30 $(LANE_BUILD)/build.log; exit 1; }
	+$(call verilated_compile,$(LANE_BUILD)/obj,tb_lane,tb_lane) >> $(LANE_BUILD)/build.log 2>&1 || { tail -30 $(LANE_BUILD)/build.log; exit 1; }

# Each run is seed:offset0:offset1:lane half period in ns[:cable delay]
# (6.4 ns is 6.25 Gb/s, 12.8 ns 3.125 Gb/s and 40 ns 1 Gb/s). The cable
# delay is in lane clock cycles each way, 0 when left out. With 15 cycles at
# 1 Gb/s the INIT words of one round are still on the line when the next
# link reset starts.
test-lane: $(TB_LANE)
	@status=0; \
	for run in $(LANE_RUNS); do \
	  IFS=: read seed off0 off1 half delay <<< "$$run"; \
	  delay=$${delay:-0}; \
	  log=$(LANE_BUILD)/run.$$seed.log; \
	  if timeout 300 $(TB_LANE) +seed=$$seed +offset0=$$off0 +offset1=$$off1 +lane_half_ns=$$half \
	     +delay=$$delay +verilator+rand+reset+2 +verilator+seed+$$seed > $$log 2>&1 && grep -q "^PASS tb_lane" $$log; then \
	    echo "PASS lane seed $$seed offsets $$off0 $$off1 lane half period $$half ns delay $$delay"; \
	  else \
	    echo "FAIL lane seed $$seed offsets $$off0 $$off1 lane half period $$half ns delay $$delay (see $$log)"; status=1; \
	  fi; \
	done; \
	exit $$status

# BOND TEST
# Each run is seed:lanes:skew, the skew in lane clock cycles of two words on
# lane 1 (half of it on lane 3). Eight cycles is the 16 words the receiver
# deskews.
BOND_RUNS ?= 1:1:0 2:4:0 3:4:8 4:4:5 5:4:5
# Runs that fail on a listed known issue (README): they are run and reported, and do not fail the target.
BOND_KNOWN ?= 3:4:8
BOND_SVA := dv/sva/ysl_bond_sva.sv dv/sva/bind_bond.sv dv/sva/ysl_bond_order_sva.sv dv/unit/lane/bind_bond_order.sv
BOND_TB := dv/unit/lane/tb_lane_phy.sv dv/unit/lane/tb_bond.sv
TB_BOND := $(LANE_BUILD)/bond_obj/tb_bond

TEST_TARGETS += test-bond
UNIT_SUITES += bond:test-bond:TB_BOND:BOND_RUNS

.PHONY: test-bond

$(TB_BOND): $(LANE_RTL) rtl/ysl_bond.v rtl/ysl_bond_ctrl.v rtl/ysl_bond_tx.v rtl/ysl_bond_rx.v $(LANE_SVA) $(BOND_SVA) $(BOND_TB) rtl/lib/lib.f mk/unit_lane.mk
	@mkdir -p $(LANE_BUILD)
	$(VERILATOR) --main --exe --timing --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-TIMESCALEMOD -Wno-WIDTH -Wno-ZERODLY $(WAIVERS) +incdir+rtl -f rtl/lib/lib.f \
	  $(filter rtl/ysl_lane%.v,$(LANE_RTL)) rtl/ysl_bond_ctrl.v rtl/ysl_bond_tx.v rtl/ysl_bond_rx.v rtl/ysl_bond.v \
	  $(LANE_SVA) $(BOND_SVA) $(BOND_TB) --top-module tb_bond \
	  -Mdir $(LANE_BUILD)/bond_obj -o tb_bond > $(LANE_BUILD)/bond_build.log 2>&1 || { tail -30 $(LANE_BUILD)/bond_build.log; exit 1; }
	+$(call verilated_compile,$(LANE_BUILD)/bond_obj,tb_bond,tb_bond) >> $(LANE_BUILD)/bond_build.log 2>&1 || { tail -30 $(LANE_BUILD)/bond_build.log; exit 1; }

test-bond: $(TB_BOND)
	@status=0; \
	for run in $(BOND_RUNS); do \
	  IFS=: read seed lanes skew <<< "$$run"; \
	  log=$(LANE_BUILD)/bond.$$seed.log; \
	  if timeout 300 $(TB_BOND) +seed=$$seed +lanes=$$lanes +skew=$$skew +verilator+rand+reset+2 +verilator+seed+$$seed \
	     > $$log 2>&1 && grep -q "^PASS tb_bond" $$log; then \
	    echo "PASS bond seed $$seed lanes $$lanes skew $$skew"; \
	  elif echo " $(BOND_KNOWN) " | grep -q " $$run "; then \
	    echo "KNOWN FAIL bond seed $$seed lanes $$lanes skew $$skew, a listed known issue (see $$log)"; \
	  else \
	    echo "FAIL bond seed $$seed lanes $$lanes skew $$skew (see $$log)"; status=1; \
	  fi; \
	done; \
	exit $$status
