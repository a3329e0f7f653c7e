# LINK TESTBENCH
VERILATOR ?= verilator
DV_BUILD ?= build/dv
DV_JOBS ?= 2
DV_TIMEOUT ?= 300
DV_SVA_FILES ?= $(wildcard dv/sva/*.sv)
DV_VFLAGS ?=
DV_TB_SOURCES := $(wildcard dv/tb/*.cpp)
DV_TB_HEADERS := $(wildcard dv/tb/*.h)
DV_RTL_SOURCES := $(wildcard rtl/*.v rtl/*.vh rtl/*.f rtl/lib/*.v rtl/lib/*.f)

TB_LINK := $(DV_BUILD)/tb_link

TEST_TARGETS += test-link

.PHONY: test-link tb-link

tb-link: $(TB_LINK)

# Random initial state needs --x-initial unique here and +verilator+rand+reset+2 at run time,
# which the testbench sets itself.
$(TB_LINK): $(DV_TB_SOURCES) $(DV_TB_HEADERS) $(DV_RTL_SOURCES) $(DV_SVA_FILES) rtl/ysl.f mk/test.mk
	@mkdir -p $(DV_BUILD)
	$(VERILATOR) --cc --exe --build -O2 --assert -j $(DV_JOBS) \
	  --x-assign unique --x-initial unique -Wno-fatal \
	  --top-module ysl_top -f rtl/ysl.f $(DV_SVA_FILES) $(DV_VFLAGS) \
	  -CFLAGS "-O2 -std=c++17" -Mdir $(DV_BUILD)/obj -o tb_link $(DV_TB_SOURCES)
	cp $(DV_BUILD)/obj/tb_link $@

test-link: $(TB_LINK)
	@sh dv/tb/run_tests.sh $(TB_LINK) dv/tb/tests.list dv/tb/known_issues.txt $(DV_BUILD)/results $(DV_JOBS) $(DV_TIMEOUT)
