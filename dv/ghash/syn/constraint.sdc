# GHASH unit at 450 MHz

set clock_period 2222
create_clock -name core_clock -period $clock_period [get_ports clk_i]

# Requests come from client registers through a short wire. Outputs are
# register outputs.
set_input_delay 100 -clock core_clock [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_output_delay 0 -clock core_clock [all_outputs]

# The reset tree is not buffered before placement, so only data pins are timed.
set_false_path -from [get_ports rst_ni]
