`verilator_config
// Waivers for the shipped build, each with its reason.
