# Layout summary after make pnr: routed nets and router DRC count from the detailed-route
# metrics, worst setup and hold slack per corner from STA on the extracted parasitics, and the
# worst hold from the inputs, to the outputs and at the macro pins at the fast corner.
# Run by make pnr-report; fails on a missing result, report or metric.
package require json

proc report_fail {message} {
  puts "pnr-report: FAIL $message"
  exit 1
}

proc require_file {path} {
  if {![file exists $path]} {
    report_fail "missing [file tail $path]"
  }
}

set route_json $::env(LOG_DIR)/5_2_route.json
require_file $route_json
set route_file [open $route_json]
set route [json::json2dict [read $route_file]]
close $route_file
foreach key {detailedroute__route__net detailedroute__route__drc_errors} {
  if {![dict exists $route $key]} {
    report_fail "5_2_route.json has no $key"
  }
}
require_file $::env(REPORTS_DIR)/5_route_drc.rpt
foreach result {6_final.odb 6_final.sdc 6_final.spef} {
  require_file $::env(RESULTS_DIR)/$result
}

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

puts "pnr-report: routed nets [dict get $route detailedroute__route__net]"
puts "pnr-report: router DRC violations [dict get $route detailedroute__route__drc_errors]"
set met 1
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -max -scene $corner]
  set hold [sta::worst_slack -min -scene $corner]
  puts [format "pnr-report: corner %-5s worst setup slack %+.3f ns, worst hold slack %+.3f ns" \
    $corner $setup $hold]
  if {$setup < 0 || $hold < 0} {
    set met 0
  }
}
# Hold by path group at the fast corner: from the inputs, to the outputs, at the macro pins.
# A block without SRAM macros has no third group.
set groups [list inputs [list -from [all_inputs]] outputs [list -to [all_outputs]]]
set macros [get_cells -hierarchical -quiet *u_macro*]
if {[llength $macros] > 0} {
  lappend groups "macro pins" [list -to [get_pins -of_objects $macros -filter "direction == input"]]
}
foreach {group selector} $groups {
  set paths [find_timing_paths {*}$selector -path_delay min -scene fast -group_path_count 1]
  if {[llength $paths] == 0} {
    report_fail "no hold path $group"
  }
  set path [lindex $paths 0]
  puts [format "pnr-report: corner fast  worst hold slack %+.3f ns %s (%s)" \
    [expr {[$path slack] * 1e9}] $group [get_full_name [$path pin]]]
}
if {[dict get $route detailedroute__route__drc_errors] != 0} {
  set met 0
}
puts "pnr-report: [expr {$met ? {met} : {NOT MET}}]"
exit [expr {$met ? 0 : 2}]
