# =============================================================================
# synth.tcl : gatesyn synthesis of one block with tables by instance
# =============================================================================

# -----------------------------------------------------------------------------
# Arguments
# -----------------------------------------------------------------------------
# Words of the form NAME=VALUE. top, files (a flat list), out and libs (macros
# last) are needed.
array set opt {
  sdc "" defines "" params "" keep "" dont_use "" stages 0 threads 4 paths 5
}
foreach word $argv {
  set at [string first = $word]
  if {$at < 1} {
    error "synth.tcl: argument '$word' is not NAME=VALUE"
  }
  set opt([string range $word 0 [expr {$at - 1}]]) [string range $word [expr {$at + 1}] end]
}
foreach name {top files out libs} {
  if {![info exists opt($name)] || $opt($name) eq ""} {
    error "synth.tcl: $name= is missing"
  }
}
file mkdir $opt(out)
file mkdir $opt(out)/paths

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------
foreach lib $opt(libs) {
  read_liberty $lib
}
if {$opt(dont_use) ne ""} {
  set_dont_use $opt(dont_use)
}
set_thread_count $opt(threads)

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------
set includes {}
set sources {}
set list [open $opt(files)]
foreach word [split [read $list]] {
  if {$word eq ""} {
    continue
  } elseif {[string match +incdir+* $word]} {
    lappend includes [string range $word 8 end]
  } else {
    lappend sources $word
  }
}
close $list

set read_args [list -top $opt(top)]
foreach dir $includes {
  lappend read_args -include $dir
}
foreach define $opt(defines) {
  lappend read_args -define $define
}
foreach param $opt(params) {
  lappend read_args -parameter $param
}
read_rtl {*}$read_args $sources

# Registers keep the polarity of the source so that eqcheck can pair them.
set_design_rules -same_polarity
if {$opt(keep) ne ""} {
  set_keep_hierarchy $opt(keep)
}

if {$opt(sdc) ne ""} {
  read_sdc $opt(sdc)
}

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
if {$opt(stages)} {
  file delete -force $opt(out)/stages
  synthesize -stages $opt(out)/stages
} else {
  synthesize
}

write_netlist $opt(out)/netlist.v
report_results > $opt(out)/results.txt
report_cell_usage > $opt(out)/stat.txt
report_estimate > $opt(out)/estimate.txt

# -----------------------------------------------------------------------------
# Tables by instance
# -----------------------------------------------------------------------------
# Cells of kept modules are named INSTANCE/CELL, so the part before the last
# slash is the kept instance and the part before the first one is the unit.
proc instance_of {name} {
  set at [string last / $name]
  if {$at < 0} {
    return -
  }
  return [string range $name 0 [expr {$at - 1}]]
}

proc unit_of {name} {
  set at [string first / $name]
  if {$at < 0} {
    return -
  }
  return [string range $name 0 [expr {$at - 1}]]
}

array set flop_of {}
foreach cell [all_registers -cells] {
  if {![get_property $cell is_macro]} {
    set flop_of([get_full_name $cell]) 1
  }
}

array set cells {}
array set flops {}
array set macros {}
array set area {}
foreach cell [get_cells -hierarchical *] {
  set name [get_full_name $cell]
  set inst [instance_of $name]
  if {![info exists cells($inst)]} {
    set cells($inst) 0
    set flops($inst) 0
    set macros($inst) 0
    set area($inst) 0.0
  }
  incr cells($inst)
  set area($inst) [expr {$area($inst) + [get_property $cell area]}]
  if {[info exists flop_of($name)]} {
    incr flops($inst)
  } elseif {[get_property $cell is_macro]} {
    incr macros($inst)
  }
}

# Endpoints are register and macro data pins, and output ports for the top.
array set worst {}
array set tns {}
array set failing {}
array set ends {}
foreach pin [all_registers -data_pins] {
  set name [get_full_name $pin]
  set slack [get_property $pin slack_max]
  if {$slack >= 1e29} {
    continue
  }
  set cell [instance_of $name]
  lappend ends([unit_of $cell]) $pin
  set inst [instance_of $cell]
  if {![info exists worst($inst)] || $slack < $worst($inst)} {
    set worst($inst) $slack
  }
  if {$slack < 0} {
    set tns($inst) [expr {[info exists tns($inst)] ? $tns($inst) + $slack : $slack}]
    set failing($inst) [expr {[info exists failing($inst)] ? $failing($inst) + 1 : 1}]
  }
}
foreach port [all_outputs] {
  set slack [get_property $port slack_max]
  if {$slack >= 1e29} {
    continue
  }
  lappend ends(-) $port
  if {![info exists worst(-)] || $slack < $worst(-)} {
    set worst(-) $slack
  }
  if {$slack < 0} {
    set tns(-) [expr {[info exists tns(-)] ? $tns(-) + $slack : $slack}]
    set failing(-) [expr {[info exists failing(-)] ? $failing(-) + 1 : 1}]
  }
}

set table [open $opt(out)/instances.tsv w]
puts $table "instance\tcells\tflops\tmacros\tarea_um2\tworst_ps\ttns_ps\tfailing"
foreach inst [lsort [array names cells]] {
  set slack [expr {[info exists worst($inst)] ? [format %.1f $worst($inst)] : "-"}]
  set total [expr {[info exists tns($inst)] ? [format %.1f $tns($inst)] : "0.0"}]
  set count [expr {[info exists failing($inst)] ? $failing($inst) : 0}]
  puts $table [join [list $inst $cells($inst) $flops($inst) $macros($inst) \
    [format %.3f $area($inst)] $slack $total $count] \t]
}
close $table

# -----------------------------------------------------------------------------
# Whole design
# -----------------------------------------------------------------------------
set period [get_property [lindex [all_clocks] 0] period]
set design [open $opt(out)/design.tsv w]
puts $design "name\tvalue"
puts $design "top\t$opt(top)"
puts $design "period_ps\t$period"
puts $design "worst_ps\t[format %.1f [worst_slack -max]]"
puts $design "tns_ps\t[format %.1f [total_negative_slack -max]]"
puts $design "cells\t[llength [get_cells -hierarchical *]]"
puts $design "flops\t[array size flop_of]"
close $design

# -----------------------------------------------------------------------------
# Worst paths by unit
# -----------------------------------------------------------------------------
set paths [open $opt(out)/paths.tsv w]
puts $paths "unit\tslack_ps\tstartpoint\tendpoint"
foreach unit [lsort [array names ends]] {
  set file $opt(out)/paths/[string map {/ _ [ _ ] _} $unit].txt
  if {$unit eq "-"} {
    set file $opt(out)/paths/top.txt
  }
  report_checks -to $ends($unit) -path_count $opt(paths) > $file
  set report [open $file]
  set endpoint ""
  foreach line [split [read $report] \n] {
    if {[regexp {^Endpoint (\S+), slack (\S+)} $line -> endpoint slack]} {
      continue
    }
    if {$endpoint ne "" && [regexp {^Startpoint ([^,[:space:]]+)} $line -> start]} {
      puts $paths [join [list $unit [format %.1f $slack] $start $endpoint] \t]
      set endpoint ""
    }
  }
  close $report
}
close $paths
