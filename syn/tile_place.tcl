# ============================================================================
# tile_place.tcl : register-file tiles of a block in column pairs
# ============================================================================
# Read by the flow as MACRO_PLACEMENT_TCL, so the macro placer finds no
# unplaced macro. Every signal pin of a tile is on its left edge (M4), so
# tiles stand in columns back to back, R0 beside MY, and each column faces
# a channel of standard cells. Tiles are taken in name order, so the rows of
# one RAM fill one pair. JL2_TILE_COLUMN sets the tiles per column.

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]

set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_w  [expr {[$core dx] / double($dbu)}]
set core_h  [expr {[$core dy] / double($dbu)}]

# Tiles
set tiles {}
set tile_w 0.0
set tile_h 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  lappend tiles [$inst getName]
  set tile_w [expr {max($tile_w, [$master getWidth] / double($dbu))}]
  set tile_h [expr {max($tile_h, [$master getHeight] / double($dbu))}]
}
set tiles [lsort -dictionary $tiles]
set count [llength $tiles]
if {$count == 0} {
  puts "tile_place: no tiles"
  return
}

# Columns
# place_macro snaps each tile to the grid, which can pull two tiles placed
# back to back into each other, so a pair keeps a small gap between them.
set gap      [lindex $::env(MACRO_PLACE_HALO) 1]
set back_gap 0.5
set per_column [expr {min($::env(JL2_TILE_COLUMN), $count)}]
set columns [expr {($count + $per_column - 1) / $per_column}]
set pairs   [expr {($columns + 1) / 2}]
set column_h [expr {$per_column * $tile_h + ($per_column - 1) * $gap}]
set slot_w   [expr {$core_w / $pairs}]
set channel  [expr {$slot_w - 2 * $tile_w - $back_gap}]

if {$column_h > $core_h - 2 * $gap || $channel < 4 * $gap} {
  error [format "tile_place: %d tiles in %d columns of %d do not fit a core of %.1f x %.1f um" \
    $count $columns $per_column $core_w $core_h]
}
puts [format "tile_place: %d tiles, %d columns of %d, channel %.1f um" \
  $count $columns $per_column $channel]

set bottom [expr {$core_ly + ($core_h - $column_h) / 2}]

# Placement
set index 0
foreach name $tiles {
  set column [expr {$index / $per_column}]
  set row    [expr {$index % $per_column}]
  set pair   [expr {$column / 2}]
  set x [expr {$core_lx + $pair * $slot_w + $channel / 2 + ($column % 2) * ($tile_w + $back_gap)}]
  set y [expr {$bottom + $row * ($tile_h + $gap)}]
  set orient [expr {$column % 2 ? "MY" : "R0"}]
  place_macro -macro_name $name -location [list $x $y] -orientation $orient
  incr index
}
