# Sign-off figures of one routed block, run inside the flow (make run)
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set out $::env(PNR_CHECK_OUT)
set handle [open $out w]

# Timing at each corner
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $handle [format "corner %s setup_ps %.1f hold_ps %.1f" $corner $setup $hold]
}

# Routing
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ni {POWER GROUND} && [$net getITermCount] + [$net getBTermCount] > 1
      && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $handle "unrouted_nets $unrouted"

set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
set violations 0
if {[file exists $drc_file]} {
  set drc [open $drc_file]
  foreach line [split [read $drc] "\n"] {
    if {[string match "violation type*" $line]} {
      incr violations
    }
  }
  close $drc
  puts $handle "drc_violations $violations"
} else {
  puts $handle "drc_violations unknown: $drc_file is missing"
}

set instances [llength [get_cells *]]
puts $handle "instances $instances"
lassign [ord::get_die_area] x0 y0 x1 y1
puts $handle "die_um [format "%.1f x %.1f" [expr {$x1 - $x0}] [expr {$y1 - $y0}]]"
close $handle

# Worst paths at each corner for the report
foreach corner $::env(CORNERS) {
  report_checks -corner $corner -path_delay max -group_path_count 5 \
    -format full_clock_expanded > [file rootname $out]_${corner}_setup.rpt
  report_checks -corner $corner -path_delay min -group_path_count 5 \
    -format full_clock_expanded > [file rootname $out]_${corner}_hold.rpt
}

# Paths that a review asked for
if {[info exists ::env(PNR_WATCH)] && $::env(PNR_WATCH) ne ""} {
  set cells [get_cells $::env(PNR_WATCH)]
  report_checks -from $cells -to $cells -path_delay max -group_path_count 3 \
    -corner WC > [file rootname $out]_watch.rpt
}
