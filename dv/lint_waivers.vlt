// =============================================================================
// lint_waivers.vlt : Verilator lint waivers
// =============================================================================
// Every waiver names its rule, its file and, where possible, its lines, and
// the comment line above it gives the reason.

`verilator_config

// The timing unit's current BCID and the deskew unit's map crossing index are
// outputs that no unit at the top consumes; their pins are left open.
lint_off -rule PINCONNECTEMPTY -file "*rtl/ctc_top.v" -match "*o_bcid*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/ctc_top.v" -match "*m_map_xing*"
