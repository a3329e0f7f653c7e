# LINK TESTBENCH
VERILATOR ?= verilator
DV_BUILD ?= build/dv
DV_JOBS ?= $(JOBS)
DV_TIMEOUT ?= 300
DV_SVA_FILES ?= $(wildcard dv/sva/*.sv)
DV_VFLAGS ?=
DV_TB_SOURCES := $(wildcard dv/tb/*.cpp)
DV_TB_HEADERS := $(wildcard dv/tb/*.h)
DV_RTL_SOURCES := $(wildcard rtl/*.v rtl/*.vh rtl/*.f rtl/lib/*.v rtl/lib/*.f)
DV_RESULTS := $(DV_BUILD)/results

TB_LINK := $(DV_BUILD)/tb_link

TEST_TARGETS += test-link

.PHONY: test-link tb-link link-runs

tb-link: $(TB_LINK)

# Random initial state needs --x-initial unique here and +verilator+rand+reset+2 at run time,
# which the testbench sets itself. The C++ compile is a sub-make, so it takes its jobs from the
# make that runs this rule.
$(TB_LINK): $(DV_TB_SOURCES) $(DV_TB_HEADERS) $(DV_RTL_SOURCES) $(DV_SVA_FILES) rtl/ysl.f mk/test.mk
	@mkdir -p $(DV_BUILD)
	$(VERILATOR) --cc --exe -O2 --assert \
	  --x-assign unique --x-initial unique -Wno-fatal \
	  --top-module ysl_top -f rtl/ysl.f $(DV_SVA_FILES) $(DV_VFLAGS) \
	  -CFLAGS "-O2 -std=c++17" -Mdir $(DV_BUILD)/obj -o tb_link $(DV_TB_SOURCES)
	+$(call verilated_compile,$(DV_BUILD)/obj,ysl_top,tb_link) > $(DV_BUILD)/compile.log 2>&1 || \
	  { tail -30 $(DV_BUILD)/compile.log; exit 1; }
	cp $(DV_BUILD)/obj/tb_link $@

# LINK RUNS
# Each line of the test list is a target of its own, so make runs them next to
# the other tests within its job limit. The runs listed in dv/tb/test_seconds.txt
# start longest first, and runs missing from it start before them.
DV_LIST := $(shell sed -e 's/\#.*//' dv/tb/tests.list | awk 'NF >= 2 { print $$1 "@" $$2 }')
DV_SECONDS := $(shell test -f dv/tb/test_seconds.txt && sed -e 's/\#.*//' dv/tb/test_seconds.txt | sort -k2,2nr | awk 'NF >= 2 { print $$1 }')
DV_ORDER := $(filter-out $(DV_SECONDS),$(DV_LIST)) $(filter $(DV_LIST),$(DV_SECONDS))

link-runs: $(DV_ORDER:%=$(DV_RESULTS)/%.rc)

$(DV_RESULTS)/%.rc: $(TB_LINK) FORCE
	@mkdir -p $(DV_RESULTS)
	@name='$*'; start=$$(date +%s); \
	  timeout $(DV_TIMEOUT) $(TB_LINK) --test "$${name%@*}" --seed "$${name##*@}" > $(DV_RESULTS)/$*.log 2>&1; \
	  echo $$? > $@; echo "$* $$(( $$(date +%s) - start ))" > $(DV_RESULTS)/$*.seconds

test-link: link-runs
	@sh dv/tb/run_tests.sh $(TB_LINK) dv/tb/tests.list dv/tb/known_issues.txt $(DV_RESULTS) 0 $(DV_TIMEOUT)

# Rewrites dv/tb/test_seconds.txt from the runs of the last test-link
link-seconds:
	@{ echo "# Wall-clock seconds of each link run, written by make link-seconds from the last make test-link."; \
	   echo "# Only the order in which the runs start depends on it."; \
	   cat $(DV_RESULTS)/*.seconds | sort -k2,2nr; } > dv/tb/test_seconds.txt

.PHONY: FORCE link-seconds
FORCE:
