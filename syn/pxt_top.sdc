# Pyroxenite-ICT timing constraints

# Library times are in picoseconds

set clock_period 3000
set io_max [expr {0.30 * $clock_period}]
set io_min 50

# Define the clock
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 100 [get_clocks clk]

# Constrain every data port with separate minimum and maximum delays
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

# Leave only the reset synchronizer's own input untimed. At pxt_top rst_n
# feeds the synchronizer alone, whose release is asynchronous by design. At a
# unit top rst_n is the synchronized reset, so its release is timed as data.
# Synthesis reads this file before it maps the registers, when each register
# of the synchronizer has its clear pin alone.
set reset_sync_pins {}
foreach pin [all_registers -async_pins] {
  if {[string match *u_reset_sync* [get_full_name $pin]]} {
    lappend reset_sync_pins $pin
  }
}
puts "reset synchronizer pins left untimed from rst_n: [llength $reset_sync_pins]"
if {[llength $reset_sync_pins] != 0 && [llength $reset_sync_pins] != 2} {
  error "[llength $reset_sync_pins] reset pins match the synchronizer, which has two"
}
if {[llength $reset_sync_pins] > 0} {
  set_false_path -from [get_ports rst_n] -to $reset_sync_pins
}
