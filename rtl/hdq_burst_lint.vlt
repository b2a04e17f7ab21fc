`verilator_config

// Waivers of Verilator lint for the burst trigger block, each with its reason

// The block imports the instance's package for the feed, trigger and APB
// types alone, so the instance's own constants go unused in its build.
lint_off -rule UNUSEDPARAM -file "*rtl/hdq_pkg.sv"
