# The write buffer sits in a column at the left edge of the core, mirrored so
# that its pins face inward, and the reorder buffer in a column at the right
# edge. Macro pins are all on the left side, so the orientation decides which
# way each column's wires leave.

# SETTINGS
set edge_gap 4.32   ;# from the core edge, um
set column_gap 16.2 ;# between columns of one buffer, um
set row_gap 5.4     ;# between macros of one column, um

# The macro pins are short M4 stubs at the edge. With the pin edge at an
# arbitrary offset the router reached some of them from an M5 track inside the
# macro and left end-of-line faults against its M4 supply rails. The pin edge
# is placed at a fixed offset in the common pitch of the M3 and M5 tracks,
# chosen so that the M5 tracks lie alike in both orientations.
set track_pitch 0.144
set pin_edge_offset(MY) 0.044 ;# right edge, pins facing right
set pin_edge_offset(R0) 0.124 ;# left edge, pins facing left

# GEOMETRY
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {double([$core xMin]) / $dbu}]
set core_ly [expr {double([$core yMin]) / $dbu}]
set core_ux [expr {double([$core xMax]) / $dbu}]
set core_uy [expr {double([$core yMax]) / $dbu}]
set row_height 0.27

proc snap {value step} {
  return [expr {round($value / $step) * $step}]
}

proc snap_offset {value step offset} {
  return [expr {round(($value - $offset) / $step) * $step + $offset}]
}

# GROUPS
set groups [dict create wbuf {} rob {}]
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  if {[string match "*u_wbuf*" $name]} {
    dict lappend groups wbuf $inst
  } elseif {[string match "*u_rob*" $name]} {
    dict lappend groups rob $inst
  } else {
    error "macros.tcl: macro $name belongs to no known buffer"
  }
}

# PLACEMENT
# Each buffer fills columns from the core edge inward, centred vertically.
proc place_group {insts side} {
  global edge_gap column_gap row_gap core_lx core_ly core_ux core_uy row_height
  global track_pitch pin_edge_offset
  if {[llength $insts] == 0} {
    return
  }
  set insts [lsort -dictionary -command {apply {{a b} {
    string compare -nocase [$a getName] [$b getName]}}} $insts]
  set master [[lindex $insts 0] getMaster]
  set dbu [[ord::get_db_block] getDbUnitsPerMicron]
  set width [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]
  set pitch [snap [expr {$height + $row_gap}] $row_height]
  set per_column [expr {int(($core_uy - $core_ly - 2 * $edge_gap + $row_gap) / $pitch)}]
  set count [llength $insts]
  set columns [expr {($count + $per_column - 1) / $per_column}]
  set per_column [expr {($count + $columns - 1) / $columns}]
  set stack [expr {$per_column * $pitch - $row_gap}]
  set bottom [snap [expr {($core_ly + $core_uy - $stack) / 2}] $row_height]
  set index 0
  foreach inst $insts {
    set column [expr {$index / $per_column}]
    set row [expr {$index % $per_column}]
    if {$side eq "left"} {
      set x [expr {$core_lx + $edge_gap + $column * ($width + $column_gap)}]
      set orient MY
      set x [expr {[snap_offset [expr {$x + $width}] $track_pitch $pin_edge_offset(MY)] - $width}]
    } else {
      set x [expr {$core_ux - $edge_gap - $width - $column * ($width + $column_gap)}]
      set orient R0
      set x [snap_offset $x $track_pitch $pin_edge_offset(R0)]
    }
    set x [format %.3f $x]
    set y [expr {$bottom + $row * $pitch}]
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orient
    incr index
  }
}

place_group [dict get $groups wbuf] left
place_group [dict get $groups rob] right
