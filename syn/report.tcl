# =============================================================================
# report.tcl : routed layout figures for the pnr summary
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set out     $::env(AK_REPORT)
set reports [file dirname $out]
set block   [ord::get_db_block]

# -----------------------------------------------------------------------------
# Parasitics of the routed design
# -----------------------------------------------------------------------------

set_propagated_clock [all_clocks]
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  puts stderr "report: $spef not found"
  exit 1
}
read_spef $spef

# -----------------------------------------------------------------------------
# Cells and area
# -----------------------------------------------------------------------------

# Taps, fillers and end caps are left out, as in the routed netlist
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set type [[$inst getMaster] getType]
  if {[string match CORE_SPACER* $type] || [string match CORE_WELLTAP* $type] ||
      [string match ENDCAP* $type]} {
    continue
  }
  incr cells
  if {[string match BLOCK* $type]} {
    incr macros
  }
}
set area [format %.1f [expr {[rsz::design_area] * 1e12}]]

# -----------------------------------------------------------------------------
# Nets without wires
# -----------------------------------------------------------------------------

# A signal or clock net with at least two pins must carry routing
set unrouted 0
set unrouted_names {}
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK RESET SCAN ANALOG}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    lappend unrouted_names [$net getName]
  }
}

# -----------------------------------------------------------------------------
# Worst slack per corner
# -----------------------------------------------------------------------------

proc worst_slack {file} {
  set worst ""
  set handle [open $file r]
  while {[gets $handle line] >= 0} {
    if {[regexp {^\s*(-?[0-9.]+)\s+slack\s} $line -> slack]} {
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
  }
  close $handle
  if {$worst eq ""} {
    return missing
  }
  return $worst
}

set slacks {}
foreach corner {WC BC} {
  foreach {side delay} {setup max hold min} {
    set file $reports/[string tolower $corner]_$side.rpt
    report_checks -path_delay $delay -scenes $corner -group_path_count 5 \
      -fields {slew capacitance fanout} -digits 1 > $file
    lappend slacks "[string tolower $corner]_$side" [worst_slack $file]
  }
}

# -----------------------------------------------------------------------------
# Clock insertion delay per corner
# -----------------------------------------------------------------------------

# Smallest and largest arrival of the rising clock edge at a register or macro,
# the figures that the port minimum delays of ak_top.sdc are taken from
proc clock_latency {file} {
  set handle [open $file r]
  while {[gets $handle line] >= 0} {
    if {[regexp {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency\s*$} $line -> low high]} {
      close $handle
      return [list $low $high]
    }
  }
  close $handle
  return {missing missing}
}

set latencies {}
foreach corner {WC BC} {
  set file $reports/[string tolower $corner]_latency.rpt
  report_clock_latency -scenes $corner > $file
  lassign [clock_latency $file] low high
  lappend latencies "[string tolower $corner]_latency_min" $low
  lappend latencies "[string tolower $corner]_latency_max" $high
}

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

set handle [open $out w]
puts $handle "cells $cells"
puts $handle "macros $macros"
puts $handle "area $area"
puts $handle "unrouted $unrouted"
foreach {name value} [concat $slacks $latencies] {
  puts $handle "$name $value"
}
close $handle

set handle [open $reports/unrouted.txt w]
puts $handle [join $unrouted_names \n]
close $handle
exit
