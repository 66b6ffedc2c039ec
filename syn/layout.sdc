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

# Reset assertion is asynchronous and its release passes the reset synchronizer
set_false_path -from [get_ports rst_n]

# Time only the data pins until placement has buffered the reset nets.
# Recovery and removal on the unbuffered nets would steer placement and
# repair for nothing, so syn/restore_reset_timing.tcl lifts this before CTS.
set_false_path -to [all_registers -async_pins]
