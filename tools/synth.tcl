lassign $argv out top list lib lef sdc threads
set keep [lrange $argv 7 end]

# SOURCES
# The file list names one source a line, relative to its own folder.
set list_dir [file dirname $list]
set sources {}
set channel [open $list]
foreach line [split [read $channel] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  lappend sources [file join $list_dir $line]
}
close $channel

read_liberty $lib
read_lef $lef
read_rtl -top $top {*}$sources

# SETTINGS
set_thread_count $threads
set_design_rules -same_polarity
if {[llength $keep] > 0} {
  set_keep_hierarchy {*}$keep
}
read_sdc $sdc

synthesize

# REPORTS
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -digits 3 > $out/worst_path.txt

# The hold loop runs from the macro read data through compare, grant and hold to the macro
# enables, all within one cycle.
report_checks -from [get_ports i_mem_rdata*] -to [get_ports o_mem_ce*] -digits 3 \
  > $out/hold_loop.txt

# The worst path through the TAP, whose lock gating sits between the pins and the
# setup network's master select.
report_checks -through [get_cells u_tap/*] -digits 3 > $out/tap_path.txt

write_netlist $out/$top.v
