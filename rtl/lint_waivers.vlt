`verilator_config
// Lint waivers for Verilator, one rule per line with its reason

// Package constants serve every unit, so any one build leaves some unused
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/tk_pkg.sv"
// Link constants serve both directions, so one module as top leaves some unused
lint_off -rule UNUSEDPARAM -file "*rtl/redund/tk_xs_pkg.sv"
