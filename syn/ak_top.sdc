# =============================================================================
# ak_top.sdc : core clock and port delays for Angklung-BBP
# =============================================================================

# ASAP7 libraries count time in picoseconds
set clk_period 2780
set clk_port   [get_ports i_clk]
set rst_port   [get_ports i_rst_n]
set in_ports   [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set in_ports   [lsearch -inline -all -not -exact $in_ports $rst_port]

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

create_clock -name core_clk -period $clk_period $clk_port
set_clock_uncertainty 50 [get_clocks core_clk]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------

# The reset port has no delay here. Its fan-out is unbuffered until placement,
# so reset_delay.tcl adds the same delays from clock tree synthesis on.

# The surrounding logic is assumed to take 30 % of the period before an input
# and after an output, and at least 5 % so that hold is checked at the ports.
set io_max [expr {0.30 * $clk_period}]
set io_min [expr {0.05 * $clk_period}]

set_input_delay  -max $io_max -clock core_clk $in_ports
set_input_delay  -min $io_min -clock core_clk $in_ports
set_output_delay -max $io_max -clock core_clk [all_outputs]
set_output_delay -min $io_min -clock core_clk [all_outputs]

set_load 5 [all_outputs]
