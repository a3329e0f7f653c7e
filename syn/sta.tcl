set top $::env(STA_TOP)
set reports $::env(STA_REPORTS)

proc report_to { file command } {
  sta::redirect_file_begin $file
  set status [catch { uplevel 1 $command } message]
  sta::redirect_file_end
  if { $status } {
    error $message
  }
}

# LIBRARIES AND DESIGN
define_corners slow fast
foreach liberty $::env(STA_SLOW_LIBS) {
  read_liberty -corner slow $liberty
}
foreach liberty $::env(STA_FAST_LIBS) {
  read_liberty -corner fast $liberty
}
read_verilog $::env(STA_NETLIST)
link_design $top
read_sdc $::env(STA_SDC)

report_to $reports/check.txt {
  check_setup -verbose
}

# UNBUFFERED NETS
# The netlist has no buffer trees before placement. The reset ports each
# reach thousands of flops through one driver, so their delay here is that
# of an unrepaired net and says nothing about the logic. Paths that start at
# a reset port are cut in this report only. The pnr flow times them after
# repair_design has buffered them.
set reset_ports [get_ports {rst_n tx_lane_rst_n rx_lane_rst_n[*]}]
set_false_path -from $reset_ports

# SETUP AT THE SLOW CORNER
report_to $reports/setup_slow_groups.txt {
  report_checks -path_delay max -corner slow -format slack_only -digits 3
}
report_to $reports/setup_slow.txt {
  report_checks -path_delay max -corner slow -group_path_count 5 \
    -endpoint_path_count 1 -fields {fanout cap slew} -digits 3
}
report_to $reports/setup_slow_violators.txt {
  report_checks -path_delay max -corner slow -slack_max 0 \
    -group_path_count 1000000 -endpoint_path_count 1 -format end -digits 3
}

# worst path into each unit
set units {u_vcbuf u_qos u_txfrm u_retry u_rxchk u_bond u_mgmt}
for {set lane 0} {$lane < 4} {incr lane} {
  lappend units "g_lane\\\[$lane\\\].u_lane"
}
foreach unit $units {
  set cells [get_cells -quiet "$unit.*"]
  if { [llength $cells] == 0 } {
    continue
  }
  set name [string map {"\\" "" "\[" "" "\]" "" "." "_"} $unit]
  report_to $reports/setup_slow_$name.txt {
    report_checks -path_delay max -corner slow -to $cells \
      -group_path_count 3 -endpoint_path_count 1 -fields {fanout cap slew} -digits 3
  }
}

# HOLD AT THE FAST CORNER
report_to $reports/hold_fast_groups.txt {
  report_checks -path_delay min -corner fast -format slack_only -digits 3
}
report_to $reports/hold_fast.txt {
  report_checks -path_delay min -corner fast -group_path_count 5 \
    -endpoint_path_count 1 -digits 3
}

report_to $reports/summary.txt {
  report_tns -digits 3
  report_wns -digits 3
  report_worst_slack -max -digits 3
  report_worst_slack -min -digits 3
}
