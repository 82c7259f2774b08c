# Synthesis report

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Report cells and area
puts "synth: cells and area of $::env(DESIGN_NAME)"
report_cell_usage
report_design_area

# Report the memory arrays
# The RAM wrappers announce their arrays when slang elaborates them with DOF_RAM_REPORT. A line
# that names an array but does not parse fails the report, because its bits would go uncounted.
puts "synth: memory arrays"
set report_errors {}
if {[catch {exec slang --disable-instance-caching --ignore-unknown-modules -D SYNTHESIS -D DOF_RAM_REPORT \
    --top $::env(DESIGN_NAME) {*}$::env(VERILOG_FILES) 2>@1} arrays]} {
  lappend report_errors "slang did not elaborate the design for the memory report"
}
set tmem_scope [expr {[info exists ::env(TMEM_INSTANCE)] ? "$::env(DESIGN_NAME).$::env(TMEM_INSTANCE)." : ""}]
set ring_scope [expr {[info exists ::env(RING_INSTANCE)] && $::env(RING_INSTANCE) ne ""
  ? "$::env(DESIGN_NAME).$::env(RING_INSTANCE)." : ""}]
set ring_arrays 0
set ring_bits 0
set ring_macros 0
set ring_capacity 0
set array_bits 0
set macro_bits 0
set tmem_arrays 0
set tmem_flop_bits 0
array set macros {}
array set tmem_report_macros {}
foreach line [split $arrays "\n"] {
  if {![string match "*encountered: ram *" $line]} {
    continue
  }
  if {![regexp {\$info encountered: ram (\S+) (\d+) x (\d+), (\d+) bits, (\d+) (\S+)$} $line \
      -> path depth width bits count macro]} {
    lappend report_errors "unparsed array line: $line"
    continue
  }

  # Check the line against itself
  # The macro count must tile the array with the macro shape that the name gives.
  if {$bits != $depth * $width} {
    lappend report_errors "array $path gives $bits bits for $depth x $width"
  }
  if {$count > 0} {
    if {![regexp {_(\d+)x(\d+)$} $macro -> macro_depth macro_width]} {
      lappend report_errors "array $path names macro $macro without a shape"
    } elseif {$count != (($depth + $macro_depth - 1) / $macro_depth)
        * (($width + $macro_width - 1) / $macro_width)} {
      lappend report_errors "array $path gives $count $macro for $depth x $width"
    }
  }

  set where [expr {$count == 0 ? "flops" : "$count $macro"}]
  puts [format "  %-64s %6d x %-4d %9d bits  %s" $path $depth $width $bits $where]
  incr array_bits $bits
  if {$count > 0} {
    incr macro_bits $bits
    if {![info exists macros($macro)]} {
      set macros($macro) 0
    }
    incr macros($macro) $count
  }

  # Note the check ring's arrays
  if {$ring_scope ne "" && [string first $ring_scope $path] == 0} {
    incr ring_arrays
    incr ring_bits $bits
    if {$count > 0 && [regexp {_(\d+)x(\d+)$} $macro -> macro_depth macro_width]} {
      incr ring_macros $count
      incr ring_capacity [expr {$count * $macro_depth * $macro_width}]
    }
  }

  # Note the tile memory's arrays
  if {$tmem_scope ne "" && [string first $tmem_scope $path] == 0} {
    incr tmem_arrays
    if {$count == 0} {
      incr tmem_flop_bits $bits
    } else {
      if {![info exists tmem_report_macros($macro)]} {
        set tmem_report_macros($macro) 0
      }
      incr tmem_report_macros($macro) $count
    }
  }
}

# Compare every RAM macro of the netlist with the memory report
# A RAM macro that no report line announces would leave its bits out of every figure below.
array set netlist_macros {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock] && [string match "fake*" [$master getName]]} {
    set macro [$master getName]
    if {![info exists netlist_macros($macro)]} {
      set netlist_macros($macro) 0
    }
    incr netlist_macros($macro)
  }
}
set macro_count 0
foreach macro [lsort -unique [concat [array names macros] [array names netlist_macros]]] {
  set found [expr {[info exists netlist_macros($macro)] ? $netlist_macros($macro) : 0}]
  set announced [expr {[info exists macros($macro)] ? $macros($macro) : 0}]
  puts [format "  %-24s %5d macros in the netlist, %5d in the memory report" $macro $found $announced]
  if {$found != $announced} {
    lappend report_errors "$found $macro in the netlist against $announced in the memory report"
  }
  incr macro_count $found
}
puts "  $array_bits bits in wrapped arrays, $macro_bits of them in $macro_count macros"

# Report the check ring's arrays
# The macro capacity counts every macro word in full, so the ratio is the use of the macros.
if {$ring_scope eq ""} {
  puts "  check ring not reported, no ring instance is given for $::env(DESIGN_NAME)"
} elseif {$ring_arrays == 0} {
  lappend report_errors "the memory report lists no array below $::env(RING_INSTANCE)"
} else {
  puts [format "  check ring %s: %d arrays, %d bits in %d macros of %d bits, %.1f%% used" \
    $::env(RING_INSTANCE) $ring_arrays $ring_bits $ring_macros $ring_capacity \
    [expr {$ring_capacity > 0 ? 100.0 * $ring_bits / $ring_capacity : 0.0}]]
}
foreach error $report_errors {
  puts "  error: $error"
}

# Measure the tile memory
# Every macro below the tile memory instance counts with its whole capacity, the width taken from
# its write-data pins and the depth from its address pins. Arrays kept in flops have no boundary in
# the flat netlist, so their bits come from the memory report. The macros found must be exactly the
# ones that the report announces below the instance.
set tmem_failed 0
if {$tmem_scope eq ""} {
  puts "synth: tile memory size not checked, no tile memory instance is given for $::env(DESIGN_NAME)"
} else {
  puts "synth: tile memory size of $::env(TMEM_INSTANCE)"
  set tmem_errors {}
  array set tmem_netlist_macros {}
  array set macro_size {}
  set tmem_macro_bits 0
  foreach inst [[ord::get_db_block] getInsts] {
    set master [$inst getMaster]
    set name [string map {\\ {}} [$inst getName]]
    if {![$master isBlock] || !([string first "$::env(TMEM_INSTANCE)." $name] == 0
        || [string first "$::env(TMEM_INSTANCE)/" $name] == 0)} {
      continue
    }

    # Size the macro from its pins
    set width 0
    set address_bits 0
    foreach term [$master getMTerms] {
      set pin [$term getName]
      if {[regexp {^(wd_in|wdata_in)\[\d+\]$} $pin]} {
        incr width
      } elseif {[regexp {^(addr_in|waddr_in)\[\d+\]$} $pin]} {
        incr address_bits
      }
    }
    set depth [expr {1 << $address_bits}]
    set macro [$master getName]
    if {$width == 0 || $address_bits == 0 || ![string match "*_${depth}x${width}" $macro]} {
      lappend tmem_errors "macro $macro of $name has no size that its pins and name agree on"
      continue
    }
    if {![info exists tmem_netlist_macros($macro)]} {
      set tmem_netlist_macros($macro) 0
      set macro_size($macro) [expr {$depth * $width}]
    }
    incr tmem_netlist_macros($macro)
    incr tmem_macro_bits [expr {$depth * $width}]
  }

  # Compare the macros with the memory report
  if {$tmem_arrays == 0} {
    lappend tmem_errors "the memory report lists no array below $::env(TMEM_INSTANCE)"
  }
  if {[array size tmem_netlist_macros] == 0} {
    lappend tmem_errors "the netlist has no macro below $::env(TMEM_INSTANCE)"
  }
  foreach macro [lsort -unique [concat [array names tmem_netlist_macros] [array names tmem_report_macros]]] {
    set found [expr {[info exists tmem_netlist_macros($macro)] ? $tmem_netlist_macros($macro) : 0}]
    set announced [expr {[info exists tmem_report_macros($macro)] ? $tmem_report_macros($macro) : 0}]
    if {$found != $announced} {
      lappend tmem_errors "$found $macro in the netlist against $announced in the memory report"
    }
    if {$found > 0} {
      puts [format "  %-24s %5d macros %9d bits" $macro $found [expr {$found * $macro_size($macro)}]]
    }
  }
  set tmem_bits [expr {$tmem_macro_bits + $tmem_flop_bits}]
  puts "  $tmem_macro_bits bits in macros, $tmem_flop_bits in flop arrays, $tmem_bits in all"

  # Check the size against the limit
  if {![info exists ::env(TMEM_LIMIT_BITS)] || ![string is digit -strict $::env(TMEM_LIMIT_BITS)]} {
    lappend tmem_errors "no limit in bits is given (TMEM_LIMIT_BITS)"
  }
  foreach error $tmem_errors {
    puts "  error: $error"
  }
  if {[llength $tmem_errors] > 0 || [llength $report_errors] > 0} {
    set tmem_failed 1
    puts "  tile memory size: failed, the size could not be measured"
  } else {
    set verdict [expr {$tmem_bits < $::env(TMEM_LIMIT_BITS) ? "passed" : "failed"}]
    set tmem_failed [expr {$verdict eq "failed"}]
    puts "  tile memory size: $tmem_bits bits measured, below $::env(TMEM_LIMIT_BITS) required, $verdict"
  }
}

# Report the unconstrained endpoints and the port delays
# This comes before the false path on rst_n, so that the constraints are checked as the layout
# gets them. check_setup says nothing when it finds nothing, so the endpoints are also counted
# here. Clock pins and unloaded cell outputs (the unused data bits of a RAM macro) have no check
# and are left out, as check_setup leaves them out. An endpoint that no min path reaches cannot
# be seen this way, which is why every data port must also have a min and a max delay of each
# edge, read back from the constraints through write_sdc.
puts "synth: unconstrained endpoints and port delays"
set constraint_errors {}
set constraint_failures {}
sta::redirect_string_begin
if {[catch {check_setup -verbose -unconstrained_endpoints -no_input_delay -no_output_delay} message]} {
  lappend constraint_errors "check_setup did not run: $message"
}
set setup_text [sta::redirect_string_end]
set warning ""
foreach line [split $setup_text "\n"] {
  if {[string trim $line] eq ""} {
    continue
  }
  if {$warning ne "" && [regexp {^  (\S+)$} $line -> name]} {
    puts "  $warning: $name"
    continue
  }
  set warning ""
  if {[regexp {^Warning: There (?:is|are) (\d+) (.+)\.$} $line -> count warning]} {
    puts "  check_setup finds $count $warning"
    lappend constraint_failures "$count $warning"
  } else {
    lappend constraint_errors "unparsed check_setup line: $line"
  }
}

# Count the unconstrained endpoints
set endpoint_count [llength [sta::endpoints]]
foreach delay {max min} {
  set unconstrained {}
  foreach path [find_timing_paths -unconstrained -path_delay $delay -slack_min 1e29 -slack_max 1e31 \
      -group_path_count [expr {$endpoint_count + 1}] -endpoint_path_count 1] {
    set pin [get_property $path endpoint]
    if {[$path is_unconstrained] && ![sta::is_clock $pin]
        && ([$pin is_top_level_port] || [$pin is_load])} {
      lappend unconstrained [get_full_name $pin]
    }
  }
  foreach name [lsort $unconstrained] {
    puts "  unconstrained $delay endpoint $name"
  }
  puts "  [llength $unconstrained] unconstrained $delay endpoints"
  if {[llength $unconstrained] > 0} {
    lappend constraint_failures "[llength $unconstrained] unconstrained $delay endpoints"
  }
}

# Read the port delays back from the constraints
set sdc_path [file join $::env(OBJECTS_DIR) synth_report_ports.sdc]
write_sdc -no_timestamp $sdc_path
set sdc [open $sdc_path]
set sdc_lines [split [read $sdc] "\n"]
close $sdc
file delete $sdc_path
array set port_delays {}
foreach line $sdc_lines {
  if {![regexp {^set_(input|output)_delay } $line]} {
    continue
  }
  if {![regexp {^set_(input|output)_delay -?[\d.]+ (.*)\[get_ports \{([^{}]+)\}\]$} $line \
      -> direction options ports]} {
    lappend constraint_errors "unparsed port delay: $line"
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

# Check that every port but the clock has a min and a max delay
set port_names(input) {}
foreach port [all_inputs -no_clocks] {
  lappend port_names(input) [get_full_name $port]
}
set port_names(output) {}
foreach port [all_outputs] {
  lappend port_names(output) [get_full_name $port]
}
set undelayed 0
foreach direction {input output} {
  foreach port [lsort $port_names($direction)] {
    set missing {}
    foreach edge {rise fall} {
      foreach bound {min max} {
        if {![info exists port_delays($direction,$port,$edge,$bound)]} {
          lappend missing "$edge $bound"
        }
      }
    }
    if {[llength $missing] > 0} {
      puts "  $direction $port has no [join $missing {, }] delay"
      incr undelayed
    }
  }
}
set port_count [expr {[llength $port_names(input)] + [llength $port_names(output)]}]
puts "  [llength $port_names(input)] inputs and [llength $port_names(output)] outputs,\
  $undelayed without a min and a max delay"
if {$undelayed > 0} {
  lappend constraint_failures "$undelayed ports without a min and a max delay"
}
if {$port_count == 0} {
  lappend constraint_errors "no port to check"
}
foreach error $constraint_errors {
  puts "  error: $error"
}
if {[llength $constraint_failures] == 0 && [llength $constraint_errors] == 0} {
  puts "  constraints: passed"
} else {
  puts "  constraints: failed"
}

# Estimate timing at the slow corner
# rst_n reaches every flop without buffers until placement, so its paths are left to the layout.
puts "synth: timing estimate at the slow corner (WC), rst_n paths excluded"
set_false_path -from [get_ports rst_n]
report_checks -path_delay max -scenes WC -group_path_count 1 -fields {fanout}
report_checks -path_delay max -scenes WC -group_path_count 10 -format end
report_checks -path_delay max -scenes WC -format slack_only

# Check that the constraints reach the netlist
# Without a timed path no endpoint can fail, so a lost clock or SDC would otherwise pass.
set timed_paths [find_timing_paths -path_delay max -group_path_count 1 -endpoint_path_count 1]
puts "  [llength [all_clocks]] clocks, [llength $timed_paths] path groups with a timed path"

# Count the failing endpoints of each unit instance
puts "synth: failing endpoints by unit"
set failing [find_timing_paths -path_delay max -group_path_count 100000 -endpoint_path_count 1 \
  -slack_max 0]
array set unit_count {}
array set unit_worst {}
foreach path $failing {
  set unit [lindex [split [get_full_name [get_property $path endpoint]] ./] 0]
  set slack [get_property $path slack]
  if {![info exists unit_count($unit)]} {
    set unit_count($unit) 0
    set unit_worst($unit) $slack
  }
  incr unit_count($unit)
  if {$slack < $unit_worst($unit)} {
    set unit_worst($unit) $slack
  }
}
foreach unit [lsort [array names unit_count]] {
  puts [format "  %-24s %6d endpoints, worst %9.1f ps" $unit $unit_count($unit) $unit_worst($unit)]
}
puts "  [llength $failing] failing endpoints in all"

# Time the own logic of each parent without a layout
# A parent's own logic is what lies below its instance and below none of the sub-units that have
# layouts of their own. ABC leaves the combinational cells of the flat netlist without a
# hierarchical name, so only flops and macros can be assigned to a parent. Each parent is timed
# over the paths that end at its own flops and macros, those that start there, and those that
# leave one of its sub-units, which take in every path from a sub-unit through its own gates.
# The stream merge and split of dof_top hold no flop, so none of their cells has a name. Their
# paths run between the units around them and are timed as paths that leave those units.
set parent_table {
  dof_top {{} {u_csr u_rdma u_tile u_pyr u_tmem u_lvl u_warp u_grad u_sor u_out u_wdma}}
  dof_out {u_out {u_former u_drain u_stats}}
  dof_warp {u_warp {u_plain u_path}}
  dof_grad {u_grad {g_lane[*].u_pe}}
  dof_sor {u_sor {g_stage[*].u_lag g_stage[*].u_stage u_measure}}
  dof_tmem {u_tmem {u_frames u_reader u_rec u_recown u_coarse}}
}
set parents [expr {[info exists ::env(SYNTH_PARENTS)] ? $::env(SYNTH_PARENTS) : ""}]
set parent_errors {}

# Return the worst setup slack at WC, the endpoint count and the worst path of the paths
proc worst_paths {args} {
  set worst ""
  set ends 0
  set route ""
  foreach path [find_timing_paths -path_delay max -scenes WC -endpoint_path_count 1 {*}$args] {
    set slack [get_property $path slack]
    incr ends
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
      set route "[get_full_name [get_property $path startpoint]] to [get_full_name [get_property $path endpoint]]"
    }
  }
  return [list $worst $ends $route]
}

proc slack_text {slack {route ""}} {
  if {$slack eq ""} {
    return "no timed path"
  }
  return "[format {worst slack %+.1f ps} $slack][expr {$route eq "" ? "" : ", from $route"}]"
}

# Return the part of a parent that holds a cell, by the cell's name
proc part_of {name prefix units patterns} {
  if {$name eq "" || [regexp {^_\d+_$} $name] || ![regexp "^$prefix" "$name."]} {
    return outside
  }
  foreach unit $units {
    if {[regexp [dict get $patterns $unit] "$name."]} {
      return $unit
    }
  }
  return own
}

if {[llength $parents] > 0} {
  puts "synth: own logic of the parents without a layout, at WC"

  # List the named cells and the endpoints with the cell of each
  set named_cells {}
  foreach cell [get_cells *] {
    set name [get_full_name $cell]
    if {![regexp {^_\d+_$} $name]} {
      lappend named_cells $name $cell
    }
  }
  set endpoints {}
  set unnamed_endpoints {}
  foreach pin [sta::endpoints] {
    if {![regexp {^(.*)/[^/]+$} [get_full_name $pin] -> owner]} {
      set owner ""
    }
    if {[regexp {^_\d+_$} $owner]} {
      lappend unnamed_endpoints $pin
    }
    lappend endpoints $owner $pin
  }

  # Report the endpoints that no parent can claim
  if {[llength $unnamed_endpoints] > 0} {
    lassign [worst_paths -to $unnamed_endpoints -group_path_count [llength $unnamed_endpoints]] worst ends route
    puts [format "  %d endpoints on flops or macros without a hierarchical name, which no parent claims,\
      %d timed, %s" [llength $unnamed_endpoints] $ends [slack_text $worst $route]]
  }

  foreach parent $parents {
    if {![dict exists $parent_table $parent]} {
      lappend parent_errors "no instance is listed for parent $parent"
      continue
    }
    lassign [dict get $parent_table $parent] instance units
    set prefix [expr {$instance eq "" ? "" : "[string map {. \\.} $instance]\\."}]
    set patterns {}
    foreach unit $units {
      dict set patterns $unit "^$prefix[string map {. \\. {[*]} {\[\d+\]}} $unit]\\."
    }
    puts "  $parent[expr {$instance eq "" ? " (top)" : " ($instance)"}]"

    # Sort the named cells and the endpoints into the sub-units and the own logic
    array unset part_cells
    array unset part_pins
    foreach {name cell} $named_cells {
      lappend part_cells([part_of $name $prefix $units $patterns]) $cell
    }
    foreach {owner pin} $endpoints {
      lappend part_pins([part_of $owner $prefix $units $patterns]) $pin
    }
    if {$instance ne "" && ![info exists part_cells(own)]
        && [llength [array names part_cells]] == 1} {
      lappend parent_errors "parent $parent has no instance $instance in the netlist"
      continue
    }
    set missing {}
    foreach unit $units {
      if {![info exists part_cells($unit)]} {
        lappend missing $unit
      }
    }
    if {[llength $missing] > 0} {
      lappend parent_errors "sub-units [join $missing {, }] of $parent not found in the netlist"
      continue
    }

    # Time the paths that end or start at the own flops and macros
    if {![info exists part_cells(own)]} {
      puts "    no own flop or macro"
    } else {
      set own_pins [expr {[info exists part_pins(own)] ? $part_pins(own) : {}}]
      set worst ""
      set ends 0
      set route ""
      if {[llength $own_pins] > 0} {
        lassign [worst_paths -to $own_pins -group_path_count [llength $own_pins]] worst ends route
      }
      puts [format "    %d own flops and macros, with %d endpoints, %d of them timed" \
        [llength $part_cells(own)] [llength $own_pins] $ends]
      puts "    paths that end at the own flops and macros, [slack_text $worst $route]"
      lassign [worst_paths -from $part_cells(own) -group_path_count 1] worst ends route
      puts "    paths that start at the own flops and macros, [slack_text $worst $route]"
    }

    # Time the paths that leave a sub-unit
    set worst ""
    set worst_route ""
    foreach unit $units {
      set outside {}
      foreach part [array names part_pins] {
        if {$part ne $unit} {
          lappend outside {*}$part_pins($part)
        }
      }
      lassign [worst_paths -from $part_cells($unit) -to $outside -group_path_count 1] slack ends route
      if {$slack ne "" && ($worst eq "" || $slack < $worst)} {
        set worst $slack
        set worst_route $route
      }
    }
    puts "    paths that leave a sub-unit, [slack_text $worst $worst_route]"
  }
  foreach error $parent_errors {
    puts "  error: $error"
  }
}

# Fail on failing endpoints, no timed path, the tile memory size, an incomplete report or the
# constraints
set failures {}
if {[llength $failing] > 0} {
  lappend failures "[llength $failing] endpoints with negative setup slack"
}
if {[llength $timed_paths] == 0} {
  lappend failures "no timed path"
}
if {$tmem_failed} {
  lappend failures "tile memory size"
} elseif {[llength $report_errors] > 0} {
  lappend failures "incomplete memory report"
}
if {[llength $parent_errors] > 0} {
  lappend failures "parent report"
}
if {[llength $constraint_errors] > 0} {
  lappend failures "incomplete constraints report"
}
lappend failures {*}$constraint_failures
if {[llength $failures] > 0} {
  puts "synth: failed, [join $failures {, }]"
} else {
  puts "synth: passed"
}
