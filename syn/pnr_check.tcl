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
  set setup_total [total_negative_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  set hold_total [total_negative_slack -min -corner $corner]
  puts $handle [format "corner %s setup_ps %.1f setup_tns_ps %.1f hold_ps %.1f hold_tns_ps %.1f" \
    $corner $setup $setup_total $hold $hold_total]
}

# Routing
set routed 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $handle "routed_nets $routed"
puts $handle "unrouted_nets $unrouted"

# Violations left by the detailed router. A report with text that holds no
# violation record is taken as unknown, so that a change of its format fails.
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
set violations 0
if {[file exists $drc_file]} {
  set drc [open $drc_file]
  set text [read $drc]
  close $drc
  foreach line [split $text "\n"] {
    if {[string match "violation type*" $line]} {
      incr violations
    }
  }
  if {$violations == 0 && [string trim $text] ne ""} {
    puts $handle "drc_violations unknown: $drc_file is not empty but holds no violation"
  } else {
    puts $handle "drc_violations $violations"
  }
} else {
  puts $handle "drc_violations unknown: $drc_file is missing"
}

# Size
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] isBlock]} {
    incr macros
  }
}
set instances [llength [get_cells *]]
puts $handle "instances $instances"
puts $handle "macros $macros"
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
