# WIRE PARASITICS FOR ESTIMATES
# The platform's values were fitted on other designs and put the resistance of
# Metal2 to Metal5 1.4 to 6 times above the extraction rules that time the
# routed block. Estimates then make long wires and the top of the clock tree
# too slow, which hold repair takes as slack, most of all on paths to the
# memory ports. Here resistance follows the extraction rules and capacitance
# sits about a tenth below the platform's. On one routed trial this cut the
# worst error of the estimated hold slack from 0.24 ns to 0.10 ns at the memory
# ports and from 0.15 ns to 0.11 ns at the registers.
source [file join $::env(PLATFORM_DIR) setRC.tcl]

foreach {layer resistance capacitance} {
  Metal2 4.4E-04 1.5E-04
  Metal3 4.4E-04 1.5E-04
  Metal4 4.4E-04 1.5E-04
  Metal5 4.4E-04 0.8E-04
} {
  set_layer_rc -layer $layer -resistance $resistance -capacitance $capacitance
}
set_wire_rc -signal -resistance 4.4E-04 -capacitance 1.5E-04
set_wire_rc -clock -resistance 4.4E-04 -capacitance 1.3E-04
