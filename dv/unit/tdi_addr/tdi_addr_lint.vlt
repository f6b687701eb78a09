`verilator_config

// the unit's package names constants for every file of the unit, and the
// address generator and read-out alone use only a few of them
lint_off -rule UNUSEDPARAM -file "*/tdi/mgz_tdi_pkg.sv"
