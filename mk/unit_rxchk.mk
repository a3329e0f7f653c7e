# RXCHK UNIT TEST
RXCHK_BUILD ?= build/rxchk
RXCHK_TB := $(RXCHK_BUILD)/tb_rxchk
RXCHK_RTL := rtl/lib/ysl_clock_gate.v rtl/lib/ysl_reset_copy.v $(wildcard rtl/ysl_rxchk*.v)
RXCHK_DV := dv/unit/rxchk/rxchk_tb_pkg.sv dv/unit/rxchk/tb_rxchk.sv dv/sva/ysl_rxchk_sva.sv dv/sva/bind_rxchk.sv
RXCHK_DIRECTED := dr1 ack_nack_beat review stream64 short_frames lost_retry nack_timeout full ack_delay link_reset overflow set_change withdraw \
  damage_edf damage_data damage_ack damage_eop0 damage_eop5 damage_twice damage_crc damage_retry \
  damage_break damage_idle damage_outside
RXCHK_RANDOM := random random_short random_loose random_clean
RXCHK_SEEDS := 1 2 3 4 5

RXCHK_RUNS ?= $(RXCHK_DIRECTED:%=%:1) $(foreach test,$(RXCHK_RANDOM),$(foreach seed,$(RXCHK_SEEDS),$(test):$(seed)))

TEST_TARGETS += test-rxchk
UNIT_SUITES += rxchk:test-rxchk:RXCHK_TB:RXCHK_RUNS

.PHONY: test-rxchk

$(RXCHK_TB): $(RXCHK_RTL) $(RXCHK_DV) rtl/ysl_defs.vh rtl/lib/ysl_crc.vh mk/unit_rxchk.mk
	@mkdir -p $(RXCHK_BUILD)
	$(VERILATOR) --main --exe --timing --assert -O2 -Wno-fatal -Wno-lint -Wno-style \
	  -Irtl -Irtl/lib --top-module tb_rxchk -Mdir $(RXCHK_BUILD)/obj -o tb_rxchk \
	  $(RXCHK_RTL) $(RXCHK_DV) -CFLAGS "-O1"
	+$(call verilated_compile,$(RXCHK_BUILD)/obj,tb_rxchk,tb_rxchk)
	cp $(RXCHK_BUILD)/obj/tb_rxchk $@

# Every run prints one PASS or FAIL line; a run without one counts as a failure.
test-rxchk: $(RXCHK_TB)
	@fail=0; \
	for run in $(RXCHK_RUNS); do \
	  test=$${run%%:*}; seed=$${run##*:}; \
	  line=$$(timeout 300 $(RXCHK_TB) +test=$$test +seed=$$seed 2>&1 | grep -E '^(PASS|FAIL) ' | tail -1); \
	  if [ -z "$$line" ]; then line="FAIL rxchk $$test seed $$seed (no result)"; fi; \
	  echo "$$line"; \
	  case "$$line" in PASS*) ;; *) fail=1 ;; esac; \
	done; \
	if [ $$fail -ne 0 ]; then echo "FAIL test-rxchk"; exit 1; fi; \
	echo "PASS test-rxchk"
