`verilator_config

// The shared package also defines the iterative path's widths and the software-visible register fields,
// which the hard-path units do not all use
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/acf_pkg.sv"

// PHI_FRAC_BITS gives the scale of the phi tables for the reader, and no RTL arithmetic needs it
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/acf_phi_tables_pkg.sv" -match "*PHI_FRAC_BITS*"
