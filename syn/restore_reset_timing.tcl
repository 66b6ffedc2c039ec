# Time the reset pins again

# Lift the exception of the layout SDC once placement has buffered the resets
puts "timing the asynchronous reset pins from here on"
unset_path_exceptions -to [all_registers -async_pins]
