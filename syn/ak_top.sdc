# =============================================================================
# ak_top.sdc : core clock and port delays for Angklung-BBP
# =============================================================================

# ASAP7 libraries count time in picoseconds
set clk_period      2780
set clk_uncertainty 50
set clk_port        [get_ports i_clk]
set rst_port        [get_ports i_rst_n]
set in_ports        [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set in_ports        [lsearch -inline -all -not -exact $in_ports $rst_port]

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

create_clock -name core_clk -period $clk_period $clk_port
set_clock_uncertainty $clk_uncertainty [get_clocks core_clk]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------

# The reset port has no delay here. Its fan-out is unbuffered until placement,
# so reset_delay.tcl adds the same delays from clock tree synthesis on.

# The surrounding logic is assumed to take 30 % of the period before an input
# and after an output.
set io_max [expr {0.30 * $clk_period}]

# The minimum delays stand for a neighbouring unit on the same clock, with the
# clock reaching every unit's clock port at once. With a propagated clock the
# ports are timed from an edge with no latency, so the input minimum carries
# the earliest launch of any unit, taken from the clock tree insertion delays
# of the layouts of the ten units at the top. A capturing unit's own tree and hold are then timed at
# its inputs against that launch, so they are not added to the outputs again.
set launch_latency  38  ;# smallest insertion delay, ak_cfg at BC (38.1 ps)
set launch_clk_to_q 32  ;# shortest flop clock-to-output, DFFHQNx1 at BC (32.2 ps)

# The output check adds the clock uncertainty, which the capturing input's
# check already holds, so the output minimum takes it off again.
set in_min  [expr {$launch_latency + $launch_clk_to_q}] ;# earliest launch of any unit
set out_min [expr {$clk_uncertainty - $in_min}]         ;# no output change before in_min

set_input_delay  -max $io_max  -clock core_clk $in_ports
set_input_delay  -min $in_min  -clock core_clk $in_ports
set_output_delay -max $io_max  -clock core_clk [all_outputs]
set_output_delay -min $out_min -clock core_clk [all_outputs]

set_load 5 [all_outputs]
