# The resizer stops with RSZ-0060 once the buffers of one repair reach a share
# of the instances. A unit laid out alone drives hundreds of output ports that
# the next unit must see held 0.7 ns past the edge, and the hold buffers of
# ysl_mgmt pass the default share of 20%, so it is raised to 50%.
if { ![llength [info commands flow_repair_timing_helper]] } {
  rename repair_timing_helper flow_repair_timing_helper
  proc repair_timing_helper { args } {
    flow_repair_timing_helper -max_buffer_percent 50 {*}$args
  }
}
