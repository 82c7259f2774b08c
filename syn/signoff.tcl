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

# Report the unconstrained endpoints and the port delays
# check_setup lists what it finds and says nothing otherwise, so the endpoints are also counted
# here, and the count line is always written. Clock pins and unloaded cell outputs (the unused
# data bits of a RAM macro) have no check and are left out, as check_setup leaves them out. An
# endpoint without a min path at all cannot be seen this way, which is why every data port must
# have a min and a max delay of each edge as well.
set handle [open $report_path a]
puts $handle "== constraints"
close $handle
check_setup -verbose -unconstrained_endpoints -no_input_delay -no_output_delay >> $report_path
set handle [open $report_path a]
foreach delay {max min} {
  set unconstrained {}
  foreach path [find_timing_paths -unconstrained -path_delay $delay -slack_min 1e29 -slack_max 1e31 \
      -group_path_count [expr {[llength [sta::endpoints]] + 1}] -endpoint_path_count 1] {
    set pin [get_property $path endpoint]
    if {[$path is_unconstrained] && ![sta::is_clock $pin]
        && ([$pin is_top_level_port] || [$pin is_load])} {
      lappend unconstrained [get_full_name $pin]
    }
  }
  foreach name [lsort $unconstrained] {
    puts $handle "unconstrained endpoint $delay $name"
  }
  puts $handle "unconstrained endpoints $delay [llength $unconstrained]"
}

# Check that every data port has a min and a max delay
# The delays are read back from the constraints as OpenSTA holds them, written out by write_sdc
# one port to a line.
set sdc_path $::env(REPORTS_DIR)/6_signoff_ports.sdc
write_sdc -no_timestamp $sdc_path
set sdc [open $sdc_path]
set lines [split [read $sdc] "\n"]
close $sdc
file delete $sdc_path
array set port_delays {}
foreach line $lines {
  if {![regexp {^set_(input|output)_delay } $line]} {
    continue
  }
  if {![regexp {^set_(input|output)_delay -?[\d.]+ (.*)\[get_ports \{([^{}]+)\}\]$} $line \
      -> direction options ports]} {
    puts $handle "unparsed port delay: $line"
    continue
  }
  set edges [expr {[regexp {(^| )-rise( |$)} $options] ? "rise"
    : ([regexp {(^| )-fall( |$)} $options] ? "fall" : "rise fall")}]
  set bounds [expr {[regexp {(^| )-min( |$)} $options] ? "min"
    : ([regexp {(^| )-max( |$)} $options] ? "max" : "min max")}]
  foreach port $ports {
    foreach edge $edges {
      foreach bound $bounds {
        set port_delays($direction,$port,$edge,$bound) 1
      }
    }
  }
}
set inputs {}
foreach port [all_inputs -no_clocks] {
  lappend inputs [get_full_name $port]
}
set outputs {}
foreach port [all_outputs] {
  lappend outputs [get_full_name $port]
}
set undelayed 0
foreach direction {input output} ports [list $inputs $outputs] {
  foreach port [lsort $ports] {
    set missing {}
    foreach edge {rise fall} {
      foreach bound {min max} {
        if {![info exists port_delays($direction,$port,$edge,$bound)]} {
          lappend missing "$edge $bound"
        }
      }
    }
    if {[llength $missing] > 0} {
      puts $handle "port $direction $port lacks [join $missing {, }] delay"
      incr undelayed
    }
  }
}
puts $handle "ports [llength $inputs] inputs [llength $outputs] outputs,\
  $undelayed without a min and a max delay"
close $handle
puts "signoff: wrote $report_path"
