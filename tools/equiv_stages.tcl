# Runs synth.tcl with the inner stages written to a folder, as hints for eqcheck.
set stages [lindex $argv 0]
set argv [lrange $argv 1 end]

# The stages do not change the netlist, so this run writes the same one as make synth.
rename synthesize base_synthesize
proc synthesize {args} {
  base_synthesize -stages $::stages {*}$args
}

source [file join [file dirname [info script]] synth.tcl]
