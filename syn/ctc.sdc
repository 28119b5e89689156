# ===========================================================================
# ctc.sdc : core clock and port constraints
# ===========================================================================

# ---------------------------------------------------------------------------
# Core clock, 400.8 MHz (units are picoseconds)
# ---------------------------------------------------------------------------
set clk_period 2495
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 40 [get_clocks clk]

# ---------------------------------------------------------------------------
# Port delays
# ---------------------------------------------------------------------------
set data_inputs  [all_inputs -no_clocks]
set data_outputs [all_outputs]

# A unit laid out alone (CTC_UNIT_PORTS in the environment) faces the
# registers of its neighbours rather than the pads. Those neighbours share the
# chip's clock tree, so its ports are timed from the clock's arrival at one of
# its own registers, at each corner, on the earliest and latest side alike.
# A fixed latency would fit one corner only, because the tree's latency at
# the fast corner is about half of that at the slow one. Outside the unit a path takes at most a
# fifth of the period and at least 50 ps. The paths between units are timed
# whole in the synthesis of the full design.
if {[info exists ::env(CTC_UNIT_PORTS)] && $::env(CTC_UNIT_PORTS) ne ""} {
  set reference ""
  foreach pin [all_registers -edge_triggered -clock_pins] {
    if {![get_property [get_cells -of_objects $pin] is_memory]} {
      set reference $pin
      break
    }
  }
  if {$reference eq ""} {
    error "ctc.sdc: a unit with no register has no reference for its ports"
  }
  set port_clock [list -clock clk -reference_pin $reference]
  set port_max [expr {$clk_period / 5}]
  set port_min 50
} else {
  set port_clock [list -clock clk]
  set port_max 1000
  set port_min 100
}

set_input_delay  {*}$port_clock -max $port_max $data_inputs
set_input_delay  {*}$port_clock -min $port_min $data_inputs
set_output_delay {*}$port_clock -max $port_max $data_outputs
set_output_delay {*}$port_clock -min $port_min $data_outputs

set_load 4 $data_outputs

# ---------------------------------------------------------------------------
# Exceptions
# ---------------------------------------------------------------------------
# SCL and SDA are asynchronous and enter through the two-flop synchronizer,
# so only the first flop's own timing matters.
# Neither port exists on a unit laid out alone.
set i2c_inputs [get_ports -quiet {i_scl i_sda}]
if {[llength $i2c_inputs] > 0} {
  set_false_path -from $i2c_inputs
}
