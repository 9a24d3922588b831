set report $::env(REPORTS_DIR)/6_figures.rpt
set checks {
  {setup_WC_worst max WC {}}
  {setup_WC_violators max WC {-slack_max 0 -group_path_count 1000000}}
  {hold_BC_worst min BC {}}
  {hold_BC_violators min BC {-slack_max 0 -group_path_count 1000000}}
  {setup_BC_worst max BC {}}
  {hold_WC_worst min WC {}}
}

proc begin_section {report name} {
  set channel [open $report a]
  puts $channel "\n== $name"
  close $channel
}

close [open $report w]
foreach check $checks {
  lassign $check name delay scene options
  begin_section $report $name
  report_checks -path_delay $delay -scenes $scene -format end {*}$options >> $report
}

# worst setup slack at WC of each port bus, for the budgets between units
begin_section $report port_slacks
set buses {}
foreach port [get_ports *] {
  set name [get_full_name $port]
  if {$name eq "clk"} {
    continue
  }
  dict lappend buses [regsub {\[[0-9]+\]$} $name {}] $port
}
set channel [open $report a]
dict for {bus bits} $buses {
  set direction [get_property [lindex $bits 0] direction]
  if {$direction ni {input output}} {
    continue
  }
  if {$direction eq "input"} {
    set paths [find_timing_paths -path_delay max -scenes WC -from $bits]
  } else {
    set paths [find_timing_paths -path_delay max -scenes WC -to $bits]
  }
  if {[llength $paths] == 0} {
    puts $channel "port $bus $direction [llength $bits] none"
  } else {
    puts $channel "port $bus $direction [llength $bits] [get_property [lindex $paths 0] slack]"
  }
}
close $channel

# What lies between each port bus and the registers of the unit: only buffers and inverters
# (register), other cells on some bit (logic), or a path to a port on the other side (through).
# The top's check fails a signal whose ports are logic or through in both units.
begin_section $report port_logic
set registers {}
foreach cell [all_registers -cells] {
  dict set registers [get_full_name $cell] 1
}
set channel [open $report a]
dict for {bus bits} $buses {
  set direction [get_property [lindex $bits 0] direction]
  if {$direction ni {input output}} {
    continue
  }
  if {$direction eq "input"} {
    set cells [sta::get_fanout -from $bits -flat -only_cells]
    set ends [sta::get_fanout -from $bits -flat -endpoints_only]
  } else {
    set cells [sta::get_fanin -to $bits -flat -only_cells]
    set ends [sta::get_fanin -to $bits -flat -startpoints_only]
  }
  set names {}
  foreach bit $bits {
    lappend names [get_full_name $bit]
  }
  set kind none
  foreach cell $cells {
    set name [get_full_name $cell]
    if {$name eq ""} {
      continue
    }
    if {[dict exists $registers $name] || [get_property $cell is_macro]} {
      set kind [expr {$kind eq "none" ? "register" : $kind}]
    } elseif {[get_property $cell is_buffer] || [get_property $cell is_inverter]} {
      continue
    } else {
      set kind logic
    }
  }
  foreach end $ends {
    if {[string first / [get_full_name $end]] < 0 && [get_full_name $end] ni $names} {
      set kind through
    }
  }
  puts $channel "port $bus $direction [llength $bits] $kind"
}
close $channel

begin_section $report design_area
tee -file $report -append {report_design_area}

begin_section $report cell_usage
tee -file $report -append {report_cell_usage}

begin_section $report antennas
tee -file $report -append {check_antennas}
