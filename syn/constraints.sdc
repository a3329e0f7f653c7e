set clk_period 10.417
set lane_period 12.8

# The same file constrains ysl_top and a unit synthesized alone, so clocks and
# port groups are found by port name and left out where the design has none.

# CLOCKS
# The recovered clocks may run up to 100 ppm fast against the nominal lane
# rate, so they are timed at that shortest period.
set rx_period [expr { $lane_period / (1.0 + 100e-6) }]

set clocks {}
if { [llength [get_ports -quiet clk]] } {
  create_clock -name clk -period $clk_period [get_ports clk]
  lappend clocks clk
}
if { [llength [get_ports -quiet tx_lane_clk]] } {
  create_clock -name tx_lane_clk -period $lane_period [get_ports tx_lane_clk]
  lappend clocks tx_lane_clk
}
set rx_clocks {}
set rx_names {}
foreach port [get_ports -quiet rx_lane_clk*] {
  set lane 0
  regexp {\[(\d+)\]$} [get_full_name $port] -> lane
  create_clock -name rx_lane_clk$lane -period $rx_period $port
  lappend clocks rx_lane_clk$lane
  lappend rx_clocks $lane
  lappend rx_names rx_lane_clk$lane
}

# CLOCK CROSSINGS
# The clocks are unrelated, so hold between two of them means nothing. A
# FIFO row is not written again until its read has come back through the
# pointer synchronizer, and a synchronizer flop may take either value.
foreach launch $clocks {
  foreach capture $clocks {
    if { $launch ne $capture } {
      set_false_path -hold -from [get_clocks $launch] -to [get_clocks $capture]
    }
  }
}

# Every setup path between two clocks ends in one of the groups below, each
# bounded on its data path alone. OpenSTA has no -datapath_only, and
# -ignore_clock_latency does the same. A group is expected wherever both of
# its clocks exist, and one that matches no cell there stops the run, so that
# a renamed flop cannot leave a crossing timed against unrelated edges.
proc present { names } {
  foreach name $names {
    if { ![llength [get_clocks -quiet $name]] } {
      return 0
    }
  }
  return 1
}

proc crossing_cells { group pattern } {
  set cells [get_cells -quiet -hierarchical $pattern]
  if { ![llength $cells] } {
    error "clock crossing $group: no cell matches $pattern"
  }
  return $cells
}

# Launch clocks to a synchronizer's first flop
proc bound_sync { group pattern launch capture bound } {
  if { ![present [concat $launch $capture]] } {
    return
  }
  set_max_delay -ignore_clock_latency $bound -from [get_clocks $launch] \
    -to [crossing_cells $group $pattern]
}

# FIFO rows to the capture clock
proc bound_rows { group pattern launch capture bound } {
  if { ![present [concat $launch $capture]] } {
    return
  }
  set_max_delay -ignore_clock_latency $bound -from [crossing_cells $group $pattern] \
    -to [get_clocks $capture]
}

# FIFO rows. A row is written in the cycle its Gray pointer moves, and the
# read side uses it no sooner than three read edges after the pointer is
# first sampled. The bound is two read periods, which leaves one for clock
# skew between the two trees.
if { [llength $rx_names] } {
  bound_rows cc_rows *u_ccfifo.g_bank*.u_fifo.g_row*.data_reg* \
    $rx_names clk [expr { 2 * $clk_period }]
}
bound_rows tx_rows *u_txfifo.g_bank*.u_fifo.g_row*.data_reg* \
  clk tx_lane_clk [expr { 2 * $lane_period }]

# Gray pointers. Bits of consecutive values must not overtake one another,
# so every pointer bit arrives within the shorter of the two periods.
if { [llength $rx_names] } {
  bound_sync cc_write_pointer *u_ccfifo.g_bank*.u_fifo.u_rd_ptr_sync.meta_reg* \
    $rx_names clk [expr { min($clk_period, $rx_period) }]
  bound_sync cc_read_pointer *u_ccfifo.g_bank*.u_fifo.u_wr_ptr_sync.meta_reg* \
    clk $rx_names [expr { min($clk_period, $rx_period) }]
}
bound_sync tx_write_pointer *u_txfifo.g_bank*.u_fifo.u_rd_ptr_sync.meta_reg* \
  clk tx_lane_clk [expr { min($clk_period, $lane_period) }]
bound_sync tx_read_pointer *u_txfifo.g_bank*.u_fifo.u_wr_ptr_sync.meta_reg* \
  tx_lane_clk clk [expr { min($clk_period, $lane_period) }]

# Flush flags. A side zeroes its pointer in the cycle it raises its flag,
# and the flag synchronizer is one stage shorter than the pointer's. Within
# one period of the other side the flag closes that side no later than the
# first bit of the pointer's jump to zero shows.
if { [llength $rx_names] } {
  bound_sync cc_write_flag *u_ccfifo.g_bank*.u_fifo.u_rd_link_sync.meta_reg* \
    $rx_names clk $clk_period
  bound_sync cc_read_flag *u_ccfifo.g_bank*.u_fifo.u_wr_link_sync.meta_reg* \
    clk $rx_names $rx_period
}
bound_sync tx_write_flag *u_txfifo.g_bank*.u_fifo.u_rd_link_sync.meta_reg* \
  clk tx_lane_clk $lane_period
bound_sync tx_read_flag *u_txfifo.g_bank*.u_fifo.u_wr_link_sync.meta_reg* \
  tx_lane_clk clk $clk_period

# TX mode word. The lane TX side takes a new value after two equal samples,
# which rules out a torn value only while every bit of a change lands
# within one lane TX period.
bound_sync tx_mode *u_tx.u_mode_sync.meta_reg* clk tx_lane_clk $lane_period

# Lane status into the core. The error count is Gray coded and follows the
# pointer rule. The other bits are levels, bounded to one core period so
# that bits launched together are seen at most one cycle apart.
if { [llength $rx_names] } {
  bound_sync rx_error_count *u_ctrl.u_err_sync.meta_reg* \
    $rx_names clk [expr { min($clk_period, $rx_period) }]
  bound_sync lane_status *u_ctrl.u_rx_sync.meta_reg* \
    [concat $rx_names tx_lane_clk] clk $clk_period
  bound_sync rx_control *u_rx.u_ctrl_sync.meta_reg* clk $rx_names $rx_period
}

# SCAN MODE
# cg_test_en only forces the clock gates open for scan and is tied low in
# operation, so it is timed as a constant.
if { [llength [get_ports -quiet cg_test_en]] } {
  set_case_analysis 0 [get_ports cg_test_en]
}

# PORT GROUPS
# The lane ports of ysl_top are buses over the four lanes, and those of a
# single ysl_lane are one lane wide, so the lane of a bit is its index over
# the lane width.
proc lane_of { name width } {
  set bit 0
  regexp {\[(\d+)\]$} $name -> bit
  return [expr { $bit / $width }]
}

set core_inputs {}
set phy_status {}
set tx_inputs {}
array set rx_inputs {}
foreach port [all_inputs -no_clocks] {
  set name [get_full_name $port]
  if { [regexp {^cg_test_en$} $name] } {
    continue
  } elseif { [regexp {^phy_(ready|sigdet)} $name] } {
    lappend phy_status $port
  } elseif { [regexp {^tx_lane_rst_n} $name] } {
    lappend tx_inputs $port
  } elseif { [regexp {^rx_lane_rst_n} $name] } {
    lappend rx_inputs([lane_of $name 1]) $port
  } elseif { [regexp {^phy_rx_data} $name] } {
    lappend rx_inputs([lane_of $name 64]) $port
  } elseif { [regexp {^phy_rx_(k|err)} $name] } {
    lappend rx_inputs([lane_of $name 8]) $port
  } else {
    lappend core_inputs $port
  }
}

set core_outputs {}
set tx_outputs {}
foreach port [all_outputs] {
  if { [regexp {^phy_tx_} [get_full_name $port]] } {
    lappend tx_outputs $port
  } else {
    lappend core_outputs $port
  }
}

# PORT BUDGETS
# The chip around the block, or the units around a unit, get 30% of each
# period on the way in and out. Minimum input delay is an outside flop's
# clock to Q, and the negative minimum output delay is an outside flop's
# hold time.
set core_io_max [expr { $clk_period * 0.3 }]
set lane_io_max [expr { $lane_period * 0.3 }]
set rx_io_max [expr { $rx_period * 0.3 }]
set in_min 0.2
set out_min -0.2

# OUTSIDE FLOPS ON THE CORE CLOCK
# The chip balances its tree against the block's insertion delay, so its
# flops at the core-clock ports are clocked with the block's own flops,
# within core_skew either way. Those delays count from the rst_n entry flop
# of ysl_top (in a unit alone, its first clk flop by name). The PHY ports
# keep the clock at the port, where the PHY launches and takes lane data.
set core_skew 0.5
set names {}
if { [llength [get_clocks -quiet clk]] } {
  foreach pin [all_registers -clock clk -clock_pins] {
    lappend names [get_full_name $pin]
  }
}
set names [lsort $names]
if { [llength [get_ports -quiet s_apb_psel]] && [llength [get_ports -quiet phy_rx_data*]] } {
  set core_reference [get_pins -quiet [lsearch -inline -glob $names {rst_n_reg[$/]*}]]
} else {
  set core_reference [get_pins -quiet [lindex $names 0]]
}
if { ([llength $core_inputs] || [llength $core_outputs]) && [llength $core_reference] != 1 } {
  error "port budgets: no single flop on clk to take the outside clock from"
}

if { [llength $core_inputs] } {
  set_input_delay -max [expr { $core_io_max + $core_skew }] -clock clk \
    -reference_pin $core_reference $core_inputs
  set_input_delay -min [expr { $in_min - $core_skew }] -clock clk \
    -reference_pin $core_reference $core_inputs
}
if { [llength $core_outputs] } {
  set_output_delay -max [expr { $core_io_max + $core_skew }] -clock clk \
    -reference_pin $core_reference $core_outputs
  set_output_delay -min [expr { $out_min - $core_skew }] -clock clk \
    -reference_pin $core_reference $core_outputs
}
if { [llength $tx_inputs] } {
  set_input_delay -max $lane_io_max -clock tx_lane_clk $tx_inputs
  set_input_delay -min $in_min -clock tx_lane_clk $tx_inputs
}
if { [llength $tx_outputs] } {
  set_output_delay -max $lane_io_max -clock tx_lane_clk $tx_outputs
  set_output_delay -min $out_min -clock tx_lane_clk $tx_outputs
}
foreach lane $rx_clocks {
  if { [info exists rx_inputs($lane)] } {
    set_input_delay -max $rx_io_max -clock rx_lane_clk$lane $rx_inputs($lane)
    set_input_delay -min $in_min -clock rx_lane_clk$lane $rx_inputs($lane)
  }
}

# PHY STATUS
# phy_ready and phy_sigdet change with no relation to any clock here. Each
# goes straight into the first flop of a ysl_sync (meta_reg), so only that
# path is cut. A budget on clk is still given so that any other load of
# these ports would be timed and seen.
if { [llength $phy_status] } {
  set_input_delay -max $core_io_max -clock clk $phy_status
  set_input_delay -min $in_min -clock clk $phy_status
  set_false_path -from $phy_status -to [get_cells -quiet -hierarchical *u_phy_sync*meta_reg*]
}

# PORT ELECTRICAL
set_driving_cell -lib_cell sg13g2_buf_4 -pin X [all_inputs -no_clocks]
set_load 0.01 [all_outputs]
