`verilator_config
// Lint waivers for Verilator, one rule per line with its reason

// Package constants serve every unit, so any one build leaves some unused
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/tk_pkg.sv"
// The scrub base addresses are written as 7-bit literals into 32-bit localparams on purpose, to show the scrub address width
lint_off -rule WIDTHEXPAND -file "*rtl/pkg/tk_pkg.sv" -match "*SCRUB_*_BASE*"
