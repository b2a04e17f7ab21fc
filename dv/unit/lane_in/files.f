rtl/hdq_pkg.sv
rtl/hdq_frame_align.sv
rtl/hdq_lane_in.sv
dv/unit/lane_in/tb.sv
