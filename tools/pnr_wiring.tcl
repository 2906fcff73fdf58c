# WIRING
# The report counts a net as routed only where its wires join every terminal, which the
# router's own check tells on the routed design.
set wiring_faults [check_wiring]
set channel [open [file join $::env(REPORTS_DIR) 6_wiring.rpt] w]
puts $channel "wiring $wiring_faults"
close $channel
