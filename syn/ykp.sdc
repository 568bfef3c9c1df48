# 80 MHz single clock
create_clock -name clk -period 12.5 [get_ports clk]
set_clock_uncertainty 0.3 [get_clocks clk]

# one set of constraints serves the whole block and each unit alone, because every unit has the same
# clk and rst_n and its other ports are interface members that face a neighbouring unit's registers
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]

# ports are budgeted at 40% of the period each way, with a short hold window
set_input_delay -clock clk -max 5.0 $data_inputs
set_input_delay -clock clk -min 0.5 $data_inputs
set_output_delay -clock clk -max 5.0 [all_outputs]
set_output_delay -clock clk -min 0.5 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.01 [all_outputs]

# rst_n leaves the SoC's reset synchronizer register, so it arrives early in the cycle
set_input_delay -clock clk -max 2.0 [get_ports rst_n]
set_input_delay -clock clk -min 0.5 [get_ports rst_n]
set_driving_cell -lib_cell sg13g2_buf_4 -pin X [get_ports rst_n]
