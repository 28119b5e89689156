// =============================================================================
// lint_waivers.vlt : Verilator lint waivers
// =============================================================================
// Every waiver names its rule, its file and, where possible, its lines, and
// the comment line above it gives the reason.

`verilator_config
