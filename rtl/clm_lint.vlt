`verilator_config

// the package holds constants for both builds and the testbenches, so no single build uses all of them
lint_off -rule UNUSEDPARAM -file "*rtl/clm_pkg.sv"
