# =============================================================================
# signoff.tcl : routed timing by corner and unrouted nets
# =============================================================================
# Run by the flow's run target after the final stage. Writes CTC_SIGNOFF_TSV.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

set table [open $::env(CTC_SIGNOFF_TSV) w]
puts $table "name\tvalue"

# -----------------------------------------------------------------------------
# Slack by corner
# -----------------------------------------------------------------------------
# The figures come in seconds and are written in picoseconds.
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check side} {setup max hold min} {
    set worst [sta::worst_slack_scene $scene $side]
    set total [sta::total_negative_slack_scene_cmd $scene $side]
    puts $table [format "%s_%s_ws_ps\t%.1f" $corner $check [expr {$worst * 1e12}]]
    puts $table [format "%s_%s_tns_ps\t%.1f" $corner $check [expr {$total * 1e12}]]
  }
}

# -----------------------------------------------------------------------------
# Nets
# -----------------------------------------------------------------------------
set block [ord::get_db_block]
set signal 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $table "signal_nets\t$signal"
puts $table "unrouted_nets\t$unrouted"

set cells 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isFiller] && [[$inst getMaster] getType] ne "CORE_WELLTAP"} {
    incr cells
  }
}
puts $table "cells\t$cells"
close $table
