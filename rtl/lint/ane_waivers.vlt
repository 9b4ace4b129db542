`verilator_config
// Waivers for the lint target, each with its reason
