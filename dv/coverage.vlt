`verilator_config

// The points of a package function are written to no coverage data, yet every
// inlined call still counts them, and the Galois-field multiplies of the RS
// decoder then cost a coverage run several times its plain run. The packages
// are left uninstrumented, which removes no point from the figures.
coverage_off -file "*rtl/hbl_gf_pkg.sv"
coverage_off -file "*rtl/hbl_pkg.sv"
coverage_off -file "*rtl/hbl_regs_pkg.sv"
