# Mutant row reader for eqy

# Take the row, the side and the top
lassign $argv row side top
set extra [lrange $argv 3 end]
if {$side ni {gold gate} || $top eq {}} {
  error "usage: tcl dof_mutant_read.tcl ROW gold|gate TOP \[FILE ...\]"
}

# Find the row
set row_fields {}
set table [open dv/mutants/mutants.tsv]
foreach entry [split [read $table] "\n"] {
  set fields [split $entry "\t"]
  if {[lindex $fields 0] eq $row} {
    set row_fields $fields
  }
}
close $table
if {[llength $row_fields] < 8} {
  error "mutant row $row is not in dv/mutants/mutants.tsv"
}
lassign $row_fields id unit target number kind old new

# Check the row against its line
# Both sides check it, so a row whose line has moved fails the proof instead of comparing the
# wrong line.
set source [open $target]
set lines [split [read $source] "\n"]
close $source
set index [expr {$number - 1}]
set current [lindex $lines $index]
if {[string trim $current] ne $old} {
  error "mutant row $row: line $number of $target no longer reads '$old'"
}

# Collect the shipped sources
set files {}
set list [open rtl/dof_top.f]
foreach entry [split [read $list] "\n"] {
  regsub {//.*$} $entry {} entry
  set entry [string trim $entry]
  if {$entry ne {}} {
    lappend files $entry
  }
}
close $list
set position [lsearch -exact $files $target]
if {$position < 0} {
  error "mutant row $row: $target is not listed in rtl/dof_top.f"
}

# Plant the fault in a temporary copy
# The copy is made in the system temporary folder and deleted once read, so a faulty design
# file never stands in the tree.
set copy {}
if {$side eq "gate"} {
  regexp {^\s*} $current indent
  lset lines $index "$indent$new"
  set channel [file tempfile copy mutant_row${row}.sv]
  puts -nonewline $channel [join $lines "\n"]
  close $channel
  lset files $position $copy
  puts "mutant row $row: '$new' planted at $target:$number in $copy"
} else {
  puts "mutant row $row: reading $target unchanged"
}

# Read the design
try {
  yosys read_slang --top $top {*}$files {*}$extra
} finally {
  if {$copy ne {}} {
    file delete $copy
  }
}
