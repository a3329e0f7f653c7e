# COVERAGE
# Line and branch coverage of the RTL over the link tests, from a build of the
# link testbench with Verilator coverage. Slow-path code is compiled without
# optimization, because one generated file of coverage set-up takes most of an
# hour at -O2.
VERILATOR_COVERAGE ?= verilator_coverage
COV_BUILD   ?= $(BUILD)/cov
COV_RESULTS := $(COV_BUILD)/runs
COV_MIN     ?= 90
TB_COV      := $(COV_BUILD)/tb_link
COV_LIST    := $(shell sed -e 's/\#.*//' dv/tb/tests.list | awk 'NF >= 2 { print $$1 "@" $$2 }')

.PHONY: coverage coverage-runs

$(TB_COV): $(DV_TB_SOURCES) $(DV_TB_HEADERS) $(DV_RTL_SOURCES) $(DV_SVA_FILES) rtl/ysl.f mk/coverage.mk
	@mkdir -p $(COV_BUILD)
	$(VERILATOR) --cc --exe --assert --coverage-line --coverage-user \
	  --output-split 20000 --output-split-cfuncs 2000 \
	  --x-assign unique --x-initial unique -Wno-fatal \
	  --top-module ysl_top -f rtl/ysl.f $(DV_SVA_FILES) \
	  -CFLAGS "-std=c++17" -Mdir $(COV_BUILD)/obj -o tb_link $(DV_TB_SOURCES) > $(COV_BUILD)/verilate.log 2>&1 || \
	  { tail -30 $(COV_BUILD)/verilate.log; exit 1; }
	+$(call verilated_compile,$(COV_BUILD)/obj,ysl_top,tb_link OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2) \
	  > $(COV_BUILD)/compile.log 2>&1 || { tail -30 $(COV_BUILD)/compile.log; exit 1; }
	cp $(COV_BUILD)/obj/tb_link $@

# A run that fails still counts its coverage; make test judges the runs.
$(COV_RESULTS)/%.dat: $(TB_COV)
	@mkdir -p $(COV_RESULTS)
	@name='$*'; rm -f $@; \
	  YSL_COVERAGE_FILE=$@ timeout $(DV_TIMEOUT) $(TB_COV) --test "$${name%@*}" --seed "$${name##*@}" \
	    > $(COV_RESULTS)/$*.log 2>&1; \
	  test -s $@ || { echo "FAIL coverage run $* wrote no coverage data (see $(COV_RESULTS)/$*.log)"; exit 1; }

coverage-runs: $(COV_LIST:%=$(COV_RESULTS)/%.dat)

coverage: coverage-runs
	$(VERILATOR_COVERAGE) --write $(COV_BUILD)/merged.dat $(COV_LIST:%=$(COV_RESULTS)/%.dat) > $(COV_BUILD)/merge.log 2>&1 || \
	  { cat $(COV_BUILD)/merge.log; exit 1; }
	$(PYTHON) dv/cov/report.py $(COV_BUILD)/merged.dat --min $(COV_MIN) \
	  --exclusions dv/cov/exclusions.tsv --covers dv/cov/cover_points.txt
