`verilator_config

// The shared package also defines the iterative path's widths and the software-visible register fields,
// which the hard-path units do not all use
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/acf_pkg.sv"
