# Thame-CTP timing constraints

# Times are in picoseconds and loads in femtofarads, the units of the ASAP7 cell libraries
set clock_period 2000

# Port budgets
# The negative minimum output delay is the hold time of the register that receives each output.
set input_delay_max 400
set input_delay_min 50
set output_delay_max 400
set output_delay_min -50
set output_load 5

# Clock
create_clock -name i_clk -period $clock_period [get_ports i_clk]

# Inputs, reset included. The reset pin only loads the first synchronizer stage, and each reset
# net inside the block runs from one register of the reset tree to the registers of its group, so
# every reset path is an ordinary timed path and needs no exception.
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -clock i_clk -max $input_delay_max $data_inputs
set_input_delay -clock i_clk -min $input_delay_min $data_inputs

# Outputs
set_output_delay -clock i_clk -max $output_delay_max [all_outputs]
set_output_delay -clock i_clk -min $output_delay_min [all_outputs]
set_load $output_load [all_outputs]
