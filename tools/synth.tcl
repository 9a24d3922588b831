# usage: gatesyn tools/synth.tcl UNIT FILELIST OUTDIR LIBS..
# the same build as the flags of synth.sh had, with the path reports written beside the netlist
lassign $argv unit filelist outdir
set libs [lrange $argv 3 end]

foreach lib $libs {
  read_liberty $lib
}
set_dont_use -quiet {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# file list: one source a line, # comments
set sources {}
set channel [open $filelist r]
foreach line [split [read $channel] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string index $line 0] eq "#"} {
    continue
  }
  lappend sources $line
}
close $channel
# modules named in SYNTH_BLACKBOXES stay instances, with no body and no timing model
set boxes {}
if {[info exists ::env(SYNTH_BLACKBOXES)]} {
  foreach box $::env(SYNTH_BLACKBOXES) {
    lappend boxes -blackbox $box
  }
}
read_rtl -top $unit {*}$boxes $sources

set_thread_count 2
set_reset_inputs rst_n
set_memory_limit 4096
set_design_rules -same_polarity

read_sdc syn/constraints.sdc

# Registers named *_copy are per-group copies of one memory control. Left alone, the tool joins
# equal registers back into one, which then drives every macro of the memory.
set copies [get_cells -hierarchical -quiet *_copy*]
if {[llength $copies] > 0} {
  set_dont_touch $copies
}

synthesize

write_netlist $outdir/$unit.v
report_cell_usage > $outdir/cells.txt

# worst paths: the estimate's own, and the 200 worst endpoints under ideal clocks
report_estimate -path_count 4 > $outdir/estimate.txt
report_checks -path_count 30 > $outdir/paths.txt
report_checks -path_count 200 -format end > $outdir/endpoints.txt

# every endpoint with a negative slack in the same view, one line each, for the count of summary.txt
report_checks -path_count 10000000 -slack_max 0 -format end > $outdir/negative.txt

# every macro input pin with the worst path into it, so that memory controls can be followed
# beyond the 200 worst endpoints
set macro_inputs [get_pins -hierarchical -quiet -filter "direction==input" *u_macro/*]
if {[llength $macro_inputs] > 0} {
  report_checks -path_count 100000 -slack_max 100000 -format end -to $macro_inputs \
    > $outdir/macro_pins.txt
}
