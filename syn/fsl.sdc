# times in picoseconds and loads in femtofarads, the units of the standard-cell libraries
set clock_period 2083
create_clock -name clk -period $clock_period [get_ports clk]

# Every port is timed as if a flop of a neighbouring block, on the same clock tree, launched
# or captured it. That flop sees its clock one insertion delay after the edge, read with
# report_clock_latency after clock tree synthesis in the regs, enc_crc and sched_launch
# layout runs: 126 to 171 ps at the slow corner (WC) and 77 to 97 ps at the fast corner
# (BC). The figures below are the middle of each range.
set tree_wc 150
set tree_bc 85

# Before clock tree synthesis the ideal clock reaches every sink one tree delay late, as
# the ports' own figures already assume.
set_clock_latency $tree_wc [get_clocks clk]

set data_inputs [all_inputs -no_clocks]

# A neighbouring flop launches every input: its slow-corner clock-to-q and a long route
# make up the maximum, its fast-corner clock-to-q with no route the minimum. The minimum
# holds at both corners, so the fast corner's tree is taken for it.
set_input_delay -clock clk -network_latency_included -max [expr {$tree_wc + 400}] $data_inputs
set_input_delay -clock clk -network_latency_included -min [expr {$tree_bc + 20}] $data_inputs

# Every output leaves room in the receiving block for a route, one gate and the setup of
# its flop. The minimum stands for that flop's hold time with no route in front of it.
set_output_delay -clock clk -network_latency_included -max [expr {400 - $tree_wc}] [all_outputs]
set_output_delay -clock clk -network_latency_included -min [expr {-20 - $tree_bc}] [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
