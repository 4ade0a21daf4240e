# =============================================================================
# reset_delay.tcl : reset port delays, applied after placement
# =============================================================================

# Same delays as the data inputs in ak_top.sdc
set clk_period [get_property [get_clocks core_clk] period]
set io_max     [expr {0.30 * $clk_period}]
set in_min     70

set_input_delay -max $io_max -clock core_clk [get_ports i_rst_n]
set_input_delay -min $in_min -clock core_clk [get_ports i_rst_n]
