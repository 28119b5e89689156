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
set width  [ord::dbu_to_microns [$master getWidth]]
set height [ord::dbu_to_microns [$master getHeight]]

# R0 keeps the pins on the left edge, which faces the core here
set top $core_top
foreach name $regfiles {
  set bottom [expr {$top - $height}]
  place_macro -macro_name $name -location [list [expr {$core_right - $width}] $bottom] -orientation R0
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
