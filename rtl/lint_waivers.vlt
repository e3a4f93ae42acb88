`verilator_config
// Waivers for verilator -Wall, each with its reason.
