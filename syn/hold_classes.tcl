# HOLD END POINTS BY CLASS
# Every end point of a hold check falls in the first class that fits it:
#   memory   memory-port outputs (o_mem_*)
#   chain    setup-network segment bits and repair-chain shadow bits
#   gated    other registers clocked through a clock gate
#   latch    latches opened through a clock gate (the register-file arrays)
#   enable   enables of the clock gates
#   ungated  other registers on the main clock
#   other    other ports and the TDO latches
# The read data ends in the collars, at end points of the register and enable
# classes. Its minimum input delay keeps those hold paths far above the repair's aim.
set ::hold_classes {memory chain gated latch enable ungated other}
set ::clock_gate_master sg13g2_lgcp_1

proc is_latch_master {master} {
  return [string match {sg13g2_dl[hl]*} $master]
}

# Registers and latches behind the gates, through the tree that the layout builds there
proc gated_registers {block} {
  set gated [dict create]
  foreach inst [$block getInsts] {
    if {[[$inst getMaster] getName] ne $::clock_gate_master} {
      continue
    }
    set nets [list [[$inst findITerm GCLK] getNet]]
    while {[llength $nets] > 0} {
      set nets [lassign $nets net]
      foreach iterm [$net getITerms] {
        if {[$iterm isOutputSignal]} {
          continue
        }
        set load [$iterm getInst]
        if {[[$load getMaster] isSequential]} {
          dict set gated [$load getName] 1
          continue
        }
        foreach output [$load getITerms] {
          if {[$output isOutputSignal] && [$output getNet] ne "NULL"} {
            lappend nets [$output getNet]
          }
        }
      }
    }
  }
  return $gated
}

# Class of a register by its database name and master
proc register_class {name master gated} {
  if {$master eq $::clock_gate_master} {
    return enable
  }
  if {[is_latch_master $master]} {
    return [expr {[dict exists $gated $name] ? "latch" : "other"}]
  }
  if {[string match *shift_r* $name] || [string match *shadow_r* $name]} {
    return chain
  }
  if {[dict exists $gated $name]} {
    return gated
  }
  return ungated
}

proc port_class {name} {
  return [expr {[string match o_mem_* $name] ? "memory" : "other"}]
}

proc endpoint_class {pin gated} {
  if {[get_property $pin is_port]} {
    return [port_class [get_full_name $pin]]
  }
  set inst [sta::sta_to_db_inst [get_cells -of_objects $pin]]
  return [register_class [$inst getName] [[$inst getMaster] getName] $gated]
}

# HOLD SLACK BY END POINT
# One line per end point and corner with less hold slack than the limit:
# corner, slack, class and end point.
proc write_hold_endpoints {file_name limit} {
  set gated [gated_registers [ord::get_db_block]]
  set report [open $file_name w]
  # The final step no longer sees the repair's margins.
  foreach {kind variable} {registers HOLD_SLACK_MARGIN ports PORT_HOLD_SLACK_MARGIN} {
    if {[info exists ::env($variable)]} {
      puts $report [format "aim %s %.3f" $kind $::env($variable)]
    }
  }
  puts $report [format "limit %.3f" $limit]
  foreach corner {slow fast} {
    set paths [find_timing_paths -path_delay min -corner $corner -group_path_count 1000000 \
      -endpoint_path_count 1 -slack_max $limit]
    foreach path $paths {
      set pin [get_property $path endpoint]
      puts $report [format "hold %s %.4f %s %s" $corner [get_property $path slack] \
        [endpoint_class $pin $gated] [get_full_name $pin]]
    }
  }
  close $report
}
