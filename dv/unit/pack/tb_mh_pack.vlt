`verilator_config
// The unit build sees the whole type package but uses only part of it
lint_off -rule UNUSEDPARAM -file "*mh_pkg.sv"
