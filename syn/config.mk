# A unit name in YSL_TOP synthesizes that unit alone. YSL_ROOT can name
# another source tree, such as a clean export of a commit.
YSL_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
YSL_ROOT ?= $(abspath $(YSL_SYN_DIR)/..)
YSL_TOP  ?= ysl_top

export DESIGN_NAME     = $(YSL_TOP)
export DESIGN_NICKNAME = yonne_slc
export PLATFORM        = ihp-sg13g2
export FLOW_VARIANT    = $(YSL_TOP)

# SOURCES
YSL_FILE_LISTS = $(YSL_ROOT)/rtl/lib/lib.f $(YSL_ROOT)/rtl/ysl.f

export VERILOG_FILES = $(addprefix $(YSL_ROOT)/,$(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' $(YSL_FILE_LISTS)))
export VERILOG_INCLUDE_DIRS = $(YSL_ROOT)/rtl $(YSL_ROOT)/rtl/lib
export VERILOG_DEFINES = -D YSL_SYNTH_MACROS -D YSL_SYNTH_CELLS
export SDC_FILE = $(YSL_ROOT)/syn/constraints.sdc

# SYNTHESIS
# FSM extraction is off because on ysl_top it had not finished after 15
# minutes. Every state register then keeps the encoding written in the RTL.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc -nofsm

# SRAM MACROS
# Every size the RAM wrappers can map to.
YSL_SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
YSL_SRAM_CELLS = \
  RM_IHPSG13_1P_256x8_c3_bm_bist \
  RM_IHPSG13_1P_256x16_c2_bm_bist \
  RM_IHPSG13_1P_256x32_c2_bm_bist \
  RM_IHPSG13_1P_512x8_c3_bm_bist \
  RM_IHPSG13_1P_512x16_c2_bm_bist \
  RM_IHPSG13_1P_512x32_c2_bm_bist \
  RM_IHPSG13_1P_1024x8_c2_bm_bist \
  RM_IHPSG13_1P_1024x16_c2_bm_bist \
  RM_IHPSG13_1P_1024x32_c2_bm_bist \
  RM_IHPSG13_2P_256x8_c2_bm_bist \
  RM_IHPSG13_2P_256x16_c2_bm_bist \
  RM_IHPSG13_2P_256x32_c2_bm_bist \
  RM_IHPSG13_2P_512x8_c2_bm_bist \
  RM_IHPSG13_2P_512x16_c2_bm_bist \
  RM_IHPSG13_2P_512x32_c2_bm_bist \
  RM_IHPSG13_2P_1024x16_c2_bm_bist \
  RM_IHPSG13_2P_1024x32_c2_bm_bist

export ADDITIONAL_LEFS      = $(foreach cell,$(YSL_SRAM_CELLS),$(YSL_SRAM_DIR)/lef/$(cell).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach cell,$(YSL_SRAM_CELLS),$(YSL_SRAM_DIR)/lib/$(cell)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach cell,$(YSL_SRAM_CELLS),$(YSL_SRAM_DIR)/lib/$(cell)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach cell,$(YSL_SRAM_CELLS),$(YSL_SRAM_DIR)/lib/$(cell)_fast_1p32V_m55C.lib)
export ADDITIONAL_GDS       = $(foreach cell,$(YSL_SRAM_CELLS),$(YSL_SRAM_DIR)/gds/$(cell).gds)

# CORNERS
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2

# FLOORPLAN
# The core is sized from the synthesized area, which still counts ABC's
# buf_1 chains (about a sixth of it). After they are removed the real
# utilization is near 43%. Macros are placed by rtl_macro_placer with a halo
# that leaves room for pin access and buffers.
#
# A unit laid out alone by make pnr gets a core at 35% and routability-driven
# placement. At 50% ysl_lane filled 67% of its core once the clock tree and
# the hold buffers were in, and the detailed router left over 14,000 shorts
# and spacing faults on Metal2 and Metal3 after its first pass. ysl_top,
# which make synth does not route, keeps 50%.
ifeq ($(YSL_TOP),ysl_top)
export CORE_UTILIZATION = 50
export GPL_ROUTABILITY_DRIVEN = 0
else
export CORE_UTILIZATION = 35
export GPL_ROUTABILITY_DRIVEN = 1
endif

# The deskew and striping of bond carry far more wire than cells. At 35% its
# global routing used about 60% of Metal2 and Metal3 and overflowed near the
# corner where the lane ports meet, so bond gets a core at 20%.
ifeq ($(YSL_TOP),ysl_bond)
export CORE_UTILIZATION = 20
endif

# vcbuf and bond alone have 1,921 and 1,628 ports. The pin placer put them
# where their logic sits, 1,159 of the vcbuf pins on the bottom edge between
# the SRAM macros there and the bond pins near one corner, and global routing
# failed on congestion at those edges. Their pins are kept four tracks apart,
# so that they spread over more of the die edge.
ifneq ($(filter $(YSL_TOP),ysl_vcbuf ysl_bond),)
export PLACE_PINS_ARGS = -min_distance 4 -min_distance_in_tracks
endif
export CORE_ASPECT_RATIO = 1
export MACRO_PLACE_HALO = 30 30
export PDN_TCL = $(YSL_SYN_DIR)/pdn.tcl

# ABC's buf_1 chains are removed at once. Setup repair on the unplaced
# netlist, the flow's alternative, would work on thousands of failing
# endpoints before any wire is known.
export REMOVE_ABC_BUFFERS = 1

# PLACEMENT AND CLOCK TREE
# Global placement is timing driven, and routability driven for a unit (see
# above). The clock-tree stage runs repair_timing for setup and hold
# (SKIP_CTS_REPAIR_TIMING is left at 0).
export GPL_TIMING_DRIVEN = 1

# repair_design after global placement also buffers the scan enable
# (syn/resize.tcl). Global routing reserves more of the lower layers
# (syn/fastroute.tcl). Setup and hold repair after the clock tree and after
# global routing may insert buffers up to half the instance count
# (syn/repair.tcl).
export PRE_RESIZE_TCL = $(YSL_SYN_DIR)/resize.tcl
export FASTROUTE_TCL = $(YSL_SYN_DIR)/fastroute.tcl
export PRE_CTS_TCL = $(YSL_SYN_DIR)/repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(YSL_SYN_DIR)/repair.tcl

# Global routing of txfrm alone still had an overflow of 59 after the flow's
# 30 rounds of rip-up and reroute. It may take up to 100 rounds, and it still
# stops with an error on any overflow left.
export GLOBAL_ROUTE_ARGS = -congestion_iterations 100 -congestion_report_iter_step 5 -verbose
