# =============================================================================
# signoff.tcl : routed timing by corner and unrouted nets
# =============================================================================
# Run by the flow's run target after the final stage. Writes CTC_SIGNOFF_TSV
# and CTC_SIGNOFF_PATHS.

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
# Fast-corner hold through XOR2 and XNOR2
# -----------------------------------------------------------------------------
# Their fast-corner timing groups are folded copies (scripts/fold_fast_arcs.py),
# so the worst hold paths through them are listed, one per endpoint.
set parity_cells [get_cells -hierarchical -filter "ref_name =~ XOR2* || ref_name =~ XNOR2*"]
puts $table "BC_hold_xor_cells\t[llength $parity_cells]"

set paths_table [open $::env(CTC_SIGNOFF_PATHS) w]
puts $paths_table "slack_ps\tcell\tstartpoint\tendpoint"
if {[llength $parity_cells] > 0} {
  set parity_pins [get_pins -of_objects $parity_cells -filter "direction == output"]
  set ends [find_timing_paths -path_delay min -corner BC -through $parity_pins \
              -group_path_count 10 -endpoint_path_count 1]
  set rows {}
  foreach end $ends {
    set through ""
    foreach point [get_property $end points] {
      set pin [get_property $point pin]
      if {[get_property $pin is_port]} {
        continue
      }
      set master [get_property [get_cells -of_objects $pin] ref_name]
      if {[string match XOR2* $master] || [string match XNOR2* $master]} {
        set through "[get_full_name [get_cells -of_objects $pin]] ($master)"
        break
      }
    }
    lappend rows [list [expr {[$end slack] * 1e12}] $through \
                    [get_full_name [get_property $end startpoint]] [get_full_name [$end pin]]]
  }
  set rows [lsort -real -index 0 $rows]
  foreach row [lrange $rows 0 9] {
    puts $paths_table [format "%.1f\t%s\t%s\t%s" {*}$row]
  }
  if {[llength $rows] > 0} {
    puts $table [format "BC_hold_xor_ws_ps\t%.1f" [lindex $rows 0 0]]
  } else {
    puts $table "BC_hold_xor_ws_ps\tunconstrained"
  }
}
close $paths_table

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
