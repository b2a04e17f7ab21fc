`verilator_config

// Testbench code widens counts into 64-bit compares and messages on purpose.
lint_off -rule WIDTHEXPAND -file "*dv/tb/*"
lint_off -rule WIDTHEXPAND -file "*dv/tests/*"

// Monitors and drivers keep per-cycle state in blocking assignments, read
// only by later statements of the same process.
lint_off -rule BLKSEQ -file "*dv/tb/*"

// Register fields and read results are kept whole, though a test uses a part.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/*"
lint_off -rule UNUSEDPARAM -file "*dv/tb/hdq_regs_pkg.sv"

// The parameter file reader is a small class inside the utility package.
lint_off -rule DECLFILENAME -file "*dv/tb/hdq_tb_pkg.sv"

// pair() builds a PAIR(p) value, as the flight procedures write it.
lint_off -rule SIMILARNAME -file "*dv/tb/hdq_regs_pkg.sv"

// The APB requester class drives the interface through a virtual handle.
lint_off -rule UNDRIVEN -file "*dv/tb/hdq_tb_apb_if.sv"
