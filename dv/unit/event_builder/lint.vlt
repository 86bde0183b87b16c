`verilator_config
// The shared package serves every unit, so one unit alone leaves most of
// its constants unused.
lint_off -rule UNUSEDPARAM -file "*sby_pkg.sv"
