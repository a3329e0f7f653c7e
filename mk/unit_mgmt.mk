# MANAGEMENT UNIT TEST
VERILATOR ?= verilator
MGMT_BUILD ?= build/mgmt
MGMT_TESTS ?= reset_values:1 first_write:1 read_write:1 read_write:2 read_only:1 unmapped:1 \
  counters:1 counters:2 saturate:1 lane_counters:1 irq:1 irq:2 esc_soft:1 esc_nack:1 esc_retry:1 \
  esc_flow:1 esc_other:1 power_hold:1 power_limits:1 core_reset:1 reset_access:1
MGMT_RTL := rtl/ysl_mgmt.v rtl/ysl_mgmt_link.v rtl/lib/ysl_clock_gate.v rtl/lib/ysl_reset_copy.v rtl/ysl_defs.vh
MGMT_SVA := dv/sva/ysl_mgmt_sva.sv dv/sva/bind_mgmt.sv
TB_MGMT := $(MGMT_BUILD)/tb_mgmt

TEST_TARGETS += test-mgmt
UNIT_SUITES += mgmt:test-mgmt:TB_MGMT:MGMT_TESTS

.PHONY: test-mgmt

$(TB_MGMT): dv/unit/mgmt/tb_mgmt.cpp include/ysl_regs.h $(MGMT_RTL) $(MGMT_SVA) mk/unit_mgmt.mk
	@mkdir -p $(MGMT_BUILD)
	$(VERILATOR) --cc --exe -O2 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal --top-module ysl_mgmt +incdir+rtl $(filter %.v,$(MGMT_RTL)) $(MGMT_SVA) \
	  -CFLAGS "-O2 -std=c++17 -I$(CURDIR)/include" -Mdir $(MGMT_BUILD)/obj -o tb_mgmt dv/unit/mgmt/tb_mgmt.cpp
	+$(call verilated_compile,$(MGMT_BUILD)/obj,ysl_mgmt,tb_mgmt)
	cp $(MGMT_BUILD)/obj/tb_mgmt $@

test-mgmt: $(TB_MGMT)
	@status=0; \
	for entry in $(MGMT_TESTS); do \
	  test=$${entry%%:*}; seed=$${entry##*:}; \
	  log=$(MGMT_BUILD)/$$test.$$seed.log; \
	  if timeout 300 $(TB_MGMT) +test=$$test +seed=$$seed > $$log 2>&1 \
	     && grep -q "^PASS mgmt $$test seed $$seed" $$log; then \
	    echo "PASS mgmt $$test seed $$seed"; \
	  else \
	    echo "FAIL mgmt $$test seed $$seed (see $$log)"; status=1; \
	  fi; \
	done; \
	exit $$status
