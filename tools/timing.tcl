# =============================================================================
# timing.tcl : gatesyn timing of a synthesized netlist
# =============================================================================
# Words: top netlist sdc outdir margin_ps lib..

lassign $argv top netlist sdc out margin
set libs [lrange $argv 5 end]

foreach lib $libs {
  read_liberty $lib
}
read_rtl -top $top $netlist
link_design -as_written $top
read_sdc $sdc

# Data pins only: the reset is unbuffered until placement, so paths from the
# reset port are left out of these reports.
set reset_port [get_ports -quiet i_rst_n]
if {[llength $reset_port] == 0} {
  error "timing: $top has no port i_rst_n"
}
set_false_path -from $reset_port

# Ideal clocks and wires by fan-out, so these slacks sit apart from FLOW-040
report_results > $out/$top.results
report_checks -slack_max $margin -group_path_count 200000 -format end -digits 1 > $out/$top.ends
report_checks -slack_max $margin -group_path_count 2000 -digits 1 > $out/$top.paths
