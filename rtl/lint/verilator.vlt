`verilator_config
/* ============================================================================
   verilator.vlt : lint waivers, each with its reason
   ============================================================================ */

// The name field functions take a whole line name and read a slice of it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/tsp_pkg.sv"

// Package widths serve every unit, and not every build uses each one.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/tsp_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/tsp_slice_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/tsp_adv_pkg.sv"

// Assertions sample every reset in disable iff, which counts as a synchronous use of an asynchronous reset.
lint_off -rule SYNCASYNCNET
