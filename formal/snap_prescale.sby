# Snapshot record control from reset, every input free: the armed prescale is loaded at an
# arming before a fill start or a counting decision reads it, and the prescale count is loaded
# at a fill start before a decision counts, so neither reset value is ever read. The latest
# arming reaches its fill start at the first tap_start after it if it falls in a tap_start
# cycle and at the second otherwise, with the mode it took. Unbounded, by property directed
# reachability.
[tasks]
prove

[options]
prove: mode prove

[engines]
prove: abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS hdq_pkg.sv hdq_snap_flag.sv hdq_snap_window.sv hdq_snap_decide.sv hdq_snap_record.sv hdq_snap_record_formal.sv --top hdq_snap_record_formal
prep -top hdq_snap_record_formal

[files]
../rtl/hdq_pkg.sv
../rtl/hdq_snap_flag.sv
../rtl/hdq_snap_window.sv
../rtl/hdq_snap_decide.sv
../rtl/hdq_snap_record.sv
hdq_snap_record_formal.sv
