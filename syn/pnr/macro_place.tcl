# =============================================================================
# macro_place.tcl : register files at the core edge
# =============================================================================
# Sourced before the macro placer, which places the other macros around these.

# The register file has its pins on one long edge, within 0.1 um of its M4
# obstruction. Where that edge faced another macro across the 2 um halo, the
# router could only reach the pins from the gap and left spacing and short
# violations there. The register files therefore stand in one column at the
# right edge of the core with the pins towards the core, and a channel that
# global placement keeps clear runs in front of the pins.

# The channel is a soft blockage, because the end caps and taps of the cut
# rows stand in it, and a hard or partial one fails the placement check.

# The pins also sit between the macro's own M4 supply rails. Where an M5
# track crosses the pin strip, the router drops a via onto the pins and its
# M4 cover breaks spacing to those rails, so the column is moved left in M3
# track steps until no M5 track crosses the strip. The core edge, and with
# it the track phase, moves with the design's area.

set regfile_master  fakeregfile_128x64
set regfile_gap     4.32
set regfile_channel 6.0

set block [ord::get_db_block]
set core  [$block getCoreArea]
set core_right [ord::dbu_to_microns [$core xMax]]
set core_top   [ord::dbu_to_microns [$core yMax]]

# -----------------------------------------------------------------------------
# Register files
# -----------------------------------------------------------------------------
set regfiles {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] eq $regfile_master} {
    lappend regfiles [$inst getName]
  }
}
set regfiles [lsort $regfiles]

set master [[ord::get_db] findMaster $regfile_master]
set height [ord::dbu_to_microns [$master getHeight]]

# -----------------------------------------------------------------------------
# Column position
# -----------------------------------------------------------------------------
proc track_x {block layer} {
  return [[$block findTrackGrid [[ord::get_db_tech] findLayer $layer]] getGridX]
}

proc track_crosses {tracks left depth} {
  foreach x $tracks {
    if {$x >= $left && $x <= $left + $depth} {
      return 1
    }
  }
  return 0
}

set pin_depth 0
foreach mterm [$master getMTerms] {
  if {[$mterm getSigType] in {POWER GROUND}} {
    continue
  }
  foreach mpin [$mterm getMPins] {
    foreach box [$mpin getGeometry] {
      set pin_depth [expr {max($pin_depth, [$box xMax])}]
    }
  }
}

set m3_x     [track_x $block M3]
set m3_pitch [expr {[lindex $m3_x 1] - [lindex $m3_x 0]}]
set m5_x     [track_x $block M5]

set column_left [expr {[$core xMax] - [$master getWidth]}]
for {set step 0} {[track_crosses $m5_x $column_left $pin_depth]} {incr step} {
  if {$step == 8} {
    error "macro_place.tcl: an M5 track crosses the register file pins at every column position tried"
  }
  set column_left [expr {$column_left - $m3_pitch}]
}
set column_left [ord::dbu_to_microns $column_left]

# -----------------------------------------------------------------------------
# Placement
# -----------------------------------------------------------------------------
# R0 keeps the pins on the left edge, which faces the core here
set top $core_top
foreach name $regfiles {
  set bottom [expr {$top - $height}]
  place_macro -macro_name $name -location [list $column_left $bottom] -orientation R0
  set top [expr {$bottom - $regfile_gap}]
}

# -----------------------------------------------------------------------------
# Pin channel
# -----------------------------------------------------------------------------
if {[llength $regfiles] > 0} {
  set left   $core_right
  set bottom $core_top
  foreach name $regfiles {
    set box [[$block findInst $name] getBBox]
    set left   [expr {min($left, [ord::dbu_to_microns [$box xMin]])}]
    set bottom [expr {min($bottom, [ord::dbu_to_microns [$box yMin]])}]
  }
  create_blockage -soft -region [list [expr {$left - $regfile_channel}] [expr {$bottom - 2.0}] $left $core_top]
}
