# 384 MHz, times in picoseconds (ASAP7 libraries)
set clock_period 2604
set input_max [expr {0.30 * $clock_period}]
set input_min 20
set output_max [expr {0.30 * $clock_period}]
set output_min 20

# CLOCK
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 40 [get_clocks clk]

# PORT DELAYS
# Every port but the clock gets its own minimum and maximum delay. A unit laid
# out alone sees the same budget on its ports as the whole block.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]

# TIMING EXCEPTIONS
# rst_n is left untimed before placement, because it is one unbuffered net to
# every register and its ideal delay means nothing. The layout config sets
# CSW_TIME_RESET, so the routed design is signed off with rst_n timed.
if {![info exists ::env(CSW_TIME_RESET)] || $::env(CSW_TIME_RESET) == 0} {
  set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_n]]
}

set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
