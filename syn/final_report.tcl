set report_file [file join $::env(REPORTS_DIR) 6_layout.rpt]
set report [open $report_file w]
set block [ord::get_db_block]

# CELLS AND AREA
set physical_masters [find_physical_only_masters]
set logic_cells 0
set physical_cells 0
set logic_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_masters [$master getName]] >= 0} {
    incr physical_cells
    continue
  }
  incr logic_cells
  set logic_area [expr {$logic_area + [ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
}
set core [$block getCoreArea]
set core_area [expr {[ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]]}]
set die [$block getDieArea]
puts $report [format "cells %d %d" $logic_cells $physical_cells]
puts $report [format "area %.1f %.1f %.1f %.1f %.1f" $logic_area $core_area \
  [ord::dbu_to_microns [$die dx]] [ord::dbu_to_microns [$die dy]] \
  [expr {100.0 * $logic_area / $core_area}]]

# CLOCK GATES AND HOLD REPAIR
# Delay cells, and the buffers that hold repair names hold<N>, are counted by
# the class of the end points that they feed through the rest of their chain.
# A cell that feeds other logic or several classes is counted by the end point
# of the shortest hold path through it, and one with no such path as untimed.
source [file join [file dirname [info script]] hold_classes.tcl]
set gated [gated_registers $block]

proc cell_area {inst} {
  set master [$inst getMaster]
  return [expr {[ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
}

proc is_repair_cell {inst} {
  if {[string match sg13g2_dlygate* [[$inst getMaster] getName]]} {
    return 1
  }
  return [regexp {(^|/)hold[0-9]+$} [$inst getName]]
}

proc served_classes {inst gated} {
  set classes {}
  foreach output [$inst getITerms] {
    if {![$output isOutputSignal] || [$output getNet] eq "NULL"} {
      continue
    }
    set net [$output getNet]
    foreach bterm [$net getBTerms] {
      lappend classes [port_class [$bterm getName]]
    }
    foreach iterm [$net getITerms] {
      if {[$iterm isOutputSignal]} {
        continue
      }
      set load [$iterm getInst]
      set master [[$load getMaster] getName]
      if {[is_repair_cell $load]} {
        lappend classes {*}[served_classes $load $gated]
      } elseif {[[$load getMaster] isSequential]} {
        lappend classes [register_class [$load getName] $master $gated]
      } else {
        lappend classes logic
      }
    }
  }
  return [lsort -unique $classes]
}

set gate_count 0
foreach class [concat $::hold_classes untimed] {
  dict set repair $class {0 0.0 0 0.0}
}
foreach inst [$block getInsts] {
  set master [[$inst getMaster] getName]
  if {$master eq $::clock_gate_master} {
    incr gate_count
    continue
  }
  if {![is_repair_cell $inst]} {
    continue
  }
  set class [served_classes $inst $gated]
  if {[llength $class] != 1 || $class eq "logic"} {
    set class untimed
    foreach iterm [$inst getITerms] {
      if {[$iterm isOutputSignal]} {
        set path [lindex [find_timing_paths -through [sta::db_to_sta_pin $iterm] -path_delay min] 0]
        if {$path ne ""} {
          set class [endpoint_class [get_property $path endpoint] $gated]
        }
      }
    }
  }
  lassign [dict get $repair $class] delays delay_area buffers buffer_area
  if {[string match sg13g2_dlygate* $master]} {
    incr delays
    set delay_area [expr {$delay_area + [cell_area $inst]}]
  } else {
    incr buffers
    set buffer_area [expr {$buffer_area + [cell_area $inst]}]
  }
  dict set repair $class [list $delays $delay_area $buffers $buffer_area]
}
# Latches by cell, and the registers and latches behind the gates
set gated_latches {}
set gated_flops 0
dict for {name _} $gated {
  set inst [$block findInst $name]
  if {[is_latch_master [[$inst getMaster] getName]]} {
    lappend gated_latches $inst
  } else {
    incr gated_flops
  }
}
set latch_masters [dict create]
foreach inst [$block getInsts] {
  set master [[$inst getMaster] getName]
  if {[is_latch_master $master]} {
    dict incr latch_masters $master
  }
}
puts $report [format "gates %d %d %d" $gate_count $gated_flops [llength $gated_latches]]
dict for {master count} $latch_masters {
  puts $report [format "latches %s %d" $master $count]
}
dict for {class counts} $repair {
  puts $report [format "repair %s %d %.1f %d %.1f" $class {*}$counts]
}

# Routed hold slack by end point
write_hold_endpoints [file join $::env(REPORTS_DIR) 6_hold_routed.rpt] 1.0

# ROUTED NETS
# A net with two or more terminals must carry a wire. Supply nets are routed by
# the power grid and are left out.
set signal_nets 0
set routed_nets 0
set open_nets {}
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  } elseif {[llength $open_nets] < 10} {
    lappend open_nets [$net getName]
  }
}
puts $report [format "nets %d %d" $signal_nets $routed_nets]
foreach name $open_nets {
  puts $report "open_net $name"
}

# DESIGN RULES OF THE LIBRARY
puts $report [format "erc %d %d %d" [sta::max_slew_violation_count] \
  [sta::max_capacitance_violation_count] [sta::max_fanout_violation_count]]

# CONSTRAINT CHECKS
# The timer's own checks: unconstrained end points (latch data pins among
# them), clock pins of registers and latches without a clock, loops and the
# rest. Each warning is one line of the report, and the report fails on any.
set checks_file [file join $::env(REPORTS_DIR) 6_check_setup.rpt]
check_setup -verbose > $checks_file
set channel [open $checks_file]
set warnings [regexp -all -inline -line {^Warning: .*$} [read $channel]]
close $channel
puts $report [format "setup_checks %d" [llength $warnings]]
foreach warning $warnings {
  puts $report "setup_check [string map {"\n" " "} $warning]"
}

# TIMING
# Each path line gives its kind, corner, check, slack, start point, end point
# and the cells on the path.
proc path_cells {path} {
  set cells {}
  set last_instance ""
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    if {[get_property $pin is_port]} {
      continue
    }
    set instance [get_cells -of_objects $pin]
    if {[get_full_name $instance] ne $last_instance} {
      lappend cells [get_property $instance ref_name]
      set last_instance [get_full_name $instance]
    }
  }
  if {[llength $cells] == 0} {
    return -
  }
  return [join $cells ,]
}

proc report_path {report kind corner check paths} {
  set path [lindex $paths 0]
  if {$path eq ""} {
    puts $report "$kind $corner $check none"
    return
  }
  puts $report [format "%s %s %s %.3f %s %s %s" $kind $corner $check \
    [get_property $path slack] [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]] [path_cells $path]]
}

# Data pins of the latches behind the gates. A path into an open latch borrows
# the time it needs and ends there with zero slack, and the path that leaves
# the latch carries what it borrowed. These pins are watched apart below, so
# that the worst path is one that ends at a register, port or gate.
set latch_data_pins {}
set latch_output_pins {}
foreach inst $gated_latches {
  set cell [sta::db_to_sta_inst $inst]
  lappend latch_data_pins [get_pins -of_objects $cell -filter "lib_pin_name == D"]
  lappend latch_output_pins [get_pins -of_objects $cell -filter "direction == output"]
}
set other_ends [sta::endpoints]
if {[llength $latch_data_pins] > 0} {
  set latch_pin_names [dict create]
  foreach pin $latch_data_pins {
    dict set latch_pin_names [get_full_name $pin] 1
  }
  set other_ends [lmap pin $other_ends {
    expr {[dict exists $latch_pin_names [get_full_name $pin]] ? [continue] : $pin}
  }]
}

set checks {setup max hold min}
foreach corner {slow fast} {
  foreach {check delay} $checks {
    report_path $report worst $corner $check \
      [find_timing_paths -to $other_ends -path_delay $delay -corner $corner -group_path_count 1 \
        -sort_by_slack]
  }
}

# Clock gate enables, checked against the clock at each gate
set enable_pins [get_pins -of_objects [get_cells -hierarchical -filter "ref_name == $::clock_gate_master" *] \
  -filter "lib_pin_name == GATE"]
foreach corner {slow fast} {
  foreach {check delay} $checks {
    set paths {}
    if {[llength $enable_pins] > 0} {
      set paths [find_timing_paths -to $enable_pins -path_delay $delay -corner $corner -sort_by_slack]
    }
    report_path $report gate $corner $check $paths
  }
}

# Hold comes from registers, so no path may run from the macro read data to the
# macro enables. The read data ends in the collars, and the enables start at
# registers or at the system port.
foreach corner {slow fast} {
  foreach {check delay} $checks {
    report_path $report loop $corner $check \
      [find_timing_paths -from [get_ports i_mem_rdata*] -to [get_ports {o_mem_ce* o_mem_we*}] \
        -path_delay $delay -corner $corner -sort_by_slack]
    report_path $report read $corner $check \
      [find_timing_paths -from [get_ports i_mem_rdata*] -path_delay $delay -corner $corner \
        -sort_by_slack]
    report_path $report enable $corner $check \
      [find_timing_paths -to [get_ports {o_mem_ce* o_mem_we*}] -path_delay $delay \
        -corner $corner -sort_by_slack]
  }
}

# The reset is timed from the floorplan on, as the SDC describes.
foreach corner {slow fast} {
  foreach {check delay} $checks {
    report_path $report reset $corner $check \
      [find_timing_paths -from [get_ports i_rst_n] -path_delay $delay -corner $corner -sort_by_slack]
  }
}

# LATCH ARRAYS
# The write register reaches the open latches within the high phase, and the
# read through them and the update back into the write register take one
# period. The write registers are found from the latch data pins, through any
# buffers. A missing path fails the report.
proc data_driver {iterm} {
  set net [$iterm getNet]
  while {$net ne "NULL"} {
    set driver ""
    foreach other [$net getITerms] {
      if {[$other isOutputSignal]} {
        set driver [$other getInst]
      }
    }
    if {$driver eq "" || [[$driver getMaster] isSequential]} {
      return $driver
    }
    set inputs [lmap term [$driver getITerms] {
      expr {[$term isInputSignal] ? $term : [continue]}
    }]
    if {[llength $inputs] != 1} {
      return ""
    }
    set net [[lindex $inputs 0] getNet]
  }
  return ""
}

set write_registers [dict create]
foreach inst $gated_latches {
  set driver [data_driver [$inst findITerm D]]
  if {$driver ne "" && ![is_latch_master [[$driver getMaster] getName]]} {
    dict set write_registers [$driver getName] $driver
  }
}
set flop_data_pins {}
dict for {name inst} $write_registers {
  lappend flop_data_pins [get_pins -of_objects [sta::db_to_sta_inst $inst] -filter "lib_pin_name == D"]
}
puts $report [format "write_registers %d" [dict size $write_registers]]
set borrow_file [file join $::env(REPORTS_DIR) 6_latch_paths.rpt]
close [open $borrow_file w]
foreach corner {slow fast} {
  foreach {check delay} $checks {
    set paths {}
    if {[llength $latch_data_pins] > 0} {
      set paths [find_timing_paths -to $latch_data_pins -path_delay $delay -corner $corner \
        -sort_by_slack]
    }
    report_path $report write $corner $check $paths
    set paths {}
    if {[llength $latch_output_pins] > 0 && [llength $flop_data_pins] > 0} {
      set paths [find_timing_paths -through $latch_output_pins -to $flop_data_pins \
        -path_delay $delay -corner $corner -sort_by_slack]
    }
    report_path $report update $corner $check $paths
    if {[llength $latch_data_pins] > 0 && [llength $flop_data_pins] > 0} {
      report_checks -to $latch_data_pins -path_delay $delay -corner $corner -format full_clock \
        -digits 3 >> $borrow_file
      report_checks -through $latch_output_pins -to $flop_data_pins -path_delay $delay \
        -corner $corner -format full_clock -digits 3 >> $borrow_file
    }
  }
}

close $report
puts "Layout figures written to $report_file"
