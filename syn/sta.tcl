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

# Clocks are propagated through the clock tree built by the flow. Wires are
# estimated from the detailed placement, or read from the extracted SPEF of a
# routed layout.
set_propagated_clock [all_clocks]
if { [info exists ::env(YSL_STA_SPEF)] && $::env(YSL_STA_SPEF) ne "" } {
  read_spef $::env(YSL_STA_SPEF)
} else {
  estimate_parasitics -placement
}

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

# SETUP AND HOLD AT BOTH CORNERS
# Endpoints of a clock crossing sit in the "path delay" group of the group
# reports and also in the violators of their capture clock.
foreach corner {slow fast} {
  foreach {check delay} {setup max hold min} {
    report_to $reports/${check}_${corner}_groups.txt {
      report_checks -path_delay $delay -corner $corner -format slack_only -digits 3
    }
    report_to $reports/${check}_${corner}.txt {
      report_checks -path_delay $delay -corner $corner -group_path_count 5 \
        -endpoint_path_count 1 -fields {fanout cap slew} -digits 3
    }
    foreach clock [all_clocks] {
      set name [get_name $clock]
      report_to $reports/${check}_${corner}_violators_$name.txt {
        report_checks -path_delay $delay -corner $corner -to $clock -slack_max 0 \
          -group_path_count 1000000 -endpoint_path_count 1 -format end -digits 3
      }
    }
  }
}

# CLOCK CROSSINGS
# Every setup path from one clock to another must end under a max-delay
# bound of the SDC. One that does not is timed against the nearest edges of
# two unrelated clocks, and is listed here as unbounded.
set stream [open $reports/crossings.txt w]
foreach clock [all_clocks] {
  puts $stream [format "clock %s %.4f" [get_name $clock] [get_property $clock period]]
}
foreach corner {slow fast} {
  foreach launch [all_clocks] {
    foreach capture [all_clocks] {
      if { $launch eq $capture } {
        continue
      }
      set ends [find_timing_paths -from $launch -to $capture -path_delay max -corner $corner \
        -group_path_count 1000000 -endpoint_path_count 1]
      if { ![llength $ends] } {
        continue
      }
      set worst {}
      foreach end $ends {
        set slack [sta::time_sta_ui [$end slack]]
        if { $worst eq {} || $slack < $worst } {
          set worst $slack
        }
        if { ![$end is_path_delay] } {
          puts $stream [format "unbounded %s %s %s %s %.3f" $corner [get_name $launch] \
            [get_name $capture] [get_full_name [[$end path] pin]] $slack]
        }
      }
      puts $stream [format "crossing %s %s %s %d %.3f" $corner [get_name $launch] \
        [get_name $capture] [llength $ends] $worst]
    }
  }
}
close $stream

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

# SLEW AND CAPACITANCE LIMITS
# The last line marks a finished report, as a report without violators is
# otherwise empty.
report_to $reports/limits.txt {
  report_check_types -max_slew -max_capacitance -violators -digits 3
}
set stream [open $reports/limits.txt a]
puts $stream "limits checked"
close $stream

# ROUTING
# A signal net with more than one pin must carry wires. The flow's detailed
# router stops on an unrouted net, and this check reads the final layout.
if { [info exists ::env(YSL_STA_ROUTED)] && $::env(YSL_STA_ROUTED) } {
  set unrouted {}
  foreach net [$block getNets] {
    if { [$net getSigType] ni {SIGNAL CLOCK} || [$net isSpecial] } {
      continue
    }
    if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
      continue
    }
    if { [$net getWire] eq "NULL" } {
      lappend unrouted [$net getName]
    }
  }
  set stream [open $reports/routing.txt w]
  puts $stream "nets [llength [$block getNets]]"
  puts $stream "unrouted [llength $unrouted]"
  foreach name $unrouted {
    puts $stream "unrouted_net $name"
  }
  close $stream
}

report_to $reports/summary.txt {
  report_tns -digits 3
  report_wns -digits 3
  report_worst_slack -max -digits 3
  report_worst_slack -min -digits 3
}
puts "timing reports written to $reports"
