`verilator_config
/* ============================================================================
   coverage.vlt : coverage exclusions, each with its reason
   ============================================================================ */

// The testbench is not the product.
coverage_off -file "*dv/*"

// Simulation models of the ASAP7 macros stand in for hard macros.
coverage_off -file "*rtl/macros/*"
