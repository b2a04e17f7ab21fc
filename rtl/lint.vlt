`verilator_config

// Waivers of Verilator lint, each with its reason

// The reset synchronizer shifts its chain on the clock and clears it
// asynchronously, and its last stage is the block's asynchronous reset.
// That is the synchronizer's purpose, not a mixed reset.
lint_off -rule SYNCASYNCNET -file "*rtl/hdq_rst_sync.sv"
