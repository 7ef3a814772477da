`verilator_config

// The common package holds every unit's constants; the register port uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/tsh_pkg.sv"
