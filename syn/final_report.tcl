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

set checks {setup max hold min}
foreach corner {slow fast} {
  foreach {check delay} $checks {
    report_path $report worst $corner $check \
      [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 -sort_by_slack]
  }
}

# The hold loop runs from the macro read data through compare, grant and hold
# to the macro enables within one cycle.
foreach corner {slow fast} {
  foreach {check delay} $checks {
    report_path $report loop $corner $check \
      [find_timing_paths -from [get_ports i_mem_rdata*] -to [get_ports o_mem_ce*] \
        -path_delay $delay -corner $corner -sort_by_slack]
  }
}

# The reset is timed from the floorplan on, as the SDC describes.
foreach corner {slow fast} {
  foreach {check delay} $checks {
    report_path $report reset $corner $check \
      [find_timing_paths -from [get_ports i_rst_n] -path_delay $delay -corner $corner -sort_by_slack]
  }
}

# Paths that synthesis names to watch
proc cells_named {pattern} {
  set found {}
  foreach cell [get_cells -hierarchical *] {
    if {[string match $pattern [get_full_name $cell]]} {
      lappend found $cell
    }
  }
  return $found
}

set index_registers [cells_named {*u_mbc/index_r*}]
set walk_registers [cells_named {*u_walk.field_r*}]
set otp_address_registers [cells_named {*u_otp.addr_r*}]
foreach corner {slow fast} {
  set paths {}
  if {[llength $index_registers] > 0} {
    set paths [find_timing_paths -from [get_ports i_mem_rdata*] -to $index_registers \
      -path_delay max -corner $corner -sort_by_slack]
  }
  report_path $report index $corner setup $paths
  set paths {}
  if {[llength $walk_registers] > 0 && [llength $otp_address_registers] > 0} {
    set paths [find_timing_paths -from $walk_registers -to $otp_address_registers \
      -path_delay max -corner $corner -sort_by_slack]
  }
  report_path $report walk $corner setup $paths
}

close $report
puts "Layout figures written to $report_file"
