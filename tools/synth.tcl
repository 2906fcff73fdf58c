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
set_reset_inputs i_rst_n

# CLOCK GATES
# The library has no flip-flop with an enable, so banks that share an enable get the
# integrated gate instead of a feedback multiplexer per bit. The library bars the cell
# from general use, which naming it here overrides for gating only.
set clock_gate sg13g2_lgcp_1
set_dont_use -unless_named $clock_gate

# The gate has one size and the layout may not resize it. At 16 loads of a flip-flop
# clock pin (2.6 fF) and about 2 fF of wire each, GCLK carries 0.075 pF, for which the
# slow corner gives about 0.48 ns of transition and 0.45 ns of delay.
set clock_gate_bits 16
set_clock_gating -cells $clock_gate -max_bits $clock_gate_bits

if {[llength $keep] > 0} {
  set_keep_hierarchy {*}$keep
}
read_sdc $sdc

synthesize

# REPORTS
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_estimate -path_count 4 > $out/estimate.txt

# The reset is timed here only so that it opens the clock gates. Its buffer tree is built
# in the layout, and this timing does not buffer wide nets, so its paths are reported
# apart from the others.
set reset_port [get_ports i_rst_n]
set starts [concat [all_registers] [delete_from_list [all_inputs] $reset_port]]

# A path into an open latch borrows the time it needs and shows zero slack there, so the
# worst path is taken at the other end points. What the latch borrowed counts on the path
# that leaves it, which starts at the latch's enable.
set gate_cells [get_cells -hierarchical -filter "ref_name == $clock_gate" *]
set latch_data [all_registers -level_sensitive -data_pins]
set ends [concat [all_registers -edge_triggered -data_pins] [all_outputs]]
if {[llength $gate_cells] > 0} {
  lappend ends {*}[get_pins -of_objects $gate_cells -filter "lib_pin_name == GATE"]
}
report_checks -from $starts -to $ends -digits 3 > $out/worst_path.txt
report_checks -to $latch_data -digits 3 > $out/latch_path.txt
report_checks -from [all_registers -level_sensitive] -to [all_registers -edge_triggered -data_pins] \
  -digits 3 > $out/latch_loop.txt
report_checks -from $reset_port -digits 3 > $out/reset_path.txt

# Hold comes from registers, so no path may run from the macro read data to the macro
# enables. The read data ends in the collars.
report_checks -from [get_ports i_mem_rdata*] -to [get_ports {o_mem_ce* o_mem_we*}] -digits 3 \
  > $out/hold_loop.txt
report_checks -from [get_ports i_mem_rdata*] -digits 3 > $out/read_path.txt
report_checks -to [get_ports {o_mem_ce* o_mem_we*}] -digits 3 > $out/enable_path.txt

# The worst path through the TAP, whose lock gating sits between the pins and the
# setup network's master select.
report_checks -from $starts -through [get_cells u_tap/*] -digits 3 > $out/tap_path.txt

write_netlist $out/$top.v
