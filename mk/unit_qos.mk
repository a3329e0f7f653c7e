# QOS UNIT TEST
VERILATOR ?= verilator
QOS_BUILD ?= build/qos
QOS_TESTS ?= priority:1 round_robin:1 shares:1 shares:2 shares_prio:1 saturate:1 large_limit:1 schedule:1 \
  slot_len_one:1 barred_top:1 flow_gating:1 sched_write:1 link_reset:1 random:1 random:2 random:3
QOS_RTL := rtl/ysl_qos.v rtl/lib/ysl_clock_gate.v rtl/lib/ysl_reset_copy.v rtl/ysl_defs.vh
QOS_SVA := dv/sva/ysl_qos_sva.sv dv/sva/bind_qos.sv
TB_QOS := $(QOS_BUILD)/tb_qos

TEST_TARGETS += test-qos
UNIT_SUITES += qos:test-qos:TB_QOS:QOS_TESTS

.PHONY: test-qos

$(TB_QOS): dv/unit/qos/tb_qos.cpp $(QOS_RTL) $(QOS_SVA) mk/unit_qos.mk
	@mkdir -p $(QOS_BUILD)
	$(VERILATOR) --cc --exe -O2 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal --top-module ysl_qos +incdir+rtl $(filter %.v,$(QOS_RTL)) $(QOS_SVA) \
	  -CFLAGS "-O2 -std=c++17" -Mdir $(QOS_BUILD)/obj -o tb_qos dv/unit/qos/tb_qos.cpp
	+$(call verilated_compile,$(QOS_BUILD)/obj,ysl_qos,tb_qos)
	cp $(QOS_BUILD)/obj/tb_qos $@

test-qos: $(TB_QOS)
	@status=0; \
	for entry in $(QOS_TESTS); do \
	  test=$${entry%%:*}; seed=$${entry##*:}; \
	  log=$(QOS_BUILD)/$$test.$$seed.log; \
	  if timeout 300 $(TB_QOS) +test=$$test +seed=$$seed > $$log 2>&1 \
	     && grep -q "^PASS qos $$test seed $$seed" $$log; then \
	    echo "PASS qos $$test seed $$seed"; \
	  else \
	    echo "FAIL qos $$test seed $$seed (see $$log)"; status=1; \
	  fi; \
	done; \
	exit $$status
