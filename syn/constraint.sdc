# Whole design at 450 MHz

set clock_period 2222
create_clock -name core_clock -period $clock_period [get_ports clk_i]

# Give the LLC, memory and APB ports a third of the cycle on each side of the
# engine for setup. No budget is agreed with the neighbours yet.
set io_delay_max [expr {$clock_period / 3.0}]

# Check hold with no delay outside the engine: an input may change right
# after the clock edge, and an output must hold until the edge. Without an
# agreed budget, zero credits the neighbours with nothing.
set io_delay_min 0.0

set timed_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set data_inputs [delete_from_list $timed_inputs [get_ports {rst_ni trng_ime_bit_i}]]
set_input_delay -max $io_delay_max -clock core_clock $timed_inputs
set_input_delay -min $io_delay_min -clock core_clock $timed_inputs
set_output_delay -max $io_delay_max -clock core_clock [all_outputs]
set_output_delay -min $io_delay_min -clock core_clock [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# The raw entropy bit is asynchronous and enters through a synchronizer.
set_false_path -from [get_ports trng_ime_bit_i]

# Reset release at the clear and preset pins is a recovery and removal check,
# which is only meaningful on the reset tree that is built at placement. The
# timing scripts switch those checks off, and these exceptions keep them out
# if the checks are switched on. Every other load of the synchronized reset is
# data and is timed. The timing scripts check that rst_ni reaches nothing but
# the synchronizer's clear and preset pins.
set reset_pins [all_registers -async_pins]
set_false_path -from [get_ports rst_ni] -to $reset_pins
set_false_path -from [get_cells u_reset_sync/*] -to $reset_pins
