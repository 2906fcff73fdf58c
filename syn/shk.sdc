# CLOCK
set clk_period 15.625
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.1 [get_clocks clk]
set_clock_transition 0.15 [get_clocks clk]

# PORT ENVIRONMENT
set_driving_cell -lib_cell sg13g2_buf_2 -pin X [all_inputs -no_clocks]
set_load 0.01 [all_outputs]

# SYSTEM PORTS
# Cores, clock controllers, the OTP, AXI and APB are synchronous logic on clk
# with a quarter of the period on each side of the boundary.
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports i_rst_n]]
set_input_delay -clock clk -max 3.9 $data_inputs
set_input_delay -clock clk -min 0.2 $data_inputs
set_output_delay -clock clk -max 3.9 [all_outputs]
set_output_delay -clock clk -min -0.2 [all_outputs]

# RESET
# The synchronous reset reaches every register, and its buffer tree is only
# built in placement. The layout's first step has no rows, so it times data
# pins only. The layout reads this file again at the end of the floorplan,
# after the floorplan's own repair, and the constraints written there carry
# the reset delays into placement and every later step. Synthesis times the
# reset, because it opens the clock gates and an enable without timing keeps
# its multiplexer.
set reset_timed 1
if {[llength [info commands ord::get_db_block]] > 0} {
  set block [ord::get_db_block]
  if {$block eq "NULL" || [llength [$block getRows]] == 0} {
    set reset_timed 0
  }
}
if {$reset_timed} {
  set_input_delay -clock clk -max 3.9 [get_ports i_rst_n]
  set_input_delay -clock clk -min 0.2 [get_ports i_rst_n]
}

# MEMORY MACROS
# The delays describe the SG13G2 single-port SRAM macros that the default table
# is built from, at a clock transition of at most 0.2 ns at the macro. A
# 16K x 64 memory is four 8192 x 32 macros, two deep, a 4K x 64 memory two
# 2048 x 64 macros, two deep, and a 1K x 32 memory one 1024 x 32 macro. Read
# data arrives after the slow corner's access time (9.50, 9.13 and 7.39 ns),
# plus 0.5 ns for the bank multiplexer and its wires where two macros share the
# read data and 0.2 ns for the wires elsewhere, and no earlier than the fast
# corner's 2.63 ns. The enables and address need the enable pins' setup
# (0.97 ns) plus 0.3 ns for the bank decode, the write data its own setup
# (0.10 ns). One SDC serves both corners, so each class of pins takes its
# larger hold time (slow corner): address 1.02 ns, write data 1.11 ns, enables
# 0.55 ns. o_mem_ready goes to the system and keeps the system timing above.
proc memory_bits {name width first count} {
  set names {}
  for {set bit [expr {$first * $width}]} {$bit < ($first + $count) * $width} {incr bit} {
    lappend names "$name\[$bit\]"
  }
  return [get_ports $names]
}
set_input_delay -clock clk -max 10.0 [memory_bits i_mem_rdata 64 0 8]
set_input_delay -clock clk -max 9.7 [memory_bits i_mem_rdata 64 8 8]
set_input_delay -clock clk -max 7.6 [memory_bits i_mem_rdata 64 16 8]
set_input_delay -clock clk -min 2.6 [get_ports {i_mem_rdata*}]

set memory_control [get_ports {o_mem_ce* o_mem_we*}]
set memory_address [get_ports {o_mem_addr*}]
set memory_data [get_ports {o_mem_wdata*}]
set memory_repair [get_ports {o_mem_row* o_mem_io*}]
set_output_delay -clock clk -max 1.3 $memory_control
set_output_delay -clock clk -min -0.55 $memory_control
set_output_delay -clock clk -max 1.3 [concat $memory_address $memory_repair]
set_output_delay -clock clk -min -1.02 [concat $memory_address $memory_repair]
set_output_delay -clock clk -max 0.1 $memory_data
set_output_delay -clock clk -min -1.11 $memory_data

# The repair ports steer the address decode like the address, but they change
# only when the chain shifts, and the chain shifts only in cycles in which the
# memory takes no access (its ready is low and it is not under test), or at the
# edge that starts a reset, which clears them. Their hold is therefore not
# timed, and the specification says that an access at the reset edge may see
# either repair. Their setup is timed.
set_false_path -hold -to $memory_repair

# TAP PINS
# TCK, TMS, TDI and TRST are asynchronous to clk and enter through two-flop
# synchronizers, so no data path from these pins is timed.
set_input_delay -clock clk -max 0.0 [get_ports {i_tck i_tms i_tdi i_trst_n}]
set_input_delay -clock clk -min 0.0 [get_ports {i_tck i_tms i_tdi i_trst_n}]
set_false_path -from [get_ports {i_tck i_tms i_tdi i_trst_n}]

# Raw TCK opens the TDO output latches while it is low. It is declared as a
# clock at its 16 MHz limit only so that the path through the latches is
# timed. TDO must leave its clk register and reach the pad within 10 ns, so
# that it settles before the tester samples on the next rising TCK edge. The
# clk to TCK relation means nothing else, so both legs get explicit limits.
create_clock -name tck -period 62.5 [get_ports i_tck]
set_max_delay 7.0 -from [get_clocks clk] -to [get_clocks tck]
set_min_delay 0.0 -from [get_clocks clk] -to [get_clocks tck]
set_max_delay 3.0 -from [get_clocks tck] -to [get_ports {o_tdo o_tdo_en}]
set_output_delay -clock clk -max 0.0 [get_ports {o_tdo o_tdo_en}]
set_output_delay -clock clk -min 0.0 [get_ports {o_tdo o_tdo_en}]
