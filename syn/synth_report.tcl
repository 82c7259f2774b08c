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
puts "synth: passed"
