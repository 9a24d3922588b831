# reset port delays, the same as those of the data inputs in constraint.sdc
set period [get_property [get_clocks clk] period]
set port_reference [lindex [all_registers -edge_triggered -clock_pins] 0]
set_input_delay -clock clk -reference_pin $port_reference -max [expr {$period * 0.2}] \
  [get_ports rst_n]
set_input_delay -clock clk -reference_pin $port_reference -min 20 [get_ports rst_n]
