`verilator_config
// the package serves every unit, and a unit linted alone reads only some of
// its parameters
lint_off -rule UNUSEDPARAM -file "*rtl/common/mgz_pkg.sv"
// the bit deinterleaver linted alone reads the demapper's package as well
lint_off -rule UNUSEDPARAM -file "*rtl/demap/mgz_demap_pkg.sv"
