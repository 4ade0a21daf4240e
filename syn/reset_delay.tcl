# =============================================================================
# reset_delay.tcl : reset port delays, applied after placement
# =============================================================================

# Same shares of the period as the data ports in ak_top.sdc
set clk_period [get_property [get_clocks core_clk] period]
set io_max     [expr {0.30 * $clk_period}]
set io_min     [expr {0.05 * $clk_period}]

set_input_delay -max $io_max -clock core_clk [get_ports i_rst_n]
set_input_delay -min $io_min -clock core_clk [get_ports i_rst_n]
