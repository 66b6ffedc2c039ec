# Time the reset pins again

# Lift the exception of the layout SDC once placement has buffered the
# resets. The unset also drops the exception into the reset synchronizer
# of pxt_top, which ends at the same pins, so put that one back.
puts "timing the asynchronous reset pins from here on"
set async_pins [all_registers -async_pins]
unset_path_exceptions -to $async_pins
set sync_pins {}
foreach pin $async_pins {
  if {[string match *u_reset_sync* [get_full_name $pin]]} {
    lappend sync_pins $pin
  }
}
if {[llength $sync_pins] > 0} {
  set_false_path -from [get_ports rst_n] -to $sync_pins
}
