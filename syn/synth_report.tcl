# Synthesis report

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Report cells and area
puts "synth: cells and area of $::env(DESIGN_NAME)"
report_cell_usage
report_design_area

# Report the memory arrays
# The RAM wrappers announce their arrays when slang elaborates them with DOF_RAM_REPORT.
puts "synth: memory arrays"
catch {exec slang --disable-instance-caching --ignore-unknown-modules -D SYNTHESIS -D DOF_RAM_REPORT \
  --top $::env(DESIGN_NAME) {*}$::env(VERILOG_FILES) 2>@1} arrays
set array_bits 0
set macro_bits 0
array set macros {}
foreach line [split $arrays "\n"] {
  if {[regexp {\$info encountered: ram (\S+) (\d+) x (\d+), (\d+) bits, (\d+) (\S+)} $line \
      -> path depth width bits count macro]} {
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
  }
}
foreach macro [lsort [array names macros]] {
  puts [format "  %-24s %5d macros" $macro $macros($macro)]
}
puts "  $array_bits bits in wrapped arrays, $macro_bits of them in macros"

# Estimate timing at the slow corner
# rst_n reaches every flop without buffers until placement, so its paths are left to the layout.
puts "synth: timing estimate at the slow corner (WC), rst_n paths excluded"
set_false_path -from [get_ports rst_n]
report_checks -path_delay max -scenes WC -group_path_count 1 -fields {fanout}
report_checks -path_delay max -scenes WC -group_path_count 10 -format end
report_checks -path_delay max -scenes WC -format slack_only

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

# Fail on any failing endpoint
if {[llength $failing] > 0} {
  puts "synth: failed, [llength $failing] endpoints with negative setup slack"
} else {
  puts "synth: passed"
}
