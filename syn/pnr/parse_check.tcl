foreach variable {TECH_LEF SC_LEF SDC_FILE CORNERS OBJECTS_DIR PRE_CTS_TCL POST_FINAL_REPORT_TCL} {
  if {![info exists ::env($variable)] || $::env($variable) eq ""} {
    error "parse check: $variable is not set by the config"
  }
}

read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
if {[info exists ::env(ADDITIONAL_LEFS)]} {
  foreach lef $::env(ADDITIONAL_LEFS) {
    read_lef $lef
  }
}

define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib $::env([string toupper $corner]_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}

# stand-in netlist: clock, reset and one data port each way
file mkdir $::env(OBJECTS_DIR)
set netlist $::env(OBJECTS_DIR)/parse_check.v
set channel [open $netlist w]
puts $channel "module parse_check (clk, rst_n, data_in, data_out);"
puts $channel "  input clk, rst_n, data_in;"
puts $channel "  output data_out;"
puts $channel "  DFFASRHQNx1_ASAP7_75t_R state (.CLK(clk), .D(data_in), .RESETN(rst_n), .SETN(1'b1), .QN(data_out));"
puts $channel "endmodule"
close $channel
read_verilog $netlist
link_design parse_check

read_sdc $::env(SDC_FILE)
source $::env(PRE_CTS_TCL)

# every port but the clock must have both delays
foreach port [get_ports -quiet *] {
  set name [get_full_name $port]
  if {$name eq "clk"} {
    continue
  }
  foreach delay {min max} {
    set paths [find_timing_paths -path_delay $delay -through $port]
    if {[llength $paths] == 0} {
      error "parse check: port $name has no $delay path, so it lacks a $delay delay"
    }
  }
}

# hooks that need a placed or routed design are only read here
foreach variable {POST_FINAL_REPORT_TCL PRE_IO_PLACEMENT_TCL} {
  if {![info exists ::env($variable)] || $::env($variable) eq ""} {
    continue
  }
  set channel [open $::env($variable) r]
  set script [read $channel]
  close $channel
  if {![info complete $script]} {
    error "parse check: $::env($variable) is not complete Tcl"
  }
}
puts "parse check passed: $::env(SDC_FILE)"
