// Lint waivers, each with its reason
`verilator_config

// The shared packages also serve the testbench and the register header, so a
// build does not use every constant in them.
lint_off -rule UNUSEDPARAM -file "*rtl/iw_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/iw_regs_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/iw_alloc_pkg.sv"
