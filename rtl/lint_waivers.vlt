`verilator_config
// Lint waivers for the whole-design -Wall run, each with its reason.
