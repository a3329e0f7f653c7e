# Yonne-SLC build and check targets. Fragments in mk/ add their tests to
# TEST_TARGETS.

# Recipes pipe simulator output through filters, so a pipe fails when
# any command in it fails.
SHELL       := /bin/bash
.SHELLFLAGS := -o pipefail -c

# TOOLS
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
IVERILOG  ?= iverilog
VVP       ?= vvp
PYTHON    ?= python3

# JOBS
# Every build and test shares the jobs of the make that runs it (make -jN). A
# Verilator C++ compile is a sub-make for that reason. Without -j on the
# command line, a sub-make takes JOBS jobs of its own.
JOBS ?= 3
SUBMAKE_JOBS = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j$(JOBS))

# C++ compile of a Verilated model: $(call verilated_compile,obj folder,top module,executable)
verilated_compile = $(MAKE) $(SUBMAKE_JOBS) --no-print-directory -C $(1) -f V$(2).mk $(3)

# DESIGN
BUILD     ?= build
TOP       := ysl_top
RTL_F     := rtl/ysl.f
LIB_F     := rtl/lib/lib.f
LIB_SIZES := dv/unit/lib/ysl_lib_sizes.v
WAIVERS   := dv/lint/waivers.vlt

# PDK
# The synthesis build maps RAMs to the SRAM macros and clock gates to
# sg13g2_lgcp_1. It is checked against the PDK where it lies.
SRAM_DIR       = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
STDCELL_DIR    = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
SRAM_MODELS    = $(wildcard $(SRAM_DIR)/verilog/RM_IHPSG13_*_bm_bist.v)
SRAM_CORES     = $(SRAM_DIR)/verilog/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v \
                 $(SRAM_DIR)/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v
SRAM_LIBERTY   = $(wildcard $(SRAM_DIR)/lib/RM_IHPSG13_*_bm_bist_typ_1p20V_25C.lib)
STDCELL_LIBERTY = $(STDCELL_DIR)/lib/sg13g2_stdcell_typ_1p20V_25C.lib
SYNTH_DEFINES  := -DYSL_SYNTH_MACROS -DYSL_SYNTH_CELLS

TEST_TARGETS :=

-include $(wildcard mk/*.mk)

.PHONY: all lint elab test clean pdk-check
.PHONY: lint-verilator lint-slang lint-macros elab-rtl elab-synth elab-gates elab-boundary gate-table gate-netlist

all: lint elab test

# LINT
lint: lint-verilator lint-slang lint-macros

lint-verilator:
	$(VERILATOR) --lint-only -Wall $(WAIVERS) -f $(RTL_F) --top-module $(TOP)
	$(VERILATOR) --lint-only -Wall $(WAIVERS) -f $(LIB_F) -Irtl $(LIB_SIZES) --top-module ysl_lib_sizes

lint-slang:
	$(SLANG) -q -f $(RTL_F) --top $(TOP)
	$(SLANG) -q -f $(LIB_F) -Irtl $(LIB_SIZES) --top ysl_lib_sizes

# Verilator cannot read the standard-cell models, so the clock gate cell of
# the synthesis build is checked by elab-synth against the liberty file.
lint-macros: pdk-check
	$(VERILATOR) --lint-only -Wall -Wno-SPECIFYIGN --timescale 1ns/1ps -DYSL_SYNTH_MACROS -DFUNCTIONAL \
	  dv/lint/pdk.vlt $(WAIVERS) -f $(RTL_F) --top-module $(TOP) \
	  $(addprefix -v ,$(SRAM_MODELS) $(SRAM_CORES))
	$(VERILATOR) --lint-only -Wall -Wno-SPECIFYIGN --timescale 1ns/1ps -DYSL_SYNTH_MACROS -DFUNCTIONAL \
	  dv/lint/pdk.vlt $(WAIVERS) -f $(LIB_F) -Irtl $(LIB_SIZES) --top-module ysl_lib_sizes \
	  $(addprefix -v ,$(SRAM_MODELS) $(SRAM_CORES))

# ELABORATION
elab: elab-rtl elab-synth elab-gates elab-boundary

elab-rtl:
	@mkdir -p $(BUILD)/elab
	ELAB_TOP=$(TOP) ELAB_ARGS="-f $(RTL_F)" \
	  $(YOSYS) -q -l $(BUILD)/elab/rtl.log -c syn/elab.tcl || \
	  { grep -A30 '^Unintended latches' $(BUILD)/elab/rtl.log; exit 1; }
	ELAB_TOP=ysl_lib_sizes ELAB_ARGS="-f $(LIB_F) -Irtl $(LIB_SIZES)" \
	  $(YOSYS) -q -l $(BUILD)/elab/lib.log -c syn/elab.tcl || \
	  { grep -A30 '^Unintended latches' $(BUILD)/elab/lib.log; exit 1; }

elab-synth: pdk-check
	@mkdir -p $(BUILD)/elab
	ELAB_TOP=$(TOP) ELAB_ARGS="$(SYNTH_DEFINES) -f $(RTL_F)" \
	  ELAB_LIBERTY="$(SRAM_LIBERTY) $(STDCELL_LIBERTY)" \
	  $(YOSYS) -q -l $(BUILD)/elab/synth.log -c syn/elab.tcl || \
	  { grep -A30 '^Unintended latches' $(BUILD)/elab/synth.log; exit 1; }
	ELAB_TOP=ysl_lib_sizes ELAB_ARGS="$(SYNTH_DEFINES) -f $(LIB_F) -Irtl $(LIB_SIZES)" \
	  ELAB_LIBERTY="$(SRAM_LIBERTY) $(STDCELL_LIBERTY)" \
	  $(YOSYS) -q -l $(BUILD)/elab/synth_lib.log -c syn/elab.tcl || \
	  { grep -A30 '^Unintended latches' $(BUILD)/elab/synth_lib.log; exit 1; }

# UNIT BOUNDARIES
# elab-boundary fails on any output of a unit or of ysl_top that is not a
# flop output or a constant and is not listed in syn/boundary_exceptions.tsv.
BOUNDARY_UNITS := ysl_vcbuf ysl_qos ysl_txfrm ysl_retry ysl_rxchk ysl_bond ysl_lane ysl_mgmt ysl_top
BOUNDARY_JSON  := $(BOUNDARY_UNITS:%=$(BUILD)/elab/boundary/%.json)
RTL_SOURCES    := $(wildcard rtl/*.v rtl/*.vh rtl/lib/*.v rtl/lib/*.vh) $(RTL_F) $(LIB_F)

elab-boundary: $(BOUNDARY_JSON)
	$(PYTHON) syn/boundary.py --exceptions syn/boundary_exceptions.tsv $^

$(BUILD)/elab/boundary/%.json: $(RTL_SOURCES) syn/boundary.tcl | pdk-check
	@mkdir -p $(@D)
	BOUNDARY_TOP=$* BOUNDARY_JSON=$@.tmp ELAB_ARGS="$(SYNTH_DEFINES) -f $(RTL_F)" \
	  ELAB_LIBERTY="$(SRAM_LIBERTY) $(STDCELL_LIBERTY)" \
	  $(YOSYS) -q -l $(BUILD)/elab/boundary/$*.log -c syn/boundary.tcl
	mv $@.tmp $@

# CLOCK GATE FLOP COUNTS
# elab-gates fails when a gate's FLOPS differs from the flops on its gated
# clock, or when dv/tb/gate_flops.h is out of date. The count is taken on the
# synthesis build, so the large RAMs are SRAM macros and hold no flops.
GATE_JSON := $(BUILD)/elab/gates.json

gate-netlist: pdk-check
	@mkdir -p $(BUILD)/elab
	ELAB_TOP=$(TOP) ELAB_ARGS="-DYSL_SYNTH_MACROS -f $(RTL_F)" ELAB_LIBERTY="$(SRAM_LIBERTY)" \
	  GATE_JSON=$(GATE_JSON) $(YOSYS) -q -l $(BUILD)/elab/gates.log -c syn/gate_count.tcl

elab-gates: gate-netlist
	$(PYTHON) syn/gate_count.py $(GATE_JSON) --report $(BUILD)/elab/gates.txt

gate-table: gate-netlist
	$(PYTHON) syn/gate_count.py $(GATE_JSON) --report $(BUILD)/elab/gates.txt --write

pdk-check:
	@test -n "$(PDK_ROOT)" -a -d "$(SRAM_DIR)/verilog" -a -f "$(STDCELL_LIBERTY)" || \
	  { echo "PDK_ROOT must name the folder that holds ihp-sg13g2"; exit 1; }

# TESTS
# The link tests go first under make -j, because their build and runs are the
# longest chain.
test: $(filter test-link,$(TEST_TARGETS)) $(filter-out test-link,$(TEST_TARGETS))

clean:
	rm -rf $(BUILD)
