set clk_period 10.417
set lane_period 12.8

# CLOCKS
create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name tx_lane_clk -period $lane_period [get_ports tx_lane_clk]
for {set lane 0} {$lane < 4} {incr lane} {
  create_clock -name rx_lane_clk$lane -period $lane_period [get_ports "rx_lane_clk\[$lane\]"]
}

# Every crossing between these clocks goes through ysl_async_fifo (Gray
# pointers, data held stable until the pointer is seen) or ysl_sync, so no
# path between them is timed.
set_clock_groups -asynchronous \
  -group [get_clocks clk] \
  -group [get_clocks tx_lane_clk] \
  -group [get_clocks rx_lane_clk0] \
  -group [get_clocks rx_lane_clk1] \
  -group [get_clocks rx_lane_clk2] \
  -group [get_clocks rx_lane_clk3]

# SCAN MODE
# cg_test_en only forces the clock gates open for scan and is tied low in
# operation, so it is timed as a constant.
set_case_analysis 0 [get_ports cg_test_en]

# PORT BUDGETS
# The chip around the block is given 30% of each period on the way in and
# out. Minimum input delay is an outside flop's clock to Q, and the negative
# minimum output delay is an outside flop's hold time.
set core_in_max [expr {$clk_period * 0.3}]
set core_out_max [expr {$clk_period * 0.3}]
set lane_in_max [expr {$lane_period * 0.3}]
set lane_out_max [expr {$lane_period * 0.3}]
set in_min 0.2
set out_min -0.2

set core_inputs [get_ports {
  rst_n
  s_apb_paddr[*] s_apb_psel s_apb_penable s_apb_pwrite
  s_apb_pwdata[*] s_apb_pstrb[*] s_apb_pprot[*]
  s_axis_tdata[*] s_axis_tkeep[*] s_axis_tlast[*] s_axis_tuser[*]
  s_axis_tvalid[*] m_axis_tready[*]
  s_bc_tdata[*] s_bc_tvalid m_bc_tready
}]
set core_outputs [get_ports {
  s_apb_prdata[*] s_apb_pready s_apb_pslverr irq
  s_axis_tready[*]
  m_axis_tdata[*] m_axis_tkeep[*] m_axis_tlast[*] m_axis_tuser[*]
  m_axis_tvalid[*]
  s_bc_tready m_bc_tdata[*] m_bc_tvalid
  phy_powerdown[*]
}]

# core clock
set_input_delay -max $core_in_max -clock clk $core_inputs
set_input_delay -min $in_min -clock clk $core_inputs
set_output_delay -max $core_out_max -clock clk $core_outputs
set_output_delay -min $out_min -clock clk $core_outputs

# lane TX clock
set_input_delay -max $lane_in_max -clock tx_lane_clk [get_ports tx_lane_rst_n]
set_input_delay -min $in_min -clock tx_lane_clk [get_ports tx_lane_rst_n]
set_output_delay -max $lane_out_max -clock tx_lane_clk [get_ports {phy_tx_data[*] phy_tx_k[*]}]
set_output_delay -min $out_min -clock tx_lane_clk [get_ports {phy_tx_data[*] phy_tx_k[*]}]

# recovered lane clocks
for {set lane 0} {$lane < 4} {incr lane} {
  set rx_ports [get_ports "rx_lane_rst_n\[$lane\]"]
  for {set bit [expr {$lane * 64}]} {$bit < ($lane + 1) * 64} {incr bit} {
    lappend rx_ports [get_ports "phy_rx_data\[$bit\]"]
  }
  for {set bit [expr {$lane * 8}]} {$bit < ($lane + 1) * 8} {incr bit} {
    lappend rx_ports [get_ports "phy_rx_k\[$bit\]"]
    lappend rx_ports [get_ports "phy_rx_err\[$bit\]"]
  }
  set_input_delay -max $lane_in_max -clock rx_lane_clk$lane $rx_ports
  set_input_delay -min $in_min -clock rx_lane_clk$lane $rx_ports
}

# PHY STATUS
# phy_ready and phy_sigdet change with no relation to any clock here. Each
# goes straight into the first flop of a ysl_sync (meta_reg), so only that
# path is cut. A budget on clk is still given so that any other load of
# these ports would be timed and seen.
set phy_status [get_ports {phy_ready[*] phy_sigdet[*]}]
set_input_delay -max $core_in_max -clock clk $phy_status
set_input_delay -min $in_min -clock clk $phy_status
set_false_path -from $phy_status -to [get_cells -hierarchical *u_phy_sync*meta_reg*]

# PORT ELECTRICAL
set_driving_cell -lib_cell sg13g2_buf_4 -pin X [all_inputs -no_clocks]
set_load 0.01 [all_outputs]
