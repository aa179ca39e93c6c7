# Subsystem clock and port timing

# 425 MHz, in picoseconds
set clock_period 2353

# Ports take a fifth of the period on either side
set input_delay_max 470
set input_delay_min 50
set output_delay_max 470
set output_delay_min 0

create_clock -name clk -period $clock_period [get_ports i_clk]

# Time the ports against a virtual clock of the same period. The port budgets
# count from the clock edge at the registers, because the neighbours in the
# chip sit on the same balanced tree. Against the clock port itself, the
# minimum delays would ask for the tree's whole latency in hold buffers.
create_clock -name clk_ports -period $clock_period

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock clk_ports $data_inputs
set_input_delay -min $input_delay_min -clock clk_ports $data_inputs
set_output_delay -max $output_delay_max -clock clk_ports [all_outputs]
set_output_delay -min $output_delay_min -clock clk_ports [all_outputs]

# Port environment
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]
