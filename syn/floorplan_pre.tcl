# Before placement the reset tree is one unbuffered net, so its recovery
# checks are left out of the floorplan's timing repair. floorplan_post.tcl
# takes the exception back before the constraints are written for placement.
set_false_path -to [all_registers -async_pins]
