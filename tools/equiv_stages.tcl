# Runs synth.tcl with its inner stages and the hints for its clock gates written to
# one folder, for eqcheck.
set hints [lindex $argv 0]
set argv [lrange $argv 1 end]

# synth.tcl asks for clock gates before synthesize, so the netlist is the same as
# that of make synth. equiv.sh proves it against that netlist when it is not.
rename synthesize base_synthesize
proc synthesize {args} {
  base_synthesize -stages $::hints {*}$args
  write_hints $::hints
}

source [file join [file dirname [info script]] synth.tcl]
