// =============================================================================
// coverage_waivers.vlt : code left out of line and branch coverage
// =============================================================================
// Only code that no test can reach is waived. Every waiver gives its reason,
// and those on lines give the text of the first waived line ("text:", with
// "... END" for the last line of a range). The waivers are read by the
// coverage build alone.
//
// Line numbers go stale when the RTL above them changes. make coverage then
// stops at its plan step and names the line where the text now stands, and
// "scripts/coverage.py waivers --refresh" moves every stale range to its text.

`verilator_config

// Testbenches, checkers and macro models, whose covergroups still count
coverage_off -file "dv/*"

// The simulator's own std package (process, semaphore) of the testbench
coverage_off -file "*/verilated_std.sv"

// The constant function runs only while the design is elaborated.
// text: function integer clog2; ... endfunction
coverage_off -file "rtl/ctc_scanmon.v" -lines 65-77

// The constant function runs only while the design is elaborated.
// text: function integer clog2; ... endfunction
coverage_off -file "rtl/ctc_scanmon_engine.v" -lines 49-61

// The state register holds only the six named states after reset.
// text: default: word = {WORD_W{1'b0}};
coverage_off -file "rtl/ctc_pack.v" -lines 299

// The state register holds only the six named states after reset.
// text: default: state_reg <= S_HDR0;
coverage_off -file "rtl/ctc_pack.v" -lines 337

// The read state register holds only its three named states after reset.
// text: default: rd_state_reg <= RD_IDLE;
coverage_off -file "rtl/ctc_scanmon.v" -lines 681

// The record has as many slots as a group has channels (32), so every slot
// index is below GROUP and the else arm is never taken. The simulator places
// the else arm on the line of the if, so both arms are waived.
// text: if (item < GROUP) begin
coverage_off -file "rtl/ctc_deskew_compact.v" -lines 221

// Every commit delay of the shared definitions is a constant, so each
// selection keeps one side (the counted side, but the immediate side for the
// edge group). Both sides stand on one line and are waived together.
// text: assign o_load_edge = ... assign o_load_scan =
coverage_off -file "rtl/ctc_cfg_commit.v" -lines 114-117
