# Partition ports are launched and captured by flops of the neighbouring
# partitions, whose clock arrives as late as the clock of this one. The port
# delays of constraint.sdc are set again relative to the clock pin of one flop
# here, so that after clock tree synthesis an input does not appear to arrive
# a whole insertion delay early, which asked for thousands of hold buffers.
set clock [lindex [all_clocks] 0]
set period [get_property $clock period]
set reference [lindex [all_registers -clock_pins] 0]
if { $reference eq "" } {
  error "no register clock pin to refer the port delays to"
}
set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr { $period * 0.20 }] -clock $clock -reference_pin $reference $data_inputs
set_input_delay -min [expr { $period * 0.05 }] -clock $clock -reference_pin $reference $data_inputs
set_output_delay -max [expr { $period * 0.20 }] -clock $clock -reference_pin $reference [all_outputs]
set_output_delay -min [expr { $period * 0.05 }] -clock $clock -reference_pin $reference [all_outputs]
puts "port delays refer to [get_full_name $reference]"
