# usage: gatesyn tools/netlist.tcl STAGES UNIT FILELIST OUTDIR LIBS..
# the build of synth.tcl, with the inner stages written for the equivalence checker when STAGES
# is not "-"; the stages guide the checker and leave the netlist as it is
set stages [lindex $argv 0]
set argv [lrange $argv 1 end]

if {$stages ne "-"} {
  rename synthesize synthesize_plain
  proc synthesize {args} {
    synthesize_plain {*}$args -stages $::stages
  }
}

source [file join [file dirname [info script]] synth.tcl]
