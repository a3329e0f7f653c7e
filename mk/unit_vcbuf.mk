# CHANNEL BUFFER UNIT TEST
VERILATOR ?= verilator
VCBUF_BUILD ?= build/vcbuf
VCBUF_TESTS ?= random:1 random:2 random:3 link_reset:1 link_reset:2 cut_paused:1 cut_paused:2 overrun:1 broadcast:1 broadcast:2 bc_depth:1 core_reset:1 core_reset:2
VCBUF_RTL := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' rtl/ysl.f | grep -e '/lib/' -e 'ysl_vcbuf') rtl/ysl_defs.vh
VCBUF_SVA := dv/sva/ysl_vcbuf_sva.sv dv/sva/bind_vcbuf.sv dv/sva/ysl_vcbuf_txin_sva.sv dv/sva/bind_vcbuf_txin.sv \
  dv/sva/ysl_vcbuf_credit_sva.sv dv/sva/bind_vcbuf_credit.sv
TB_VCBUF := $(VCBUF_BUILD)/tb_vcbuf

TEST_TARGETS += test-vcbuf
UNIT_SUITES += vcbuf:test-vcbuf:TB_VCBUF:VCBUF_TESTS

.PHONY: test-vcbuf

$(TB_VCBUF): dv/unit/vcbuf/tb_vcbuf.sv $(VCBUF_RTL) $(VCBUF_SVA) rtl/lib/lib.f mk/unit_vcbuf.mk
	@mkdir -p $(VCBUF_BUILD)
	$(VERILATOR) --main --exe --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --top-module tb_vcbuf +incdir+rtl -f rtl/lib/lib.f \
	  $(filter rtl/ysl_vcbuf%.v,$(VCBUF_RTL)) $(VCBUF_SVA) dv/unit/vcbuf/tb_vcbuf.sv \
	  -Mdir $(VCBUF_BUILD)/obj -o tb_vcbuf
	+$(call verilated_compile,$(VCBUF_BUILD)/obj,tb_vcbuf,tb_vcbuf)
	cp $(VCBUF_BUILD)/obj/tb_vcbuf $@

test-vcbuf: $(TB_VCBUF)
	@status=0; \
	for entry in $(VCBUF_TESTS); do \
	  test=$${entry%%:*}; seed=$${entry##*:}; \
	  log=$(VCBUF_BUILD)/$$test.$$seed.log; \
	  if timeout 300 $(TB_VCBUF) +test=$$test +seed=$$seed > $$log 2>&1 \
	     && grep -q "^PASS $$test" $$log; then \
	    echo "PASS vcbuf $$test seed $$seed"; \
	  else \
	    echo "FAIL vcbuf $$test seed $$seed (see $$log)"; status=1; \
	  fi; \
	done; \
	exit $$status
