source $::env(SCRIPTS_DIR)/util.tcl
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_db $::env(RESULTS_DIR)/1_synth.odb
read_sdc $::env(SDC_FILE)

set report $::env(YSL_FANOUT_REPORT)
set top_count 20
set domain_limit 64

proc is_buffer { inst } {
  return [string match "sg13g2_buf_*" [[$inst getMaster] getName]]
}

proc unit_of { name } {
  if { $::env(DESIGN_NAME) ne "ysl_top" } {
    return [string map {ysl_ ""} $::env(DESIGN_NAME)]
  }
  if { [regexp {^g_lane\\?\[(\d+)\\?\]\.} $name -> lane] } {
    return "lane$lane"
  }
  if { [regexp {^u_([a-z]+)\.} $name -> unit] } {
    return $unit
  }
  return "top"
}

# LOADS THROUGH BUFFERS
# ABC splits some nets into chains of sg13g2_buf_1. The floorplan step
# removes them, so a net is counted with every load behind its buffers, as
# repair_design will see it.
proc loads_of { net } {
  set count 0
  foreach iterm [$net getITerms] {
    if { ![$iterm isInputSignal] } {
      continue
    }
    set inst [$iterm getInst]
    if { [is_buffer $inst] } {
      set out [$inst getFirstOutput]
      if { $out != "NULL" && [$out getNet] != "NULL" } {
        incr count [loads_of [$out getNet]]
        continue
      }
    }
    if { [regexp {CLK$} [[$iterm getMTerm] getName]] } {
      set ::clock_load 1
    }
    incr count
  }
  foreach bterm [$net getBTerms] {
    if { [$bterm getIoType] == "OUTPUT" } {
      incr count
    }
  }
  return $count
}

# Named nets behind a driver with a generated name, a few levels back
proc named_sources { inst depth } {
  set found {}
  set frontier [list $inst]
  set seen [dict create]
  for {set level 0} {$level < $depth && [llength $frontier] > 0} {incr level} {
    set next {}
    foreach cell $frontier {
      foreach iterm [$cell getITerms] {
        set net [$iterm getNet]
        if { ![$iterm isInputSignal] || $net == "NULL" || [dict exists $seen [$net getName]] } {
          continue
        }
        dict set seen [$net getName] 1
        if { ![string match "_*" [$net getName]] } {
          lappend found [$net getName]
          continue
        }
        foreach source [$net getITerms] {
          if { [$source isOutputSignal] } {
            lappend next [$source getInst]
          }
        }
      }
    }
    set frontier $next
  }
  return [lrange [lsort -unique $found] 0 7]
}

proc input_nets { inst } {
  set names {}
  foreach iterm [$inst getITerms] {
    if { [$iterm isInputSignal] && [$iterm getNet] != "NULL" } {
      lappend names "[[$iterm getMTerm] getName]=[[$iterm getNet] getName]"
    }
  }
  return [join $names " "]
}

set rows {}
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] != "SIGNAL" } {
    continue
  }
  set driver ""
  foreach iterm [$net getITerms] {
    if { [$iterm isOutputSignal] } {
      set driver $iterm
      break
    }
  }
  if { $driver == "" } {
    set port [lindex [$net getBTerms] 0]
    if { $port == "" } {
      continue
    }
    set driver_name [$port getName]
    set driver_cell port
    set driver_pin ""
    # a port has no clock domain of its own, so one of its loads is asked
    foreach iterm [$net getITerms] {
      if { [$iterm isInputSignal] } {
        set driver_pin "[[$iterm getInst] getName]/[[$iterm getMTerm] getName]"
        break
      }
    }
  } else {
    set inst [$driver getInst]
    set driver_cell [[$inst getMaster] getName]
    if { [is_buffer $inst] || [regexp {^sg13g2_(tie|lgcp)} $driver_cell] } {
      continue
    }
    set driver_name [$inst getName]
    set driver_pin "$driver_name/[[$driver getMTerm] getName]"
  }
  set direct 0
  foreach iterm [$net getITerms] {
    if { [$iterm isInputSignal] } {
      incr direct
    }
  }
  if { $direct < 2 } {
    continue
  }
  set clock_load 0
  set loads [loads_of $net]
  if { $loads > 16 && !$clock_load } {
    set inputs ""
    set sources ""
    if { $driver_cell != "port" } {
      set inputs [input_nets $inst]
      if { [string match "_*" $driver_name] } {
        set sources [named_sources $inst 6]
      }
    }
    lappend rows [list $loads $direct [$net getName] $driver_name $driver_cell $driver_pin \
      $inputs $sources]
  }
}
set rows [lsort -integer -decreasing -index 0 $rows]

# CLOCK DOMAINS
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    set clock_port([get_full_name $source]) 1
  }
}

proc domains_of { row } {
  lassign $row loads direct net driver cell pin
  set object [get_pins $pin]
  set names {}
  foreach clock [get_property $object clock_domains] {
    lappend names [get_name $clock]
  }
  set is_clock [get_property $object is_clock]
  if { $cell == "port" } {
    set is_clock [info exists ::clock_port($driver)]
  }
  return [list [lsort -unique $names] $is_clock]
}

proc write_row { stream row domains } {
  lassign $row loads direct net driver cell pin inputs sources
  lassign $domains names is_clock
  set clocks [expr { $is_clock ? "clock" : [join $names ","] }]
  if { $clocks == "" } {
    set clocks "-"
  }
  puts $stream [format "%6d %6d  %-7s %-14s %-18s %s" \
    $loads $direct [unit_of $driver] $clocks $cell $net]
  puts $stream "                driver $driver"
  if { $inputs != "" } {
    puts $stream "                inputs $inputs"
  }
  if { $sources != "" } {
    puts $stream "                from   [join $sources { }]"
  }
}

set stream [open $report w]
puts $stream "Loads are counted through the buffers that ABC inserted (remove_buffers"
puts $stream "takes them out before placement). Direct is the load count on the net itself."
puts $stream "Nets that reach a clock pin, clock gate outputs and tie cells are left out."
puts $stream "A driver with a generated name is placed in the unit top, and the named nets"
puts $stream "up to six cells behind it are listed (from). A net takes the name of one of"
puts $stream "its aliases, which can belong to a unit other than the driver's."
puts $stream ""
puts $stream "LARGEST FANOUT BEFORE REPAIR"
puts $stream [format "%6s %6s  %-7s %-14s %-18s %s" loads direct unit domain driver_cell net]
set listed 0
foreach row $rows {
  set domains [domains_of $row]
  if { [lindex $domains 1] } {
    continue
  }
  write_row $stream $row $domains
  incr listed
  if { $listed == $top_count } {
    break
  }
}
puts $stream ""
puts $stream "CORE CLOCK NETS OVER $domain_limit LOADS, CLOCK NETS EXCLUDED"
puts $stream [format "%6s %6s  %-7s %-14s %-18s %s" loads direct unit domain driver_cell net]
set listed 0
foreach row $rows {
  if { [lindex $row 0] <= $domain_limit } {
    break
  }
  set domains [domains_of $row]
  lassign $domains names is_clock
  if { $is_clock || [lsearch -exact $names clk] < 0 } {
    continue
  }
  write_row $stream $row $domains
  incr listed
}
puts $stream ""
puts $stream "nets listed $listed"
close $stream
puts "fanout report written to $report"
