`verilator_config

// Lint waivers, each under the line that gives its reason

// The package holds the constants of every unit and configuration, and a build
// of one engine or of the units landed so far does not read them all
lint_off -rule UNUSEDPARAM -file "*rtl/common/sb_pkg.sv"

// The five engine modules share one body, which is included, so its module
// names are those of the files that include it
lint_off -rule DECLFILENAME -file "*rtl/top/sb_cache_engine.svh"
