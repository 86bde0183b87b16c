`verilator_config
// Waivers for the shipped build, each with its reason.

// The package is the project's one list of widths and codes; the testbench,
// the C header and later units use some constants that the RTL does not.
lint_off -rule UNUSEDPARAM -file "*rtl/sby_pkg.sv"

// The clock-enable vector is sampled by the testbench to count enabled flops.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sby_top.sv" -match "*clk_en*"

// The lane framer derives its own CTRL_TYPE_LSB, which equals the package's.
lint_off -rule VARHIDDEN -file "*rtl/sby_lane_framer.sv" -match "*CTRL_TYPE_LSB*"
