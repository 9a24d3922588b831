# soft eligibility inputs beside the dispatch outputs
set eligible_pins {}
foreach port [get_ports {soft_eligible[*]}] {
  lappend eligible_pins [get_full_name $port]
}
set_io_pin_constraint -pin_names $eligible_pins -region left:170-300
