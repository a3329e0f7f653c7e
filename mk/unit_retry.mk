# RETRY UNIT TEST
RETRY_BUILD ?= build/retry
RETRY_TESTS ?= nack_free:1 beat_orders:1 stale:1 nack_replay:1 ack_replay:1 timeout_hold:1 \
  dr2:1 dr2:2 window:1 hold_free:1 replay_rate:1 clean:1 random:1 random:2 random:3 lossy:1 lossy:2 \
  link_reset:1
RETRY_RTL := rtl/ysl_retry_replay.v rtl/ysl_retry.v rtl/ysl_defs.vh
RETRY_SVA := dv/sva/ysl_retry_sva.sv dv/sva/bind_retry.sv dv/sva/ysl_retry_formal_sva.sv
TB_RETRY := $(RETRY_BUILD)/tb_retry

TEST_TARGETS += test-retry
UNIT_SUITES += retry:test-retry:TB_RETRY:RETRY_TESTS

.PHONY: test-retry

$(TB_RETRY): dv/unit/retry/tb_retry.sv $(RETRY_RTL) $(RETRY_SVA) rtl/lib/lib.f mk/unit_retry.mk
	@mkdir -p $(RETRY_BUILD)
	$(VERILATOR) --main --exe --timing -O2 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-WIDTH -Wno-TIMESCALEMOD --top-module tb_retry +incdir+rtl -f rtl/lib/lib.f dv/lint/waivers.vlt \
	  $(filter %.v,$(RETRY_RTL)) $(RETRY_SVA) dv/unit/retry/tb_retry.sv \
	  -CFLAGS "-O2" -Mdir $(RETRY_BUILD)/obj -o tb_retry
	+$(call verilated_compile,$(RETRY_BUILD)/obj,tb_retry,tb_retry)
	cp $(RETRY_BUILD)/obj/tb_retry $@

test-retry: $(TB_RETRY)
	@status=0; \
	for entry in $(RETRY_TESTS); do \
	  test=$${entry%%:*}; seed=$${entry##*:}; \
	  log=$(RETRY_BUILD)/$$test.$$seed.log; \
	  if timeout 300 $(TB_RETRY) +test=$$test +seed=$$seed +verilator+rand+reset+2 > $$log 2>&1 \
	     && grep -q "^PASS retry $$test seed $$seed" $$log; then \
	    echo "PASS retry $$test seed $$seed"; \
	  else \
	    echo "FAIL retry $$test seed $$seed (see $$log)"; status=1; \
	  fi; \
	done; \
	exit $$status
