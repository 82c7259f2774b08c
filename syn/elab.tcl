# Elaboration checks

set file_list [expr {[info exists ::env(ELAB_LIST)] ? $::env(ELAB_LIST) : "rtl/dof_top.f"}]
set top [expr {[info exists ::env(ELAB_TOP)] ? $::env(ELAB_TOP) : "dof_top"}]

# Read and elaborate
puts "elab: reading $file_list with top $top"
yosys read_slang -f $file_list --top $top
yosys hierarchy -check -top $top

# Reject undriven variables
# The front end ties every bit that nothing assigns to a buffer from an x constant, and check
# does not see those, so they are found in the netlist text.
set netlist_path [expr {[info exists ::env(ELAB_NETLIST)] ? $::env(ELAB_NETLIST) : "build/elab.il"}]
file mkdir [file dirname $netlist_path]
yosys write_rtlil $netlist_path
set handle [open $netlist_path]
set netlist [read $handle]
close $handle
set undriven [regexp -all -inline \
    {cell \$buf [^\n]+\n(?:[ ]*parameter [^\n]*\n)*[ ]*connect \\A \d+'x+\n[ ]*connect \\Y ([^\n]*)} $netlist]
if {[llength $undriven] > 0} {
  foreach {match signal} $undriven {
    puts "elab: undriven $signal"
  }
  error "elab: [expr {[llength $undriven] / 2}] undriven variables"
}

# Reject latches
# An incomplete always_comb leaves the front end as a mux loop, not a latch cell, so check
# reports it below as a logic loop.
puts "elab: checking for latches"
yosys proc
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# Flatten, keeping memories as cells
yosys flatten
yosys opt_clean

# Reject loops and multiple drivers
puts "elab: checking loops and drivers"
yosys check -assert
yosys stat
puts "elab: passed"
