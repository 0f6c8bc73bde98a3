`verilator_config

// Lint waivers, each under the line that gives its reason
