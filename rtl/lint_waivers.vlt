// =============================================================================
// lint_waivers.vlt : lint waivers, each with its reason
// =============================================================================

`verilator_config

// The package serves both builds, so each build leaves some of its constants
// and functions unused.
lint_off -rule UNUSEDPARAM -file "*/pz_pkg.sv"

// slang -Wno-missing-top  The package is linted alone until the first module lands.
