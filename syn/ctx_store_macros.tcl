# ============================================================================
# ctx_store_macros.tcl : register-file rows of lbp_ctx_store
# ============================================================================

# ----------------------------------------------------------------------------
# Tiles
# ----------------------------------------------------------------------------
# The observable and prior register files drive output ports straight from
# their read data, and every pin of such a tile sits on one side. The tiles
# are placed in two rows along the bottom and top of the core, in pairs
# whose pin sides face a channel that runs to the die edge, so each tile's
# read data has a short wire to its ports. Pairs abut back to back. The
# segment RAMs are left to the macro placer.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

set tiles {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] eq "fakeregfile_32x46"} {
    lappend tiles [list [$inst getName] $inst]
  }
}

# Column by column, then the prior tiles. Every group writes the same word,
# and each tile column takes its own 46 bits of it, so the tiles of one
# column sit together and each slice of the write data stays local.
proc tile_key {name} {
  regexp {g_tile_col\\?\[(\d+)\\?\]} $name -> column
  if {[regexp {g_obs\\?\[(\d+)\\?\]} $name -> group]} {
    return [expr {$column * 100 + $group}]
  }
  return [expr {10000 + $column}]
}
set tiles [lsort -command {apply {{a b} {
  expr {[tile_key [lindex $a 0]] - [tile_key [lindex $b 0]]}
}}} $tiles]

# ----------------------------------------------------------------------------
# Slots
# ----------------------------------------------------------------------------
set master [[lindex [lindex $tiles 0] 1] getMaster]
set tile_w [$master getWidth]
set tile_h [$master getHeight]
set channel [expr {round(16.0 * $dbu)}]
set margin [expr {round(3.0 * $dbu)}]
set pair_w [expr {2 * $tile_w + $channel}]

set x0 [expr {[$core xMin] + $margin}]
set x1 [expr {[$core xMax] - $margin}]
set pairs [expr {($x1 - $x0) / $pair_w}]
set x0 [expr {$x0 + (($x1 - $x0) - $pairs * $pair_w) / 2}]

# Tile edges on the site grid of the rows
set site_w [[[lindex [$block getRows] 0] getSite] getWidth]
set channel [expr {$channel - $channel % $site_w}]
set tile_pitch [expr {$tile_w + ($site_w - $tile_w % $site_w) % $site_w}]
set pair_w [expr {2 * $tile_pitch + $channel}]
set x0 [expr {$x0 - ($x0 - [$core xMin]) % $site_w}]

# Tile rows on the M4 tracks. The signal pins of a tile lie on M4 at the
# track pitch, so a tile off that grid leaves every pin between two tracks,
# where the detailed router cannot reach it (DRT-0255).
set m4 [[[ord::get_db] getTech] findLayer M4]
set m4_pitch [$m4 getPitch]
set m4_track [lindex [[$block findTrackGrid $m4] getGridY] 0]
foreach mterm [$master getMTerms] {
  if {[$mterm getSigType] eq "SIGNAL"} {
    set pin_box [[lindex [$mterm getMPins] 0] getBBox]
    set pin_y [expr {([$pin_box yMin] + [$pin_box yMax]) / 2}]
    break
  }
}
proc on_track {y} {
  global pin_y m4_track m4_pitch
  return [expr {$y - ($y + $pin_y - $m4_track) % $m4_pitch}]
}

set y_bottom [on_track [expr {[$core yMin] + $margin}]]
set y_top [on_track [expr {[$core yMax] - $margin - 2 * $tile_h}]]

# A slot is x, y and orientation, pair by pair, both tiles of a row level
# before the next level
set slots {}
foreach y [list $y_bottom $y_top] {
  for {set pair 0} {$pair < $pairs} {incr pair} {
    set x [expr {$x0 + $pair * $pair_w}]
    foreach level {0 1} {
      set row_y [expr {$y + $level * $tile_h}]
      lappend slots [list $x $row_y MY]
      lappend slots [list [expr {$x + $tile_pitch + $channel}] $row_y R0]
    }
  }
}
if {[llength $slots] < [llength $tiles]} {
  error "ctx_store_macros: [llength $tiles] tiles, [llength $slots] slots"
}

# ----------------------------------------------------------------------------
# Placement
# ----------------------------------------------------------------------------
set index 0
foreach tile $tiles {
  lassign [lindex $slots $index] x y orientation
  set inst [lindex $tile 1]
  $inst setOrient $orientation
  $inst setLocation $x $y
  set box [$inst getBBox]
  $inst setLocation [expr {2 * $x - [$box xMin]}] [expr {2 * $y - [$box yMin]}]
  $inst setPlacementStatus FIRM
  incr index
}
puts "ctx_store_macros: [llength $tiles] register files placed in $pairs pairs a row"
