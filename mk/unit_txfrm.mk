# TRANSMIT FRAMER UNIT TEST
VERILATOR ?= verilator
TXFRM_BUILD ?= build/txfrm
TXFRM_TESTS ?= random:1 random:2 random:3 saturate:1 saturate_mix:1 controls:1 full:1 dr2:1 dr2:2 cut:1 cut:2 idle:1 idle_slow:1 bound:1 link_reset:1 link_reset:2 core_reset:1
TXFRM_RTL := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' rtl/ysl.f | grep -e '/lib/' -e 'ysl_txfrm') rtl/ysl_defs.vh
TXFRM_SVA := dv/sva/ysl_txfrm_sva.sv dv/sva/bind_txfrm.sv
TB_TXFRM := $(TXFRM_BUILD)/tb_txfrm

TEST_TARGETS += test-txfrm
UNIT_SUITES += txfrm:test-txfrm:TB_TXFRM:TXFRM_TESTS

.PHONY: test-txfrm

$(TB_TXFRM): dv/unit/txfrm/tb_txfrm.cpp $(TXFRM_RTL) $(TXFRM_SVA) rtl/lib/lib.f mk/unit_txfrm.mk
	@mkdir -p $(TXFRM_BUILD)
	$(VERILATOR) --cc --exe -O2 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal --top-module ysl_txfrm +incdir+rtl -f rtl/lib/lib.f \
	  $(filter rtl/ysl_txfrm%.v,$(TXFRM_RTL)) $(TXFRM_SVA) \
	  -CFLAGS "-O2 -std=c++17" -Mdir $(TXFRM_BUILD)/obj -o tb_txfrm dv/unit/txfrm/tb_txfrm.cpp
	+$(call verilated_compile,$(TXFRM_BUILD)/obj,ysl_txfrm,tb_txfrm)
	cp $(TXFRM_BUILD)/obj/tb_txfrm $@

test-txfrm: $(TB_TXFRM)
	@status=0; \
	for entry in $(TXFRM_TESTS); do \
	  test=$${entry%%:*}; seed=$${entry##*:}; \
	  log=$(TXFRM_BUILD)/$$test.$$seed.log; \
	  if timeout 300 $(TB_TXFRM) +test=$$test +seed=$$seed +verilator+rand+reset+2 > $$log 2>&1 \
	     && grep -q "^PASS $$test seed $$seed" $$log; then \
	    echo "PASS txfrm $$test seed $$seed: $$(grep -o 'words/cycle.*' $$log)"; \
	  else \
	    echo "FAIL txfrm $$test seed $$seed (see $$log)"; status=1; \
	  fi; \
	done; \
	exit $$status
