source [file join [file dirname [info script]] hold_classes.tcl]

# PORT HOLD
# A path to an output port sees the whole error of the estimate on the top of
# the clock tree and on long wires, which route faster than estimated, while the
# short paths between registers see little of it. The ports therefore get a
# margin of their own in a second repair that leaves the registers out. The
# false path is taken back before this step writes its constraints.
set registers [all_registers]
set_false_path -hold -to $registers
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(PORT_HOLD_SLACK_MARGIN) -match_cell_footprint -verbose
unset_path_exceptions -hold -to $registers
detailed_placement

# HOLD ESTIMATE
# The hold slack that the repair has reached, with placement parasitics, is
# kept so that the final report can hold the routed slack against it.
estimate_parasitics -placement
write_hold_endpoints [file join $::env(REPORTS_DIR) 4_hold_estimate.rpt] 1.0
