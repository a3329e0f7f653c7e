# COVERAGE
# Line, branch, toggle and cover-point coverage of the RTL over the link tests,
# from a build of the link testbench with Verilator coverage. Slow-path code is
# compiled without optimization, because one generated file of coverage set-up
# takes most of an hour at -O2.
VERILATOR_COVERAGE ?= verilator_coverage
COV_MIN     ?= 90
COV_TIMEOUT ?= 600
COV_FLAGS   ?= --coverage-line --coverage-user

# Toggle coverage runs the link tests about six times slower, so CI leaves it
# out. make coverage COV_TOGGLE=1 adds it, in a build folder of its own.
COV_TOGGLE  ?= 0
ifeq ($(COV_TOGGLE),1)
COV_BUILD   ?= $(BUILD)/cov_toggle
COV_FLAGS   += --coverage-toggle
else
COV_BUILD   ?= $(BUILD)/cov
endif
COV_RESULTS := $(COV_BUILD)/runs
TB_COV      := $(COV_BUILD)/tb_link

# RUN LIST
# The runs of dv/tb/tests.list less two groups, to keep the coverage build and
# runs near ten minutes of CI on eight cores. A run here takes three to five
# times the CPU time it takes in make test-link.
# - COV_LONG: saturated throughput, power and QoS-share measurements and seeds
#   2 to 10 of stress_random, each hundreds of thousands of cycles of logic
#   that shorter runs reach. They were not measured for coverage.
# - COV_NO_GAIN: runs of 10 s or more in dv/tb/test_seconds.txt that added no
#   line, branch or cover point to the runs kept, in a make coverage over every
#   other run of the list. A change to the RTL or the tests can make one of
#   them count again, so the list is checked when the figures move.
COV_LONG ?= four_lanes_ppm@66 low_load_power@25 qos_shares@19 qos_priority_shares@87 \
  counter_saturation@84 error_delay_heavy@53 \
  $(foreach seed,2 3 4 5 6 7 8 9 10,stress_random@$(seed))
COV_NO_GAIN ?= all_channels_both_ways@1 all_channels_both_ways@2 broadcast_sink_stalled@1 \
  channel_sink_stalled@1 clock_offsets@6 data_into_fill_light@63 data_into_fill_light@74 \
  dense_word_errors@13 error_delay@52 far_case2_ack_in_replayed_frame@51 \
  far_case3_ack_at_frame_end@52 fill_corrupt_light@61 fill_corrupt_light@72 \
  fill_corrupt_saturated@62 fill_corrupt_saturated@73 four_lanes_3g125@65 \
  lane_cut_one_way@14 lane_errors_failover@77 lane_rx_reset_b@11 \
  lane_tx_reset_a@10 lane_tx_reset_b@26 link_idle_power@54 link_reset_after_tlast@73 \
  link_reset_after_up@82 link_reset_register@18 link_reset_software@72 link_reset_sweep_a@1 \
  link_reset_sweep_a@2 link_reset_sweep_a@3 link_reset_sweep_b@1 link_reset_sweep_b@2 \
  link_reset_sweep_b@3 link_reset_sweep_both@1 link_reset_sweep_both@2 link_reset_sweep_both@3 \
  link_reset_wake_timeout@76 long_round_trip_two_lanes@60 qos_grant_across_replay@1 \
  qos_schedule@20 skew_edge@67 skew_edge_four_lanes@76 throughput_one_lane@16 \
  throughput_two_lanes@11 throughput_two_lanes@21 throughput_two_lanes@31 throughput_two_lanes@5 \
  throughput_two_lanes@7 two_lane_loss@24 word_errors@12 word_errors_two_lanes@22
COV_ALL     := $(shell sed -e 's/\#.*//' dv/tb/tests.list | awk 'NF >= 2 { print $$1 "@" $$2 }')
COV_LIST    := $(filter-out $(COV_LONG) $(COV_NO_GAIN),$(COV_ALL))

# Runs start longest first, as in make test-link.
COV_SECONDS := $(shell test -f dv/tb/test_seconds.txt && sed -e 's/\#.*//' dv/tb/test_seconds.txt | sort -k2,2nr | awk 'NF >= 2 { print $$1 }')
COV_ORDER   := $(filter-out $(COV_SECONDS),$(COV_LIST)) $(filter $(COV_LIST),$(COV_SECONDS))

.PHONY: coverage coverage-runs

# The source lists and the unit run lists are set in fragments that come later.
.SECONDEXPANSION:
$(TB_COV): $$(DV_TB_SOURCES) $$(DV_TB_HEADERS) $$(DV_RTL_SOURCES) $$(DV_SVA_FILES) rtl/ysl.f mk/coverage.mk
	@mkdir -p $(COV_BUILD)
	$(VERILATOR) --cc --exe --assert $(COV_FLAGS) \
	  --output-split 20000 --output-split-cfuncs 2000 \
	  --x-assign unique --x-initial unique -Wno-fatal \
	  --top-module ysl_top -f rtl/ysl.f $(DV_SVA_FILES) \
	  -CFLAGS "-std=c++17" -Mdir $(COV_BUILD)/obj -o tb_link $(DV_TB_SOURCES) > $(COV_BUILD)/verilate.log 2>&1 || \
	  { tail -30 $(COV_BUILD)/verilate.log; exit 1; }
	+$(call verilated_compile,$(COV_BUILD)/obj,ysl_top,tb_link OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2) \
	  > $(COV_BUILD)/compile.log 2>&1 || { tail -30 $(COV_BUILD)/compile.log; exit 1; }
	cp $(COV_BUILD)/obj/tb_link $@

# A run that fails still counts its coverage, because make test judges the
# runs. A run that writes no coverage data (a crash or a time-out) fails.
$(COV_RESULTS)/%.dat: $(TB_COV)
	@mkdir -p $(COV_RESULTS)
	@name='$*'; rm -f $@; start=$$(date +%s); \
	  YSL_COVERAGE_FILE=$@ timeout $(COV_TIMEOUT) $(TB_COV) --test "$${name%@*}" --seed "$${name##*@}" \
	    > $(COV_RESULTS)/$*.log 2>&1; status=$$?; \
	  echo "$* $$(( $$(date +%s) - start ))" > $(COV_RESULTS)/$*.seconds; \
	  test -s $@ || { echo "FAIL coverage run $* wrote no coverage data, exit code $$status (log $(COV_RESULTS)/$*.log)"; exit 1; }

coverage-runs: $(COV_ORDER:%=$(COV_RESULTS)/%.dat)

# UNIT TESTBENCHES
# The retry, rxchk and vcbuf testbenches have a Verilator main, so their own
# rules build them again here with the coverage flags added, and each run
# writes its data with +verilator+coverage+file+. The qos, mgmt and txfrm
# testbenches are C++ programs that write no coverage data, and the lane and
# bond testbenches are left out for their build time.
COV_UNIT_BUILD := $(COV_BUILD)/unit
COV_UNIT_DAT = $(foreach run,$(RETRY_TESTS),$(COV_RESULTS)/unit/retry@$(run).dat) \
  $(foreach run,$(RXCHK_RUNS),$(COV_RESULTS)/unit/rxchk@$(run).dat) \
  $(foreach run,$(VCBUF_TESTS),$(COV_RESULTS)/unit/vcbuf@$(run).dat)

# The sub-make builds with the unit rules alone, so this rule is left out there.
ifneq ($(COV_UNIT_MAKE),1)
$(COV_UNIT_BUILD)/retry/tb_retry $(COV_UNIT_BUILD)/rxchk/tb_rxchk $(COV_UNIT_BUILD)/vcbuf/tb_vcbuf: FORCE
	@mkdir -p $(@D)
	+$(MAKE) --no-print-directory COV_UNIT_MAKE=1 VERILATOR="$(VERILATOR) $(COV_FLAGS)" \
	  RETRY_BUILD=$(COV_UNIT_BUILD)/retry RXCHK_BUILD=$(COV_UNIT_BUILD)/rxchk VCBUF_BUILD=$(COV_UNIT_BUILD)/vcbuf \
	  $@ > $@.build.log 2>&1 || { tail -30 $@.build.log; exit 1; }
endif

$(COV_RESULTS)/unit/%.dat: $$(COV_UNIT_BUILD)/$$(firstword $$(subst @, ,$$*))/tb_$$(firstword $$(subst @, ,$$*))
	@mkdir -p $(@D)
	@run='$*'; unit=$${run%%@*}; entry=$${run#*@}; test=$${entry%%:*}; seed=$${entry##*:}; rm -f $@; \
	  timeout $(COV_TIMEOUT) $< +test=$$test +seed=$$seed +verilator+rand+reset+2 +verilator+coverage+file+$@ \
	    > $(@:.dat=.log) 2>&1; status=$$?; \
	  test -s $@ || { echo "FAIL coverage run $$unit $$test seed $$seed wrote no coverage data, exit code $$status (log $(@:.dat=.log))"; exit 1; }

coverage: coverage-runs $$(COV_UNIT_DAT)
	$(VERILATOR_COVERAGE) --write $(COV_BUILD)/merged.dat $(COV_LIST:%=$(COV_RESULTS)/%.dat) $(COV_UNIT_DAT) \
	  > $(COV_BUILD)/merge.log 2>&1 || { cat $(COV_BUILD)/merge.log; exit 1; }
	$(PYTHON) dv/cov/report.py $(COV_BUILD)/merged.dat --min $(COV_MIN) --missed $(COV_BUILD)/missed.txt \
	  --exclusions dv/cov/exclusions.tsv --covers dv/cov/cover_points.txt --known dv/cov/known_misses.txt
