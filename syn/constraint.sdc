# One clock at 360 MHz (2,778 ps), for the top and for each unit laid out on
# its own.
#
# The block sits inside the PHY beside the controller and the slice logic,
# whose flops hang on the same clock tree, and a unit laid out alone sits
# beside the other units in the same way. The port delays therefore refer to
# the clock at one flop of the design's own tree, so that once the tree is
# built they follow its insertion delay at every corner, as the neighbours'
# flops would.
set clk_name clk
set clk_period 2778

# A port between two units gets 1,000 ps of the period on its far side (the
# neighbour's clock-to-output and logic, or its logic and setup), which leaves
# the near side about 1.7 ns and the wires between the units the rest. The
# minimum delays stand for a neighbour's flop that drives or captures the port
# directly, from the fast library's DFFHQNx1: a clock-to-output of 32 ps at the
# lowest slew and load, and a hold time of up to 14 ps at slews up to 20 ps,
# which a capturing neighbour asks for as a minimum output delay of -14 ps.
set in_max 1000
set in_min 32
set out_max 1000
set out_min -14

create_clock -name $clk_name -period $clk_period [get_ports clk]
# hold compares launch and capture on the same edge, so cycle jitter does not
# enter it and its uncertainty is the skew margin alone
set_clock_uncertainty -setup 50 [get_clocks $clk_name]
set_clock_uncertainty -hold 20 [get_clocks $clk_name]

# reference flop: the first bit of the APB read data register in the top,
# otherwise the first flop by name
set reference [lindex [get_pins -of_objects [get_cells -quiet -regexp {u_regs\.prdata\[0\].*}] -filter "name == CLK"] 0]
if { [llength $reference] == 0 } {
  set names {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    lappend names [get_full_name $pin]
  }
  if { [llength $names] > 0 } {
    set reference [get_pins [lindex [lsort $names] 0]]
  }
}
if { [llength $reference] == 0 } {
  error "no reference flop for the port delays"
}

# every input but the clock, and every output, with separate minimum and
# maximum delays
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $in_max -clock $clk_name -reference_pin $reference $data_inputs
set_input_delay -min $in_min -clock $clk_name -reference_pin $reference $data_inputs
set_output_delay -max $out_max -clock $clk_name -reference_pin $reference [all_outputs]
set_output_delay -min $out_min -clock $clk_name -reference_pin $reference [all_outputs]
