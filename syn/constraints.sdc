# times in ps, the unit of the standard cell libraries

set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# the estimate of synthesis keeps a tenth of the period for the wires of the layout on top of the
# 50 ps of clock uncertainty, because the tool trades any slack it is given for area
set layout_margin [expr {$clock_period * 0.1}]
set_clock_uncertainty [expr {50 + $layout_margin}] [get_clocks clk]

# ports see a fifth of the period outside the block at worst, and 20 ps at best
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max [expr {$clock_period * 0.2}] $data_inputs
set_input_delay -clock clk -min 20 $data_inputs
set_output_delay -clock clk -max [expr {$clock_period * 0.2}] [all_outputs]
set_output_delay -clock clk -min 20 [all_outputs]

# rst_n gets no input delay before placement, because its net is not buffered until then and would
# make the reset tree a setup path of the estimate. Only data pins are timed here.

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]
