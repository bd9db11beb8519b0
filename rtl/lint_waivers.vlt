`verilator_config

// Package constants are shared by every unit, and each build uses only some
lint_off -rule UNUSEDPARAM -file "*rtl/qz_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/qz_ecc_pkg.sv"
