# Pyroxenite-ICT layout constraints

# Library times are in picoseconds
set clock_period 3000
set io_max [expr {0.30 * $clock_period}]
set io_min 50

# Define the clock
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 100 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Drive and load the ports like a neighbouring block
set data_inputs [all_inputs -no_clocks]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# Constrain every port with separate minimum and maximum delays
set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

# Leave only the reset synchronizer's own input untimed. At pxt_top rst_n
# feeds the synchronizer alone, whose release is asynchronous by design. At a
# unit top rst_n is the synchronized reset, so its release is timed as data.
# A mapped register of the synchronizer may have a set pin beside its clear
# pin, tied off, so its pins are the ones that rst_n reaches, and rst_n must
# reach nothing else.
set sync_async_pins {}
foreach pin [all_registers -async_pins] {
  if {[string match *u_reset_sync* [get_full_name $pin]]} {
    lappend sync_async_pins $pin
  }
}
set reset_sync_pins {}
if {[llength $sync_async_pins] > 0} {
  set reached [dict create]
  foreach pin [get_fanout -from [get_ports rst_n] -endpoints_only -flat] {
    dict set reached [get_full_name $pin] 1
  }
  foreach pin $sync_async_pins {
    if {[dict exists $reached [get_full_name $pin]]} {
      lappend reset_sync_pins $pin
    }
  }
  if {[llength $reset_sync_pins] != 2 || [dict size $reached] != 2} {
    error "rst_n reaches [dict size $reached] endpoints, [llength $reset_sync_pins] of them asynchronous pins of the reset synchronizer, where it must reach the synchronizer's two registers alone"
  }
}
puts "reset synchronizer pins left untimed from rst_n: [llength $reset_sync_pins]"
if {[llength $reset_sync_pins] > 0} {
  set_false_path -from [get_ports rst_n] -to $reset_sync_pins
}

# Time only the data pins until placement has buffered the reset nets.
# Recovery and removal on the unbuffered nets would steer placement and
# repair for nothing, so syn/restore_reset_timing.tcl lifts this before CTS.
set_false_path -to [all_registers -async_pins]
