`verilator_config

// Waivers of Verilator lint, each with its reason

// The reset synchronizer shifts its chain on the clock and clears it
// asynchronously, and its last stage is the block's asynchronous reset.
// That is the synchronizer's purpose, not a mixed reset.
lint_off -rule SYNCASYNCNET -file "*rtl/hdq_rst_sync.sv"

// The package also holds the definitions that the burst trigger block shares
// with the instance. The instance build does not use these two.
lint_off -rule UNUSEDPARAM -file "*rtl/hdq_pkg.sv" -match "*'INSTANCE_WIDTH'"
lint_off -rule UNUSEDPARAM -file "*rtl/hdq_pkg.sv" -match "*'BURST_LEVELS'"

// The package's width-generic helpers are classes inside it, and Verilator
// asks for a class's name to match its file as if it stood alone.
lint_off -rule DECLFILENAME -file "*rtl/hdq_pkg.sv" -match "*CLASS name*"
// The snapshot definitions are shared by the lanes, the snapshot unit, control, the
// scheduler and the testbench. Limits and latencies that only assertions and tests
// read are kept here too, so that every side uses one definition.
lint_off -rule UNUSEDPARAM -file "*rtl/hdq_pkg.sv" -match "*'SNAP_*'"
lint_off -rule UNUSEDPARAM -file "*rtl/hdq_pkg.sv" -match "*'WAVE_*'"
lint_off -rule UNUSEDPARAM -file "*rtl/hdq_pkg.sv" -match "*'REG_SNAP_*'"
lint_off -rule UNUSEDPARAM -file "*rtl/hdq_pkg.sv" -match "*'REG_WAVE_*'"
