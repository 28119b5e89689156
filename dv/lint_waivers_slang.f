// =============================================================================
// lint_waivers_slang.f : slang lint waivers
// =============================================================================
// One -Wno option or --suppress-warnings path per line, each after a comment
// line that gives the reason.
