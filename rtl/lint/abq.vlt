`verilator_config
// Lint waivers of the shipped build, each under a comment giving its reason
