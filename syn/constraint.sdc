# Chepstow-GNSS timing constraints

# Clock at eight times the chip rate
set clk_period 12.219
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 0.2 [get_clocks clk]

# Port budgets
set input_delay_max 4.9
set input_delay_min 0.5
set output_delay_max 4.9
set output_delay_min -0.2

# Split off the asynchronous inputs of the block. A unit run keeps every port of the unit
# synchronous, time_mark of chp_timebase included.
set block_run [expr { ![info exists ::env(UNIT)] || $::env(UNIT) eq "" }]
set asynchronous_inputs {}
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if { $block_run && [get_name $port] in {rst_n time_mark} } {
    lappend asynchronous_inputs $port
  } else {
    lappend data_inputs $port
  }
}
if { $block_run && [llength $asynchronous_inputs] != 2 } {
  error "constraint.sdc: the block has no rst_n or no time_mark port"
}
set data_outputs [all_outputs]

# Drive and load every port like a neighbouring flop on the same clock
set_driving_cell -lib_cell sg13g2_buf_4 -pin X [all_inputs -no_clocks]
set_load 0.02 $data_outputs

set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk $data_outputs
set_output_delay -min $output_delay_min -clock clk $data_outputs

# Bound rst_n and time_mark by one clock period from the pin to the first flop of each
# synchronizer (chp_reset_sync, and chp_sync in chp_timebase), clock latency left out. Neither has a
# phase relation to clk, so both take an input delay of zero and no hold check. A longer route would
# make reset act, and a time mark be timed, later than the two to three cycles that the documents give.
if { $block_run } {
  set_input_delay 0 -clock clk $asynchronous_inputs
  set_max_delay -ignore_clock_latency -from $asynchronous_inputs $clk_period
  set_false_path -hold -from $asynchronous_inputs
}
