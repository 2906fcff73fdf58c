# CLOCK
set clk_period 15.625
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 0.25 [get_clocks clk]
set_clock_transition 0.15 [get_clocks clk]

# PORT ENVIRONMENT
set_driving_cell -lib_cell sg13g2_buf_2 -pin X [all_inputs -no_clocks]
set_load 0.01 [all_outputs]

# SYSTEM PORTS
# Cores, clock controllers, the OTP, AXI and APB are synchronous logic on clk
# with a quarter of the period on each side of the boundary.
set_input_delay -clock clk -max 3.9 [all_inputs -no_clocks]
set_input_delay -clock clk -min 0.2 [all_inputs -no_clocks]
set_output_delay -clock clk -max 3.9 [all_outputs]
set_output_delay -clock clk -min -0.2 [all_outputs]

# MEMORY MACROS
# Read data arrives after the macro access time, and the macro pins need their
# own setup and hold. The hold path runs combinationally from i_mem_rdata to the
# memory enables, so these two numbers set its budget.
set_input_delay -clock clk -max 4.0 [get_ports {i_mem_rdata*}]
set_input_delay -clock clk -min 1.0 [get_ports {i_mem_rdata*}]
set_output_delay -clock clk -max 1.0 [get_ports {o_mem_*}]
set_output_delay -clock clk -min -0.3 [get_ports {o_mem_*}]

# TAP PINS
# TCK, TMS, TDI and TRST are asynchronous to clk and enter through two-flop
# synchronizers. Raw TCK also opens the TDO output latches, which is
# asynchronous by design, so no path from these pins is timed.
set_input_delay -clock clk -max 0.0 [get_ports {i_tck i_tms i_tdi i_trst_n}]
set_input_delay -clock clk -min 0.0 [get_ports {i_tck i_tms i_tdi i_trst_n}]
set_false_path -from [get_ports {i_tck i_tms i_tdi i_trst_n}]

# TDO leaves a clk register through the transparent latch. It must reach the pad
# within 10 ns of clk so that it settles before the tester samples on the next
# rising TCK edge.
set_output_delay -clock clk -max [expr {$clk_period - 10.0}] [get_ports {o_tdo o_tdo_en}]
set_output_delay -clock clk -min 0.0 [get_ports {o_tdo o_tdo_en}]
