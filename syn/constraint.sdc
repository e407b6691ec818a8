# Timing constraints for mtoe_top and each unit, ASAP7 units (ps)

set clk_period 3000

create_clock -name clk -period $clk_period [get_ports clk]

# IO budget
# The MAC, strategy and host logic outside the block is assumed to launch and
# capture on flops of its own, so 20% of the period covers its clock-to-out
# or setup and the wire to our pins. The minimum delay is zero, so hold is
# checked against an input that changes right after the edge.
set io_max [expr {$clk_period * 0.2}]
set io_min 0

set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk -max $io_max $data_inputs
set_input_delay  -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]
