# Routing and per-corner timing report

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report_path $::env(REPORTS_DIR)/6_signoff.rpt
set handle [open $report_path w]
puts $handle "routed [design_is_routed -verbose]"
close $handle

# Report the worst setup and hold path of each corner
foreach scene [sta::scenes] {
  foreach delay {max min} {
    set handle [open $report_path a]
    puts $handle "== $scene $delay"
    close $handle
    report_checks -path_delay $delay -scenes $scene -group_path_count 1 >> $report_path
  }
}
puts "signoff: wrote $report_path"
