set clk_period 10.417
set lane_period 12.8

# The same file constrains ysl_top and a unit synthesized alone, so clocks and
# port groups are found by port name and left out where the design has none.

# CLOCKS
set groups {}
if { [llength [get_ports -quiet clk]] } {
  create_clock -name clk -period $clk_period [get_ports clk]
  lappend groups -group [get_clocks clk]
}
if { [llength [get_ports -quiet tx_lane_clk]] } {
  create_clock -name tx_lane_clk -period $lane_period [get_ports tx_lane_clk]
  lappend groups -group [get_clocks tx_lane_clk]
}
set rx_clocks {}
foreach port [get_ports -quiet rx_lane_clk*] {
  set lane 0
  regexp {\[(\d+)\]$} [get_full_name $port] -> lane
  create_clock -name rx_lane_clk$lane -period $lane_period $port
  lappend groups -group [get_clocks rx_lane_clk$lane]
  lappend rx_clocks $lane
}

# Every crossing between these clocks goes through ysl_async_fifo (Gray
# pointers, data held stable until the pointer is seen) or ysl_sync, so no
# path between them is timed.
if { [llength $groups] > 2 } {
  set_clock_groups -asynchronous {*}$groups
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
set in_min 0.2
set out_min -0.2

if { [llength $core_inputs] } {
  set_input_delay -max $core_io_max -clock clk $core_inputs
  set_input_delay -min $in_min -clock clk $core_inputs
}
if { [llength $core_outputs] } {
  set_output_delay -max $core_io_max -clock clk $core_outputs
  set_output_delay -min $out_min -clock clk $core_outputs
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
    set_input_delay -max $lane_io_max -clock rx_lane_clk$lane $rx_inputs($lane)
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
