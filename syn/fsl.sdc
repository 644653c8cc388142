# times in picoseconds and loads in femtofarads, the units of the standard-cell libraries
set clock_period 2083
create_clock -name clk -period $clock_period [get_ports -quiet clk]

set data_inputs [all_inputs -no_clocks]

# Every port is timed as if a flop of a neighbouring block launched or captured it. That
# flop sits on the same clock tree, so its clock arrives when the clock of this block's own
# flops does: the port delays count from the clock pin of one of this block's flops, which
# is the ideal edge before clock tree synthesis and one insertion delay after it, at each
# corner. In the make pnr runs that delay was 78 to 358 ps at the slow corner (WC) and 48
# to 218 ps at the fast corner (BC), read with report_clock_latency after routing.
set neighbour_flop [lindex [get_cells -filter "ref_name =~ DFF*" [all_registers -rise_clock clk]] 0]
if {$neighbour_flop eq ""} {
  # A unit without a flop has no clock tree of its own, and the flops on both sides of it
  # see one insertion delay, so the ideal edge stands for both.
  set reference {}
} else {
  set reference [list -reference_pin [get_pins [get_full_name $neighbour_flop]/CLK]]
}

# A neighbouring flop launches every input: slow-corner clock-to-q and a long route make
# up the maximum, fast-corner clock-to-q with no route the minimum.
set_input_delay -clock clk {*}$reference -max 400 $data_inputs
set_input_delay -clock clk {*}$reference -min 20 $data_inputs

# Every output leaves room in the receiving block for a route, one gate and the setup of
# its flop. The minimum stands for that flop's hold time with no route in front of it.
set_output_delay -clock clk {*}$reference -max 400 [all_outputs]
set_output_delay -clock clk {*}$reference -min -20 [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
