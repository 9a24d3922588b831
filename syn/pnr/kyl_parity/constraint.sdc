# times in ps
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Every port is registered in the neighbouring unit, which leaves a fifth of the period to the
# wires and logic outside at worst and 20 ps at best. That unit's registers are clocked by the same
# tree as these, so the delays count from the clock at a register here (the reference pin), not
# from the clock port. Counted from the port, every input would miss hold by the tree's insertion
# delay at both corners.
set port_reference [lindex [all_registers -edge_triggered -clock_pins] 0]
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period * 0.2}] \
  $data_inputs
set_input_delay -clock clk -reference_pin $port_reference -min 20 $data_inputs
set_output_delay -clock clk -reference_pin $port_reference -max [expr {$clock_period * 0.2}] \
  [all_outputs]
set_output_delay -clock clk -reference_pin $port_reference -min 20 [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs]
set_load 2 [all_outputs]
