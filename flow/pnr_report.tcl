# Layout summary after make pnr: routed nets and router DRC count from the detailed-route
# metrics, worst setup and hold slack per corner from STA on the extracted parasitics.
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
if {[dict get $route detailedroute__route__drc_errors] != 0} {
  set met 0
}
puts "pnr-report: [expr {$met ? {met} : {NOT MET}}]"
exit [expr {$met ? 0 : 2}]
