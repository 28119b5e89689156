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

set_input_delay  -clock clk -max 1000 $data_inputs
set_input_delay  -clock clk -min 100  $data_inputs
set_output_delay -clock clk -max 1000 $data_outputs
set_output_delay -clock clk -min 100  $data_outputs

set_load 4 $data_outputs

# ---------------------------------------------------------------------------
# Exceptions
# ---------------------------------------------------------------------------
# SCL and SDA are asynchronous and enter through the two-flop synchronizer,
# so only the first flop's own timing matters.
set_false_path -from [get_ports {i_scl i_sda}]
