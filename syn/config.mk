# DESIGN
export DESIGN_NAME = shk_top
export PLATFORM = ihp-sg13g2

# The layout starts from the netlist of synthesis and reads the same SDC.
# Every path is relative to this folder, so the flow runs from any work folder.
export SYNTH_NETLIST_FILES = $(DESIGN_DIR)/../build/synth/shk_top.v
export SDC_FILE = $(DESIGN_DIR)/shk.sdc

# CORNERS
# Setup is met at the slow corner (1.08 V, 125 C) and hold at the fast one
# (1.32 V, -40 C). Both are timed in every step.
export CORNERS = slow fast

# FLOORPLAN
# The memories, OTP, cores and clock controllers lie outside the block, so
# there are no macros. The power ring sits in the 20 um between core and die.
# With clock gates, hold repair adds about a tenth to the cells' area, and the
# core ends about 72 % full. At this size the 7,301 pins no longer fit on
# every second track of the edge, so they take every track. At 50 % the die
# was 1,668 um wide for the same logic area.
export CORE_UTILIZATION = 60
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 20
export PLACE_DENSITY = 0.68
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# PORTS
# The ports get no buffers of their own. The SDC gives every input its driver
# and every output its load, so their paths are timed as they stand, and the
# 6,287 port buffers cost 0.046 mm2 against 0.020 mm2 of hold repair that the
# memory ports need more without them.
export DONT_BUFFER_PORTS = 1

# TIMING REPAIR
# Hold repair pads each end point to a margin over the SDC's uncertainty. The
# margin covers what the estimate after the clock tree gets wrong against the
# routed, extracted slack, taken end point by end point within 0.1 ns of the
# margin on the gated design (make pnr, the hold drift lines, fast corner; no
# end point of the slow corner comes near). Over six layouts, paths into
# registers lost up to 0.076 ns, and paths to the memory ports, which see the
# long wires and the top of the clock tree in full, up to 0.131 ns. The two
# margins keep 0.024 ns and 0.029 ns in reserve. The port margin is not a
# variable of the flow and is applied by the hook after the clock tree.
export HOLD_SLACK_MARGIN = 0.1
export PORT_HOLD_SLACK_MARGIN = 0.16
export SETUP_SLACK_MARGIN = 0
export TNS_END_PERCENT = 100

# PARASITICS
# Estimates use wire values that follow the extraction rules (see the file).
export LAYER_PARASITICS_FILE = $(DESIGN_DIR)/layer_rc.tcl

# HOOKS
# The reset is timed from the end of the floorplan on (see the SDC). After the
# clock tree, a hook pads the ports to their own margin and keeps the hold
# slack that the repair has reached, which the final report holds against the
# routed slack.
export POST_FLOORPLAN_TCL = $(DESIGN_DIR)/floorplan_post.tcl
export POST_CTS_TCL = $(DESIGN_DIR)/cts_post.tcl
export POST_FINAL_REPORT_TCL = $(DESIGN_DIR)/final_report.tcl
