// =============================================================================
// lint_waivers_slang.f : slang lint waivers
// =============================================================================
// One -Wno option or --suppress-warnings path per line, each after a comment
// line that gives the reason.
// The top leaves two unit outputs open on purpose: the timing unit's current
// BCID and the deskew unit's map crossing index, which only the units' own
// checkers and tests observe.
-Wno-empty-output-connection
