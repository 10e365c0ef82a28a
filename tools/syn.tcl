# gatesyn script: one top from a file list, netlist and reports into one folder
#
#   gatesyn tools/syn.tcl top=T files="-f F.f A.sv .." sdc=S.sdc out=DIR
#           libs="A.lib B.lib .." [settings=B.f] [defines="X Y"]
#           [params="N=V .."] [keep_params="N .."] [stages=1] [threads=N]
#           [effort=medium] [paths=N] [watch="PATTERN .."]
#
# files takes the words of a simulator command line. settings names a file
# list whose parameters and defines are taken without its sources, so a unit
# can be built with the settings of a whole build (its own lines only, as the
# build lists keep their settings at the top). Parameters reach the top
# only where keep_params names them, because a unit lacks some of them.

array set opt {
  defines {} params {} keep_params * stages 0 threads 2 effort medium
  paths 20 watch {}
}
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> key value]} {
    puts stderr "syn.tcl: word '$word' is not key=value"
    exit 2
  }
  set opt($key) $value
}
foreach key {top files sdc out libs} {
  if {![info exists opt($key)]} {
    puts stderr "syn.tcl: $key= is missing"
    exit 2
  }
}

# File list reader: -f nesting, -G parameters, +define+ and -D defines
proc read_list {path sources_var params_var defines_var {nested 1}} {
  upvar $sources_var sources $params_var params $defines_var defines
  set handle [open $path]
  set words {}
  foreach line [split [read $handle] "\n"] {
    regsub {(#|//).*$} $line {} line
    lappend words {*}$line
  }
  close $handle
  read_words $words $path sources params defines $nested
}

proc read_words {words path sources_var params_var defines_var {nested 1}} {
  upvar $sources_var sources $params_var params $defines_var defines
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-f" || $word eq "-F"} {
      incr i
      if {$nested} {
        read_list [lindex $words $i] sources params defines
      }
    } elseif {[regexp {^-G(.+)$} $word -> assignment]} {
      lappend params $assignment
    } elseif {$word eq "-G"} {
      incr i
      lappend params [lindex $words $i]
    } elseif {[regexp {^\+define\+(.+)$} $word -> names]} {
      lappend defines {*}[split [string trimright $names +] +]
    } elseif {[regexp {^-D(.+)$} $word -> name]} {
      lappend defines $name
    } elseif {[string index $word 0] eq "-" || [string index $word 0] eq "+"} {
      puts stderr "syn.tcl: option '$word' of $path is not understood"
      exit 2
    } else {
      lappend sources $word
    }
  }
}

set sources {}
set list_params {}
set list_defines {}
read_words $opt(files) files= sources list_params list_defines
if {[info exists opt(settings)]} {
  set ignored {}
  read_list $opt(settings) ignored list_params list_defines 0
}

# Later settings win: file list first, then the command line
array set param_value {}
foreach assignment [concat $list_params $opt(params)] {
  lassign [split $assignment =] name value
  set param_value($name) $value
}

file mkdir $opt(out)
set_thread_count $opt(threads)

# Libraries: the first sets the units, macros come last
foreach lib $opt(libs) {
  read_liberty $lib
}

set rtl_args [list -top $opt(top) -ignore_assertions]
foreach name [concat $list_defines $opt(defines)] {
  lappend rtl_args -define $name
}
set applied {}
foreach name [lsort [array names param_value]] {
  if {$opt(keep_params) eq "*" || [lsearch -exact $opt(keep_params) $name] >= 0} {
    lappend rtl_args -parameter $name=$param_value($name)
    lappend applied $name=$param_value($name)
  }
}
read_rtl {*}$rtl_args $sources

read_sdc $opt(sdc)

set synth_args [list -effort $opt(effort)]
if {$opt(stages)} {
  lappend synth_args -stages $opt(out)/stages
}
set start [clock seconds]
synthesize {*}$synth_args
set elapsed [expr {[clock seconds] - $start}]

write_netlist $opt(out)/netlist.v

# Reports
report_results > $opt(out)/results.rpt
report_design_area > $opt(out)/area.rpt
report_cell_usage > $opt(out)/cells.rpt
report_cell_usage -flat > $opt(out)/cells_flat.rpt
report_memories > $opt(out)/memories.rpt
report_estimate -path_count 4 > $opt(out)/estimate.rpt
report_checks -path_count $opt(paths) -format end -as_given > $opt(out)/setup_end.rpt
report_checks -path_count 5 -as_given > $opt(out)/setup_paths.rpt
report_checks -path_delay min -path_count $opt(paths) -format end -as_given > $opt(out)/hold_end.rpt

# Paths that a review asked for: the registers of all patterns as one set
if {[llength $opt(watch)] > 0} {
  set cells {}
  foreach pattern $opt(watch) {
    lappend cells {*}[get_cells -quiet $pattern]
  }
  if {[llength $cells] == 0} {
    set handle [open $opt(out)/watch.rpt w]
    puts $handle "no register fits $opt(watch)"
    close $handle
  } else {
    report_checks -from $cells -to $cells -path_count 5 -as_given > $opt(out)/watch.rpt
  }
}

# One-line summary for the documents
set macros 0
set cell_count 0
foreach cell [get_cells -hierarchical *] {
  incr cell_count
  if {[get_property $cell is_macro]} {
    incr macros
  }
}
set handle [open $opt(out)/summary.txt w]
puts $handle "top $opt(top)"
puts $handle "parameters $applied"
puts $handle "cells $cell_count"
puts $handle "macros $macros"
puts $handle "wns_ps [worst_slack -max -as_given]"
puts $handle "tns_ps [total_negative_slack -max -as_given]"
puts $handle "seconds $elapsed"
close $handle
