# Time the reset pins again

# Lift the exception of the layout SDC once placement has buffered the
# resets. The unset also drops the exception into the reset synchronizer
# of pxt_top, which ends at the same pins, so put that one back on the
# same pins as the SDC: those of the synchronizer that rst_n reaches.
puts "timing the asynchronous reset pins from here on"
set async_pins [all_registers -async_pins]
unset_path_exceptions -to $async_pins
set sync_async_pins {}
foreach pin $async_pins {
  if {[string match *u_reset_sync* [get_full_name $pin]]} {
    lappend sync_async_pins $pin
  }
}
set sync_pins {}
if {[llength $sync_async_pins] > 0} {
  set reached [dict create]
  foreach pin [get_fanout -from [get_ports rst_n] -endpoints_only -flat] {
    dict set reached [get_full_name $pin] 1
  }
  foreach pin $sync_async_pins {
    if {[dict exists $reached [get_full_name $pin]]} {
      lappend sync_pins $pin
    }
  }
  if {[llength $sync_pins] != 2 || [dict size $reached] != 2} {
    error "rst_n reaches [dict size $reached] endpoints, [llength $sync_pins] of them asynchronous pins of the reset synchronizer, where it must reach the synchronizer's two registers alone"
  }
  set_false_path -from [get_ports rst_n] -to $sync_pins
}
puts "reset synchronizer pins left untimed from rst_n: [llength $sync_pins]"
