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
# Read data arrives after the access time of the PDK's SRAM macros (7.3 ns at
# the slow corner and 2.7 ns at the fast one for 1024 x 64). The macro pins
# have a negative setup time and a hold time of up to 0.85 ns. The hold path
# runs combinationally from i_mem_rdata to the memory enables, so these
# numbers set its budget. o_mem_ready goes to the system and keeps the system
# timing above.
set macro_outputs [get_ports {o_mem_ce* o_mem_we* o_mem_addr* o_mem_wdata* o_mem_row* o_mem_io*}]
set_input_delay -clock clk -max 7.3 [get_ports {i_mem_rdata*}]
set_input_delay -clock clk -min 2.7 [get_ports {i_mem_rdata*}]
set_output_delay -clock clk -max 0.0 $macro_outputs
set_output_delay -clock clk -min -0.85 $macro_outputs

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
