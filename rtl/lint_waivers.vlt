`verilator_config
// Lint waivers, one per line, each with its reason
