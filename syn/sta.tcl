source $::env(SCRIPTS_DIR)/util.tcl
set reports $::env(YSL_STA_REPORTS)
set top $::env(DESIGN_NAME)

proc report_to { file command } {
  sta::redirect_file_begin $file
  set status [catch { uplevel 1 $command } message]
  sta::redirect_file_end
  if { $status } {
    error $message
  }
}

# LIBRARIES AND DESIGN
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_db $::env(RESULTS_DIR)/$::env(YSL_STA_STAGE).odb
read_sdc $::env(SDC_FILE)
source $::env(PLATFORM_DIR)/setRC.tcl

# Wires are estimated from the detailed placement, and clocks are propagated
# through the clock tree built by the flow.
set_propagated_clock [all_clocks]
estimate_parasitics -placement

report_to $reports/check.txt {
  check_setup -verbose
}

# CELLS AND FLOPS
# Flat synthesis keeps the names of flops but gives combinational cells
# generated names, so only flops are counted per unit. A unit synthesized
# alone counts as one unit.
proc unit_of { name } {
  if { $::top ne "ysl_top" } {
    return [string map {ysl_ ""} $::top]
  }
  if { [regexp {^g_lane\\?\[\d+\\?\]\.} $name] } {
    return lane
  }
  if { [regexp {^u_([a-z]+)\.} $name -> unit] } {
    return $unit
  }
  return top
}

set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set cell_count 0
set macro_count 0
set area 0.0
set flops {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macro_count
  } elseif { [regexp {WELLTAP|SPACER|ENDCAP} [$master getType]] } {
    continue
  }
  incr cell_count
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / $micron / $micron }]
  if { [regexp {^sg13g2_s?df} [$master getName]] } {
    dict incr flops [unit_of [$inst getName]]
  }
}
set stream [open $reports/units.txt w]
foreach unit [lsort [dict keys $flops]] {
  puts $stream "flops $unit [dict get $flops $unit]"
}
set die [$block getDieArea]
puts $stream "cells $cell_count"
puts $stream "macros $macro_count"
puts $stream [format "area %.0f" $area]
puts $stream [format "die %.1f %.1f" \
  [expr { double([$die dx]) / $micron }] [expr { double([$die dy]) / $micron }]]
close $stream

# SETUP AT THE SLOW CORNER
report_to $reports/setup_slow_groups.txt {
  report_checks -path_delay max -corner slow -format slack_only -digits 3
}
report_to $reports/setup_slow.txt {
  report_checks -path_delay max -corner slow -group_path_count 5 \
    -endpoint_path_count 1 -fields {fanout cap slew} -digits 3
}

# HOLD AT THE FAST CORNER
report_to $reports/hold_fast_groups.txt {
  report_checks -path_delay min -corner fast -format slack_only -digits 3
}
report_to $reports/hold_fast.txt {
  report_checks -path_delay min -corner fast -group_path_count 5 \
    -endpoint_path_count 1 -fields {fanout cap slew} -digits 3
}

# FAILING ENDPOINTS PER CLOCK
foreach clock [all_clocks] {
  set name [get_name $clock]
  report_to $reports/setup_slow_violators_$name.txt {
    report_checks -path_delay max -corner slow -to $clock -slack_max 0 \
      -group_path_count 1000000 -endpoint_path_count 1 -format end -digits 3
  }
  report_to $reports/hold_fast_violators_$name.txt {
    report_checks -path_delay min -corner fast -to $clock -slack_max 0 \
      -group_path_count 1000000 -endpoint_path_count 1 -format end -digits 3
  }
}

# WORST PATH INTO EACH UNIT
set units {}
if { $top eq "ysl_top" } {
  set units {u_vcbuf u_qos u_txfrm u_retry u_rxchk u_bond u_mgmt}
  for {set lane 0} {$lane < 4} {incr lane} {
    lappend units "g_lane?$lane?"
  }
}
foreach unit $units {
  set cells [get_cells -quiet "$unit.*"]
  if { [llength $cells] == 0 } {
    error "no cells under $unit"
  }
  set name [string map {"?" "" "u_" "" "g_" ""} $unit]
  report_to $reports/setup_slow_$name.txt {
    report_checks -path_delay max -corner slow -to $cells \
      -group_path_count 3 -endpoint_path_count 1 -fields {fanout cap slew net} -digits 3
  }
}

# WORST PATH FROM A FLOP INTO EACH UNIT
# These reports leave out paths from input ports, so that the worst logic
# path of every unit is seen even where a port path is worse. They are for
# reading only and take no part in the pass or fail.
set flops [all_registers -clock_pins]
foreach unit $units {
  set cells [get_cells -quiet "$unit.*"]
  set name [string map {"?" "" "u_" "" "g_" ""} $unit]
  report_to $reports/setup_slow_${name}_from_flops.txt {
    report_checks -path_delay max -corner slow -from $flops -to $cells \
      -group_path_count 3 -endpoint_path_count 1 -fields {fanout cap slew net} -digits 3
  }
}

report_to $reports/setup_slow_ports.txt {
  report_checks -path_delay max -corner slow -to [all_outputs] \
    -group_path_count 3 -endpoint_path_count 1 -fields {fanout cap slew net} -digits 3
}

report_to $reports/summary.txt {
  report_tns -digits 3
  report_wns -digits 3
  report_worst_slack -max -digits 3
  report_worst_slack -min -digits 3
}
puts "timing reports written to $reports"
