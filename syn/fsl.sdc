# times in picoseconds and loads in femtofarads, the units of the standard-cell libraries
set clock_period 2083
create_clock -name clk -period $clock_period [get_ports clk]

set data_inputs [all_inputs -no_clocks]

# A neighbouring flop launches every input: slow-corner clock-to-q and a long route make
# up the maximum, fast-corner clock-to-q with no route the minimum.
set_input_delay -clock clk -max 400 $data_inputs
set_input_delay -clock clk -min 20 $data_inputs

# Every output leaves room in the receiving block for a route, one gate and the setup of
# its flop. The minimum stands for that flop's hold time with no route in front of it.
set_output_delay -clock clk -max 400 [all_outputs]
set_output_delay -clock clk -min -20 [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
