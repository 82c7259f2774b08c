# Rows inside macro halos

# Where the halos of two macros overlap in one row and one halo ends inside the other, cut_rows
# starts a new segment at the inner halo's edge, inside the outer halo. The power grid does not
# reach rails inside a halo, so pdngen finds the segment unconnected and stops with PDN-0179. This
# step runs after tapcell and removes such segments.

# Check the settings
foreach name {MACRO_ROWS_HALO_X MACRO_ROWS_HALO_Y TAP_CELL_NAME} {
  if { ![info exists ::env($name)] || $::env($name) == "" } {
    error "halo_rows: $name is not set"
  }
}

set block [ord::get_db_block]
set halo_x [ord::microns_to_dbu $::env(MACRO_ROWS_HALO_X)]
set halo_y [ord::microns_to_dbu $::env(MACRO_ROWS_HALO_Y)]

# Collect the macro halos
set halos {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    set box [$inst getBBox]
    lappend halos [list [expr { [$box xMin] - $halo_x }] [expr { [$box yMin] - $halo_y }] \
      [expr { [$box xMax] + $halo_x }] [expr { [$box yMax] + $halo_y }]]
  }
}

# Find the rows that overlap a halo
set doomed {}
foreach row [$block getRows] {
  set box [$row getBBox]
  foreach halo $halos {
    lassign $halo xlo ylo xhi yhi
    if { [$box xMax] > $xlo && [$box xMin] < $xhi && [$box yMax] > $ylo && [$box yMin] < $yhi } {
      lappend doomed $row
      break
    }
  }
}

# Remove them with their endcaps and tapcells
# No other cell is placed yet, so any other instance in such a row stops the flow.
set sites 0
foreach row $doomed {
  set box [$row getBBox]
  foreach inst [$block getInsts] {
    if { ![$inst isPlaced] } {
      continue
    }
    set cell [$inst getBBox]
    if { [$cell xMin] >= [$box xMin] && [$cell xMax] <= [$box xMax]
         && [$cell yMin] >= [$box yMin] && [$cell yMax] <= [$box yMax] } {
      if { [[$inst getMaster] getName] != $::env(TAP_CELL_NAME) } {
        error "halo_rows: [$inst getName] is placed in row [$row getName] inside a macro halo"
      }
      odb::dbInst_destroy $inst
    }
  }
  puts "halo_rows: removing [$row getName] at ([ord::dbu_to_microns [$box xMin]],\
    [ord::dbu_to_microns [$box yMin]]) - ([ord::dbu_to_microns [$box xMax]],\
    [ord::dbu_to_microns [$box yMax]]), [$row getSiteCount] sites"
  incr sites [$row getSiteCount]
  odb::dbRow_destroy $row
}
puts "halo_rows: removed [llength $doomed] row segments inside macro halos, $sites sites"
