# LIBRARY UNIT TESTS
LIB_BUILD := $(BUILD)/lib
LIB_SEEDS ?= 1 2 3
LIB_TB_FLAGS := --main --exe --timing -Wno-TIMESCALEMOD -Wno-WIDTH -Wno-ZERODLY $(WAIVERS)
LIB_SOURCES := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' $(LIB_F)) rtl/lib/ysl_crc.vh rtl/ysl_defs.vh
LIB_RAM_TB := dv/unit/lib/tb_ram.v dv/unit/lib/tb_ram_2p_check.v dv/unit/lib/tb_ram_1p_check.v

TEST_TARGETS += test-lib-crc test-lib-ram test-lib-ram-macros test-gate-race test-async-fifo

.PHONY: test-lib-crc test-lib-ram test-lib-ram-macros test-gate-race test-async-fifo

# CRC functions against vectors from an independent Python model
test-lib-crc: $(LIB_SOURCES) dv/unit/lib/tb_crc.v dv/unit/lib/crc_vectors.py
	@mkdir -p $(LIB_BUILD)/crc
	$(PYTHON) dv/unit/lib/crc_vectors.py $(LIB_BUILD)/crc/crc_vectors.hex
	$(VERILATOR) $(LIB_TB_FLAGS) -Irtl -Irtl/lib dv/unit/lib/tb_crc.v --top-module tb_crc \
	  -Mdir $(LIB_BUILD)/crc/obj -o tb_crc > $(LIB_BUILD)/crc/build.log 2>&1 || { tail -30 $(LIB_BUILD)/crc/build.log; exit 1; }
	+$(call verilated_compile,$(LIB_BUILD)/crc/obj,tb_crc,tb_crc) >> $(LIB_BUILD)/crc/build.log 2>&1 || { tail -30 $(LIB_BUILD)/crc/build.log; exit 1; }
	$(LIB_BUILD)/crc/obj/tb_crc +vectors=$(LIB_BUILD)/crc/crc_vectors.hex | grep -v '^- '

# RAM wrappers, flop and macro-model builds, in Verilator and Icarus
test-lib-ram: $(LIB_SOURCES) $(LIB_RAM_TB)
	@mkdir -p $(LIB_BUILD)/ram
	$(VERILATOR) $(LIB_TB_FLAGS) -f $(LIB_F) $(LIB_RAM_TB) --top-module tb_ram \
	  -Mdir $(LIB_BUILD)/ram/obj -o tb_ram > $(LIB_BUILD)/ram/build.log 2>&1 || { tail -30 $(LIB_BUILD)/ram/build.log; exit 1; }
	+$(call verilated_compile,$(LIB_BUILD)/ram/obj,tb_ram,tb_ram) >> $(LIB_BUILD)/ram/build.log 2>&1 || { tail -30 $(LIB_BUILD)/ram/build.log; exit 1; }
	$(LIB_BUILD)/ram/obj/tb_ram | grep -v '^- '
	$(IVERILOG) -g2005 -o $(LIB_BUILD)/ram/tb_ram.vvp -f $(LIB_F) $(LIB_RAM_TB)
	$(VVP) -n $(LIB_BUILD)/ram/tb_ram.vvp | grep -v 'finish called'

# The same test with the SRAM macros of the PDK and their functional models
test-lib-ram-macros: pdk-check $(LIB_SOURCES) $(LIB_RAM_TB)
	@mkdir -p $(LIB_BUILD)/ram
	$(IVERILOG) -g2005 -DYSL_SYNTH_MACROS -DFUNCTIONAL -o $(LIB_BUILD)/ram/tb_ram_macros.vvp \
	  -f $(LIB_F) $(LIB_RAM_TB) -y $(SRAM_DIR)/verilog $(addprefix -l ,$(SRAM_CORES))
	$(VVP) -n $(LIB_BUILD)/ram/tb_ram_macros.vvp | grep -v 'finish called'

# Data from clk to a gated clock and back, in both simulators
test-gate-race: rtl/lib/ysl_clock_gate.v dv/unit/async_fifo/tb_gate_race.v
	@mkdir -p $(LIB_BUILD)/race
	$(VERILATOR) $(LIB_TB_FLAGS) rtl/lib/ysl_clock_gate.v dv/unit/async_fifo/tb_gate_race.v \
	  --top-module tb_gate_race -Mdir $(LIB_BUILD)/race/obj -o tb_gate_race > $(LIB_BUILD)/race/build.log 2>&1 || { tail -30 $(LIB_BUILD)/race/build.log; exit 1; }
	+$(call verilated_compile,$(LIB_BUILD)/race/obj,tb_gate_race,tb_gate_race) >> $(LIB_BUILD)/race/build.log 2>&1 || { tail -30 $(LIB_BUILD)/race/build.log; exit 1; }
	$(LIB_BUILD)/race/obj/tb_gate_race | grep -v '^- '
	$(IVERILOG) -g2005 -o $(LIB_BUILD)/race/tb_gate_race.vvp rtl/lib/ysl_clock_gate.v dv/unit/async_fifo/tb_gate_race.v
	$(VVP) -n $(LIB_BUILD)/race/tb_gate_race.vvp | grep -v 'finish called'

# Async FIFO from random initial state with assertions on, one run per seed
test-async-fifo: $(LIB_SOURCES) dv/unit/async_fifo/tb_async_fifo.sv dv/unit/async_fifo/tb_async_fifo_epoch.sv dv/sva/ysl_async_fifo_sva.sv dv/sva/bind_lib.sv
	@mkdir -p $(LIB_BUILD)/async_fifo
	$(VERILATOR) $(LIB_TB_FLAGS) --assert --x-assign unique --x-initial unique -f $(LIB_F) \
	  dv/sva/ysl_async_fifo_sva.sv dv/sva/bind_lib.sv dv/unit/async_fifo/tb_async_fifo.sv \
	  --top-module tb_async_fifo -Mdir $(LIB_BUILD)/async_fifo/obj -o tb_async_fifo \
	  > $(LIB_BUILD)/async_fifo/build.log 2>&1 || { tail -30 $(LIB_BUILD)/async_fifo/build.log; exit 1; }
	+$(call verilated_compile,$(LIB_BUILD)/async_fifo/obj,tb_async_fifo,tb_async_fifo) \
	  >> $(LIB_BUILD)/async_fifo/build.log 2>&1 || { tail -30 $(LIB_BUILD)/async_fifo/build.log; exit 1; }
	@status=0; for seed in $(LIB_SEEDS); do \
	  echo "async FIFO seed $$seed"; \
	  timeout 120 $(LIB_BUILD)/async_fifo/obj/tb_async_fifo +seed=$$seed \
	    +verilator+rand+reset+2 +verilator+seed+$$seed | grep -v '^- ' || status=1; \
	done; exit $$status
