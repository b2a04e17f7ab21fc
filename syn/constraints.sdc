# Timing constraints of hdq_top
#
# Times are in picoseconds, the unit of the ASAP7 standard-cell libraries,
# which are read first. Port delays are those of the port timing table in the
# block's interface specification.

set clock_period 2222

create_clock -name clk -period $clock_period [get_ports clk]

# Clock uncertainty for the PLL's jitter and the skew between this block's
# clock root and that of the logic at its ports, which the block's own tree
# does not see
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Every input is driven by a BUFx4 of the ASIC's logic, and every output
# drives 4 fF (a few gate inputs and a short wire)
set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# Port budgets: ports, minimum and maximum delay in ps
set adc_ports [get_ports {adc_data[*] adc_ovr[*] adc_frame[*] adc_valid[*]}]
set apb_ports [get_ports {psel penable pwrite paddr[*] pwdata[*] pstrb[*] pprot[*]}]
set slow_inputs [get_ports {utc_valid utc_word[*] instance_id[*]}]
set stream_inputs [get_ports tready]
set burst_inputs [get_ports {burst_trigger[*]}]
set apb_outputs [get_ports {prdata[*] pready pslverr irq}]
set stream_outputs [get_ports {tdata[*] tvalid tlast}]
set burst_outputs [get_ports {burst_feed[*]}]

foreach {ports min_delay max_delay} [list \
    $adc_ports 100 700 \
    $apb_ports 100 900 \
    $slow_inputs 100 900 \
    $stream_inputs 100 800 \
    $burst_inputs 100 1000] {
  set_input_delay -clock clk -min $min_delay $ports
  set_input_delay -clock clk -max $max_delay $ports
}

foreach {ports min_delay max_delay} [list \
    $apb_outputs 0 900 \
    $stream_outputs 0 800 \
    $burst_outputs 0 1000] {
  set_output_delay -clock clk -min $min_delay $ports
  set_output_delay -clock clk -max $max_delay $ports
}

# Asynchronous inputs
#
# rst_n is released through the reset synchronizer and pps_async goes through
# a two-flop synchronizer, so neither has a timed path from its port. The
# synchronized reset is timed to the registers that it clears.
set_input_delay -clock clk -min 0 [get_ports {rst_n pps_async}]
set_input_delay -clock clk -max 0 [get_ports {rst_n pps_async}]
set_false_path -from [get_ports {rst_n pps_async}]
