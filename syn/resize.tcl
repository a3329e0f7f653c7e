# The resizer never buffers a net that case analysis holds constant. The SDC
# sets cg_test_en as a case at 0, so its net (about 490 clock-gate enables)
# and its inverted copy would stay unbuffered, with a slew of about 43 ns
# that the timer carries onto the enables. The case is lifted for the
# repair_design of this step alone, which then builds their buffer trees.
# Every later step and the timing reports read the SDC with the case.
if { [llength [get_ports -quiet cg_test_en]] } {
  unset_case_analysis [get_ports cg_test_en]
}
