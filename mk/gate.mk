# GATE-LEVEL CHECKS
# The synthesized netlist of make synth, reset from X in Icarus (gate-reset) and one link test
# on two netlist instances (gate-link). Outside test, run by make pnr after make synth.
SYN_BUILD    ?= $(BUILD)/syn
GATE_BUILD   := $(BUILD)/gate
GATE_NETLIST ?= $(SYN_BUILD)/$(TOP)/results/ihp-sg13g2/yonne_slc/$(TOP)/1_2_yosys.v
GATE_CYCLES  ?= 20000
GATE_TEST    ?= two_lane_traffic
GATE_SEED    ?= 23
GATE_TIMEOUT ?= 1200

STDCELL_MODELS := $(STDCELL_DIR)/verilog/sg13g2_stdcell.v $(STDCELL_DIR)/verilog/sg13g2_udp.v
GATE_ICARUS    := $(IVERILOG) -g2005 -s tb_gate_reset
GATE_RTL_FILES := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' $(RTL_F))
GATE_TB_FILES  := $(wildcard dv/tb/*.cpp dv/tb/*.h)

.PHONY: gate-reset gate-reset-rtl gate-link

$(GATE_NETLIST):
	@echo "no synthesized netlist at $@; run make synth first or set GATE_NETLIST"; exit 1

# RESET FROM X
# The bench runs on the RTL first, with its behavioural RAM and clock gate wrappers, as a
# check of the bench itself. The cell models are read without their specify blocks.
gate-reset-rtl: dv/gate/tb_gate_reset.v
	@mkdir -p $(GATE_BUILD)/reset
	$(GATE_ICARUS) -o $(GATE_BUILD)/reset/rtl.vvp -Irtl -Irtl/lib -f $(LIB_F) $(GATE_RTL_FILES) $< \
	  > $(GATE_BUILD)/reset/rtl_compile.log 2>&1 || { tail -30 $(GATE_BUILD)/reset/rtl_compile.log; exit 1; }
	$(VVP) -n $(GATE_BUILD)/reset/rtl.vvp +check_cycles=$(GATE_CYCLES) | tee $(GATE_BUILD)/reset/rtl.log
	@grep -q '^PASS gate-reset' $(GATE_BUILD)/reset/rtl.log

gate-reset: gate-reset-rtl dv/gate/tb_gate_reset.v $(GATE_NETLIST) | pdk-check
	@mkdir -p $(GATE_BUILD)/reset
	$(GATE_ICARUS) -gno-specify -DFUNCTIONAL -o $(GATE_BUILD)/reset/netlist.vvp dv/gate/tb_gate_reset.v $(GATE_NETLIST) \
	  $(addprefix -l ,$(STDCELL_MODELS)) -y $(SRAM_DIR)/verilog $(addprefix -l ,$(SRAM_CORES)) \
	  > $(GATE_BUILD)/reset/netlist_compile.log 2>&1 || { tail -30 $(GATE_BUILD)/reset/netlist_compile.log; exit 1; }
	$(VVP) -n $(GATE_BUILD)/reset/netlist.vvp +check_cycles=$(GATE_CYCLES) | tee $(GATE_BUILD)/reset/netlist.log
	@grep -q '^PASS gate-reset' $(GATE_BUILD)/reset/netlist.log

# LINK TEST ON THE NETLIST
# Verilator reads the standard cells only as Yosys writes them from the liberty file, and
# Yosys cannot read the statetable of sg13g2_lgcp_1, which dv/gate models instead. Yosys
# also flattens the cells into the netlist, because Verilator had not finished inlining
# every cell instance itself after 20 minutes. The SRAM macros stay instances of their PDK
# models. The SVA and bind files of dv/sva name RTL modules, so only a stand-in for the
# clock gate counters is bound, and the run checks no assertion of the design.
GATE_FLAT := $(GATE_BUILD)/link/$(TOP)_flat.v
GATE_TB   := $(GATE_BUILD)/link/tb_link_gate

GATE_FLATTEN = read_liberty -ignore_miss_func $(STDCELL_LIBERTY); read_verilog dv/gate/sg13g2_lgcp_1.v; proc; \
  read_liberty -lib $(SRAM_LIBERTY); read_verilog $(GATE_NETLIST); hierarchy -check -top $(TOP); flatten; opt_clean;

$(GATE_FLAT): $(GATE_NETLIST) dv/gate/sg13g2_lgcp_1.v | pdk-check
	@mkdir -p $(@D)
	$(YOSYS) -q -l $(GATE_BUILD)/link/flatten.log -p '$(GATE_FLATTEN) write_verilog -noattr $@.tmp' > /dev/null
	mv $@.tmp $@

$(GATE_TB): $(GATE_FLAT) dv/gate/gate_window_stub.sv $(GATE_TB_FILES) mk/gate.mk
	$(VERILATOR) --cc --exe -O2 --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	  --timescale 1ns/1ps -DFUNCTIONAL --top-module $(TOP) $(GATE_FLAT) \
	  $(addprefix -v ,$(SRAM_MODELS) $(SRAM_CORES)) dv/gate/gate_window_stub.sv \
	  -CFLAGS "-O2 -std=c++17" -Mdir $(GATE_BUILD)/link/obj -o tb_link_gate $(filter %.cpp,$(GATE_TB_FILES)) \
	  > $(GATE_BUILD)/link/verilate.log 2>&1 || { tail -30 $(GATE_BUILD)/link/verilate.log; exit 1; }
	+$(call verilated_compile,$(GATE_BUILD)/link/obj,$(TOP),tb_link_gate) > $(GATE_BUILD)/link/compile.log 2>&1 || \
	  { tail -30 $(GATE_BUILD)/link/compile.log; exit 1; }
	cp $(GATE_BUILD)/link/obj/tb_link_gate $@

gate-link: $(GATE_TB)
	timeout $(GATE_TIMEOUT) $(GATE_TB) --test $(GATE_TEST) --seed $(GATE_SEED) | tee $(GATE_BUILD)/link/run.log
